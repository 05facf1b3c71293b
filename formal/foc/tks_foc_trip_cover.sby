# =============================================================================
# tks_foc_trip_cover.sby : trip unit covers
# =============================================================================

[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I . tks_foc_pkg.sv tks_sync2.sv tks_rst_sync.sv tks_safe_and.sv tks_foc_trip.sv tks_foc_trip_formal.sv --top tks_foc_trip_formal
prep -top tks_foc_trip_formal

[files]
rtl/foc/tks_foc_pkg.sv
rtl/common/tks_sync2.sv
rtl/common/tks_rst_sync.sv
rtl/common/tks_safe_and.sv
rtl/foc/tks_foc_trip.sv
rtl/common/tks_assert.svh
formal/foc/tks_foc_trip_formal.sv
