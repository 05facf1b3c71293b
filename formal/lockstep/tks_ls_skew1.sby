# =============================================================================
# tks_ls_skew1.sby : skew line exactness at SKEW 1, unbounded
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G SKEW=1 tks_ls_pkg.sv tks_ls_skew.sv tks_ls_skew_formal.sv --top tks_ls_skew_formal
prep -top tks_ls_skew_formal

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_skew.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_skew_formal.sv
