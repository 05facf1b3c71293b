# =============================================================================
# mutant_26.sby : reset value of the delayed reference flag
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold -I gate \
  gold/tks_pkg.sv gold/tks_motion_xcheck.sv gate/tks_motion_xcheck.sv mutant_26_miter.sv \
  --top mutant_26_miter
prep -top mutant_26_miter

[files]
gold/tks_pkg.sv            gold/rtl/scu/tks_pkg.sv
gold/tks_assert.svh        gold/rtl/common/tks_assert.svh
gold/tks_motion_xcheck.sv  gold/rtl/scu/tks_motion_xcheck.sv
gate/tks_assert.svh        gate/rtl/common/tks_assert.svh
gate/tks_motion_xcheck.sv  gate/rtl/scu/tks_motion_xcheck.sv
mutant_26_miter.sv         mutant_26_miter.sv
