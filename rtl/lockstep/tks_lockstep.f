// tks_lockstep file list, package first
+incdir+rtl/common
rtl/lockstep/tks_ls_pkg.sv
rtl/common/tks_ram_1r1w.sv
rtl/lockstep/tks_ls_inject.sv
rtl/lockstep/tks_ls_skew.sv
rtl/lockstep/tks_ls_comparator.sv
rtl/lockstep/tks_ls_compare.sv
rtl/lockstep/tks_ls_fetch.sv
rtl/lockstep/tks_ls_dport.sv
rtl/lockstep/tks_ls_checkpoint.sv
rtl/lockstep/tks_ls_recovery.sv
rtl/lockstep/tks_ls_regs.sv
rtl/lockstep/tks_lockstep.sv
