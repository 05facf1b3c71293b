# =============================================================================
# mutant_3.sby : reset value of the sample time-out count
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I gold -I gate \
  gold/tks_foc_pkg.sv gold/tks_foc_sense.sv gate/tks_foc_sense.sv sense_miter.sv \
  --top sense_miter
prep -top sense_miter

[files]
gold/tks_assert.svh    gold/rtl/common/tks_assert.svh
gate/tks_assert.svh    gate/rtl/common/tks_assert.svh
gold/tks_foc_pkg.sv    gold/rtl/foc/tks_foc_pkg.sv
gold/tks_foc_sense.sv  gold/rtl/foc/tks_foc_sense.sv
gate/tks_foc_sense.sv  gate/rtl/foc/tks_foc_sense.sv
sense_miter.sv         sense_miter.sv
