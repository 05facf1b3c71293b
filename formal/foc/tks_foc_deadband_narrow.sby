# =============================================================================
# tks_foc_deadband_narrow.sby : dead-band rule by abc pdr, DEADTIME_W 4, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G DEADTIME_W=4 tks_foc_pkg.sv tks_foc_deadband.sv tks_foc_deadband_formal.sv --top tks_foc_deadband_formal
prep -top tks_foc_deadband_formal

[files]
rtl/foc/tks_foc_pkg.sv
rtl/foc/tks_foc_deadband.sv
rtl/common/tks_assert.svh
formal/foc/tks_foc_deadband_formal.sv
