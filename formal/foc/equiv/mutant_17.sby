# =============================================================================
# mutant_17.sby : reset value of the low gate flop
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D DEADBAND_MODULE=tks_foc_deadband_mutant -I gold -I gate \
  gold/tks_foc_pkg.sv gold/tks_sync2.sv gold/tks_rst_sync.sv gold/tks_safe_and.sv gold/tks_foc_pwm.sv gold/tks_foc_trip.sv gold/tks_foc_deadband.sv gate/tks_foc_deadband.sv \
  gate_path_miter.sv --top gate_path_miter
prep -top gate_path_miter

[files]
gold/tks_assert.svh       gold/rtl/common/tks_assert.svh
gate/tks_assert.svh       gate/rtl/common/tks_assert.svh
gold/tks_foc_pkg.sv       gold/rtl/foc/tks_foc_pkg.sv
gold/tks_sync2.sv         gold/rtl/common/tks_sync2.sv
gold/tks_rst_sync.sv      gold/rtl/common/tks_rst_sync.sv
gold/tks_safe_and.sv      gold/rtl/common/tks_safe_and.sv
gold/tks_foc_pwm.sv       gold/rtl/foc/tks_foc_pwm.sv
gold/tks_foc_trip.sv      gold/rtl/foc/tks_foc_trip.sv
gold/tks_foc_deadband.sv  gold/rtl/foc/tks_foc_deadband.sv
gate/tks_foc_deadband.sv  gate/rtl/foc/tks_foc_deadband.sv
gate_path_miter.sv        gate_path_miter.sv
