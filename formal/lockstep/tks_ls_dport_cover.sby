# =============================================================================
# tks_ls_dport_cover.sby : data port reachability, depth 20
# =============================================================================

[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS tks_ls_pkg.sv tks_ls_dport.sv tks_ls_dport_formal.sv --top tks_ls_dport_formal
prep -top tks_ls_dport_formal

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_dport.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_dport_formal.sv
