# =============================================================================
# tks_ls_dport_store.sby : data port stored words, QUEUE_DEPTH 4, MAX_OUTSTANDING 2, k-induction depth 1
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS tks_ls_pkg.sv tks_ls_dport.sv tks_ls_dport_formal.sv --top tks_ls_dport_formal
prep -top tks_ls_dport_formal
chformal -assert -remove a:src=*tks_ls_dport_formal.sv* a:src=*tks_ls_dport_link.svh*

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_dport.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_dport_formal.sv
formal/lockstep/tks_ls_dport_store.svh
formal/lockstep/tks_ls_dport_link.svh
