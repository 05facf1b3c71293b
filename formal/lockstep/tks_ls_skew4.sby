# =============================================================================
# tks_ls_skew4.sby : skew line exactness at SKEW 4, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G SKEW=4 tks_ls_pkg.sv tks_ls_skew.sv tks_ls_skew_formal.sv --top tks_ls_skew_formal
prep -top tks_ls_skew_formal

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_skew.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_skew_formal.sv
