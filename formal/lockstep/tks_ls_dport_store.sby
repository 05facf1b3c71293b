# =============================================================================
# tks_ls_dport_store.sby : data port stored words, k-induction of depth 1
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D TKS_DPORT_STORE tks_ls_pkg.sv tks_ls_dport.sv tks_ls_dport_formal.sv --top tks_ls_dport_formal
prep -top tks_ls_dport_formal

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_dport.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_dport_formal.sv
