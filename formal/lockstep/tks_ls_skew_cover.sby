# =============================================================================
# tks_ls_skew_cover.sby : skew line reachability at SKEW 4, depth 12
# =============================================================================

[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G SKEW=4 tks_ls_pkg.sv tks_ls_skew.sv tks_ls_skew_formal.sv --top tks_ls_skew_formal
prep -top tks_ls_skew_formal

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_skew.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_skew_formal.sv
