# =============================================================================
# mutant_23.sby : reset value of the previous-window accept flag
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold -I gate \
  gold/tks_pkg.sv gold/tks_chal_resp.sv gate/tks_chal_resp.sv mutant_23_miter.sv \
  --top mutant_23_miter
prep -top mutant_23_miter

[files]
gold/tks_pkg.sv        gold/rtl/scu/tks_pkg.sv
gold/tks_assert.svh    gold/rtl/common/tks_assert.svh
gold/tks_chal_resp.sv  gold/rtl/scu/tks_chal_resp.sv
gate/tks_assert.svh    gate/rtl/common/tks_assert.svh
gate/tks_chal_resp.sv  gate/rtl/scu/tks_chal_resp.sv
mutant_23_miter.sv     mutant_23_miter.sv
