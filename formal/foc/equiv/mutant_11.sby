# =============================================================================
# mutant_11.sby : reset value of the update token flag
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I gold -I gate \
  gold/tks_foc_pkg.sv gold/tks_foc_pwm.sv gold/tks_foc_sense.sv gate/tks_foc_sense.sv sense_miter.sv \
  mutant_11_miter.sv --top mutant_11_miter
prep -top mutant_11_miter

[files]
gold/tks_assert.svh    gold/rtl/common/tks_assert.svh
gate/tks_assert.svh    gate/rtl/common/tks_assert.svh
gold/tks_foc_pkg.sv    gold/rtl/foc/tks_foc_pkg.sv
gold/tks_foc_pwm.sv    gold/rtl/foc/tks_foc_pwm.sv
gold/tks_foc_sense.sv  gold/rtl/foc/tks_foc_sense.sv
gate/tks_foc_sense.sv  gate/rtl/foc/tks_foc_sense.sv
sense_miter.sv         sense_miter.sv
mutant_11_miter.sv     mutant_11_miter.sv
