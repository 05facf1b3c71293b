# =============================================================================
# mutant_27.sby : reset value of the returned restore word count
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold -I gate \
  gold/tks_ls_pkg.sv gold/tks_ls_recovery.sv gate/tks_ls_recovery.sv mutant_27_miter.sv \
  --top mutant_27_miter
prep -top mutant_27_miter
memory_map

[files]
gold/tks_ls_pkg.sv       gold/rtl/lockstep/tks_ls_pkg.sv
gold/tks_assert.svh      gold/rtl/common/tks_assert.svh
gold/tks_ls_recovery.sv  gold/rtl/lockstep/tks_ls_recovery.sv
gate/tks_assert.svh      gate/rtl/common/tks_assert.svh
gate/tks_ls_recovery.sv  gate/rtl/lockstep/tks_ls_recovery.sv
mutant_27_miter.sv       mutant_27_miter.sv
