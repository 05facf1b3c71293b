// Tokoroa-SCU file list, common primitives and packages first
-f rtl/common/tks_common.f
rtl/scu/tks_pkg.sv
rtl/scu/tks_cordic_pkg.sv
rtl/scu/tks_rma_pkg.sv
rtl/common/tks_safe_and.sv
rtl/scu/tks_safe_or.sv
rtl/scu/tks_delay.sv
rtl/scu/tks_enc_frontend.sv
rtl/scu/tks_cordic_atan2.sv
rtl/scu/tks_tblpoly.sv
rtl/scu/tks_rma_atan2.sv
rtl/scu/tks_motion_track.sv
rtl/scu/tks_motion_xcheck.sv
rtl/scu/tks_motion.sv
rtl/scu/tks_clk_gray.sv
rtl/scu/tks_clk_meter.sv
rtl/scu/tks_fault_mgr.sv
rtl/scu/tks_crc_scan.sv
rtl/scu/tks_regfile.sv
rtl/scu/tks_ref_bridge.sv
rtl/scu/tks_ref_regs.sv
rtl/scu/tks_wdg.sv
rtl/scu/tks_chal_resp.sv
rtl/scu/tks_escalation.sv
rtl/scu/tks_scu.sv
