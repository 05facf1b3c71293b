# =============================================================================
# tks_foc_deadband_cover.sby : dead-band hand-over covers
# =============================================================================

[options]
mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_foc_pkg.sv tks_foc_deadband.sv tks_foc_deadband_formal.sv --top tks_foc_deadband_formal
prep -top tks_foc_deadband_formal

[files]
rtl/foc/tks_foc_pkg.sv
rtl/foc/tks_foc_deadband.sv
rtl/common/tks_assert.svh
formal/foc/tks_foc_deadband_formal.sv
