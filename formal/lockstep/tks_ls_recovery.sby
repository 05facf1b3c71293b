[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS tks_ls_pkg.sv tks_ls_recovery.sv tks_ls_recovery_formal.sv --top tks_ls_recovery_formal
prep -top tks_ls_recovery_formal

[files]
rtl/lockstep/tks_ls_pkg.sv
rtl/lockstep/tks_ls_recovery.sv
rtl/common/tks_assert.svh
formal/lockstep/tks_ls_recovery_formal.sv
