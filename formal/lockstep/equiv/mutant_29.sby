# =============================================================================
# mutant_29.sby : reset value of the INJECT cancel pulse
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold -I gate \
  gold/tks_ls_pkg.sv gold/tks_ls_regs.sv gold/tks_ls_inject.sv gate/tks_ls_regs.sv \
  mutant_29_miter.sv \
  --top mutant_29_miter
prep -top mutant_29_miter
memory_map

[files]
gold/tks_ls_pkg.sv     gold/rtl/lockstep/tks_ls_pkg.sv
gold/tks_assert.svh    gold/rtl/common/tks_assert.svh
gold/tks_ls_regs.sv    gold/rtl/lockstep/tks_ls_regs.sv
gold/tks_ls_inject.sv  gold/rtl/lockstep/tks_ls_inject.sv
gate/tks_assert.svh    gate/rtl/common/tks_assert.svh
gate/tks_ls_regs.sv    gate/rtl/lockstep/tks_ls_regs.sv
mutant_29_miter.sv     mutant_29_miter.sv
