# =============================================================================
# tks_foc_pwm.sby : carrier, compare load, trigger and pulse, PERIOD_W 4, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G PERIOD_W=4 tks_foc_pkg.sv tks_foc_pwm.sv tks_foc_pwm_formal.sv --top tks_foc_pwm_formal
prep -top tks_foc_pwm_formal

[files]
rtl/foc/tks_foc_pkg.sv
rtl/foc/tks_foc_pwm.sv
rtl/common/tks_assert.svh
formal/foc/tks_foc_pwm_formal.sv
