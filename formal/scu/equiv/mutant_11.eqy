# =============================================================================
# mutant_11.eqy : reference cause vector default in the top
# =============================================================================

# Submodules are black boxes, which is sound because they are identical in
# both designs and eqy proves equal inputs on each box. The escalation holds
# the cause mask, so it stays elaborated. Both atan2 channels also stay
# elaborated because read_slang cannot turn their real parameters into box
# parameters.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/common --top tks_scu \
  --blackboxed-module tks_chal_resp \
  --blackboxed-module tks_clk_gray \
  --blackboxed-module tks_clk_meter \
  --blackboxed-module tks_enc_frontend \
  --blackboxed-module tks_fault_mgr \
  --blackboxed-module tks_motion \
  --blackboxed-module tks_ref_bridge \
  --blackboxed-module tks_ref_regs \
  --blackboxed-module tks_regfile \
  --blackboxed-module tks_rst_sync \
  --blackboxed-module tks_safe_and \
  --blackboxed-module tks_safe_or \
  --blackboxed-module tks_sync2 \
  --blackboxed-module tks_wdg \
  gold/rtl/scu/tks_pkg.sv \
  gold/rtl/scu/tks_cordic_pkg.sv \
  gold/rtl/scu/tks_rma_pkg.sv \
  gold/rtl/common/tks_rst_sync.sv \
  gold/rtl/common/tks_sync2.sv \
  gold/rtl/common/tks_safe_and.sv \
  gold/rtl/scu/tks_safe_or.sv \
  gold/rtl/scu/tks_delay.sv \
  gold/rtl/scu/tks_enc_frontend.sv \
  gold/rtl/scu/tks_cordic_atan2.sv \
  gold/rtl/scu/tks_tblpoly.sv \
  gold/rtl/scu/tks_rma_atan2.sv \
  gold/rtl/scu/tks_motion_track.sv \
  gold/rtl/scu/tks_motion_xcheck.sv \
  gold/rtl/scu/tks_motion.sv \
  gold/rtl/scu/tks_clk_gray.sv \
  gold/rtl/scu/tks_clk_meter.sv \
  gold/rtl/scu/tks_fault_mgr.sv \
  gold/rtl/scu/tks_crc_scan.sv \
  gold/rtl/scu/tks_regfile.sv \
  gold/rtl/scu/tks_ref_bridge.sv \
  gold/rtl/scu/tks_ref_regs.sv \
  gold/rtl/scu/tks_wdg.sv \
  gold/rtl/scu/tks_chal_resp.sv \
  gold/rtl/scu/tks_escalation.sv \
  gold/rtl/scu/tks_scu.sv
prep -top tks_scu
memory_map

[gate]
read_slang -D SYNTHESIS -I gate/rtl/common --top tks_scu \
  --blackboxed-module tks_chal_resp \
  --blackboxed-module tks_clk_gray \
  --blackboxed-module tks_clk_meter \
  --blackboxed-module tks_enc_frontend \
  --blackboxed-module tks_fault_mgr \
  --blackboxed-module tks_motion \
  --blackboxed-module tks_ref_bridge \
  --blackboxed-module tks_ref_regs \
  --blackboxed-module tks_regfile \
  --blackboxed-module tks_rst_sync \
  --blackboxed-module tks_safe_and \
  --blackboxed-module tks_safe_or \
  --blackboxed-module tks_sync2 \
  --blackboxed-module tks_wdg \
  gate/rtl/scu/tks_pkg.sv \
  gate/rtl/scu/tks_cordic_pkg.sv \
  gate/rtl/scu/tks_rma_pkg.sv \
  gate/rtl/common/tks_rst_sync.sv \
  gate/rtl/common/tks_sync2.sv \
  gate/rtl/common/tks_safe_and.sv \
  gate/rtl/scu/tks_safe_or.sv \
  gate/rtl/scu/tks_delay.sv \
  gate/rtl/scu/tks_enc_frontend.sv \
  gate/rtl/scu/tks_cordic_atan2.sv \
  gate/rtl/scu/tks_tblpoly.sv \
  gate/rtl/scu/tks_rma_atan2.sv \
  gate/rtl/scu/tks_motion_track.sv \
  gate/rtl/scu/tks_motion_xcheck.sv \
  gate/rtl/scu/tks_motion.sv \
  gate/rtl/scu/tks_clk_gray.sv \
  gate/rtl/scu/tks_clk_meter.sv \
  gate/rtl/scu/tks_fault_mgr.sv \
  gate/rtl/scu/tks_crc_scan.sv \
  gate/rtl/scu/tks_regfile.sv \
  gate/rtl/scu/tks_ref_bridge.sv \
  gate/rtl/scu/tks_ref_regs.sv \
  gate/rtl/scu/tks_wdg.sv \
  gate/rtl/scu/tks_chal_resp.sv \
  gate/rtl/scu/tks_escalation.sv \
  gate/rtl/scu/tks_scu.sv
prep -top tks_scu
memory_map

# The unused cause bits differ by design up to the escalation mask
[match tks_scu]
gold-nomatch ref_cause_cond
gold-nomatch u_escalation.cause_cond_i

[strategy sat]
use sat
depth 5
