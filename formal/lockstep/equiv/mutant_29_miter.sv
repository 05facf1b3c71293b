// ============================================================================
// mutant_29_miter.sv : register file and injection against their mutant
// ============================================================================

module mutant_29_miter
  import tks_ls_pkg::*;
#(
    parameter int unsigned MEM_WINDOWS = 4,
    parameter int unsigned AUX_OUT_W   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 and status
    input logic      [ApbAddrW-1:0] paddr_i,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic      [   DataW-1:0] pwdata_i,
    input logic      [     BeW-1:0] pstrb_i,
    input logic      [         2:0] pprot_i,
    input step_e                    step_i,
    input selftest_e                selftest_state_i,
    input event_t                   events_i,
    input logic      [   AddrW-1:0] bus_error_addr_i,
    input logic      [         1:0] stray_i,
    input logic                     fatal_i,
    input fatal_e                   fatal_cause_i,
    input logic      [   AddrW-1:0] checkpoint_pc_i,
    input logic      [   AddrW-1:0] mismatch_pc_i,
    input logic      [NumGroups-1:0] mismatch_group_i,
    input counters_t                counters_i,

    // Core outputs
    input logic                       flag_i,
    input fetch_req_t                 lead_fetch_i,
    input logic                       lead_fetch_ready_i,
    input data_req_t                  lead_data_i,
    input logic                       lead_data_ready_i,
    input retire_t                    lead_retire_i,
    input logic       [AUX_OUT_W-1:0] lead_aux_out_i,
    input fetch_req_t                 trail_fetch_i,
    input logic                       trail_fetch_ready_i,
    input data_req_t                  trail_data_i,
    input logic                       trail_data_ready_i,
    input retire_t                    trail_retire_i,
    input logic       [AUX_OUT_W-1:0] trail_aux_out_i
);

  // Every output of the pair except the cancel pulse between its halves
  typedef struct packed {
    logic                            pready;
    logic          [   DataW-1:0]    prdata;
    logic                            pslverr;
    recovery_cfg_t                   recovery_cfg;
    mem_window_t   [MEM_WINDOWS-1:0] mem_windows;
    logic                            selftest_start;
    logic                            inject_write;
    inject_t                         inject_cfg;
    logic                            irq;
    logic                            inject_pending;
    fetch_req_t                      lead_fetch;
    data_req_t                       lead_data;
    retire_t                         lead_retire;
    logic          [AUX_OUT_W-1:0]   lead_aux_out;
    fetch_req_t                      trail_fetch;
    data_req_t                       trail_data;
    retire_t                         trail_retire;
    logic          [AUX_OUT_W-1:0]   trail_aux_out;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  logic     gold_cancel;
  logic     gate_cancel;

  // ==========================================================================
  // Gold pair
  // ==========================================================================

  tks_ls_regs #(
      .MEM_WINDOWS(MEM_WINDOWS),
      .AUX_OUT_W  (AUX_OUT_W)
  ) u_gold_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (gold.pready),
      .prdata_o        (gold.prdata),
      .pslverr_o       (gold.pslverr),
      .recovery_cfg_o  (gold.recovery_cfg),
      .mem_windows_o   (gold.mem_windows),
      .selftest_start_o(gold.selftest_start),
      .inject_write_o  (gold.inject_write),
      .inject_cancel_o (gold_cancel),
      .inject_cfg_o    (gold.inject_cfg),
      .step_i          (step_i),
      .selftest_state_i(selftest_state_i),
      .inject_pending_i(gold.inject_pending),
      .events_i        (events_i),
      .bus_error_addr_i(bus_error_addr_i),
      .stray_i         (stray_i),
      .fatal_i         (fatal_i),
      .fatal_cause_i   (fatal_cause_i),
      .checkpoint_pc_i (checkpoint_pc_i),
      .mismatch_pc_i   (mismatch_pc_i),
      .mismatch_group_i(mismatch_group_i),
      .counters_i      (counters_i),
      .irq_o           (gold.irq)
  );

  tks_ls_inject #(
      .AUX_OUT_W(AUX_OUT_W)
  ) u_gold_inject (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flag_i             (flag_i),
      .inject_write_i     (gold.inject_write),
      .inject_cancel_i    (gold_cancel),
      .inject_cfg_i       (gold.inject_cfg),
      .inject_pending_o   (gold.inject_pending),
      .lead_fetch_i       (lead_fetch_i),
      .lead_fetch_ready_i (lead_fetch_ready_i),
      .lead_data_i        (lead_data_i),
      .lead_data_ready_i  (lead_data_ready_i),
      .lead_retire_i      (lead_retire_i),
      .lead_aux_out_i     (lead_aux_out_i),
      .trail_fetch_i      (trail_fetch_i),
      .trail_fetch_ready_i(trail_fetch_ready_i),
      .trail_data_i       (trail_data_i),
      .trail_data_ready_i (trail_data_ready_i),
      .trail_retire_i     (trail_retire_i),
      .trail_aux_out_i    (trail_aux_out_i),
      .lead_fetch_o       (gold.lead_fetch),
      .lead_data_o        (gold.lead_data),
      .lead_retire_o      (gold.lead_retire),
      .lead_aux_out_o     (gold.lead_aux_out),
      .trail_fetch_o      (gold.trail_fetch),
      .trail_data_o       (gold.trail_data),
      .trail_retire_o     (gold.trail_retire),
      .trail_aux_out_o    (gold.trail_aux_out)
  );

  // ==========================================================================
  // Gate pair
  // ==========================================================================

  tks_ls_regs_mutant #(
      .MEM_WINDOWS(MEM_WINDOWS),
      .AUX_OUT_W  (AUX_OUT_W)
  ) u_gate_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (gate.pready),
      .prdata_o        (gate.prdata),
      .pslverr_o       (gate.pslverr),
      .recovery_cfg_o  (gate.recovery_cfg),
      .mem_windows_o   (gate.mem_windows),
      .selftest_start_o(gate.selftest_start),
      .inject_write_o  (gate.inject_write),
      .inject_cancel_o (gate_cancel),
      .inject_cfg_o    (gate.inject_cfg),
      .step_i          (step_i),
      .selftest_state_i(selftest_state_i),
      .inject_pending_i(gate.inject_pending),
      .events_i        (events_i),
      .bus_error_addr_i(bus_error_addr_i),
      .stray_i         (stray_i),
      .fatal_i         (fatal_i),
      .fatal_cause_i   (fatal_cause_i),
      .checkpoint_pc_i (checkpoint_pc_i),
      .mismatch_pc_i   (mismatch_pc_i),
      .mismatch_group_i(mismatch_group_i),
      .counters_i      (counters_i),
      .irq_o           (gate.irq)
  );

  tks_ls_inject #(
      .AUX_OUT_W(AUX_OUT_W)
  ) u_gate_inject (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flag_i             (flag_i),
      .inject_write_i     (gate.inject_write),
      .inject_cancel_i    (gate_cancel),
      .inject_cfg_i       (gate.inject_cfg),
      .inject_pending_o   (gate.inject_pending),
      .lead_fetch_i       (lead_fetch_i),
      .lead_fetch_ready_i (lead_fetch_ready_i),
      .lead_data_i        (lead_data_i),
      .lead_data_ready_i  (lead_data_ready_i),
      .lead_retire_i      (lead_retire_i),
      .lead_aux_out_i     (lead_aux_out_i),
      .trail_fetch_i      (trail_fetch_i),
      .trail_fetch_ready_i(trail_fetch_ready_i),
      .trail_data_i       (trail_data_i),
      .trail_data_ready_i (trail_data_ready_i),
      .trail_retire_i     (trail_retire_i),
      .trail_aux_out_i    (trail_aux_out_i),
      .lead_fetch_o       (gate.lead_fetch),
      .lead_data_o        (gate.lead_data),
      .lead_retire_o      (gate.lead_retire),
      .lead_aux_out_o     (gate.lead_aux_out),
      .trail_fetch_o      (gate.trail_fetch),
      .trail_data_o       (gate.trail_data),
      .trail_retire_o     (gate.trail_retire),
      .trail_aux_out_o    (gate.trail_aux_out)
  );

  // ==========================================================================
  // Reset and outputs
  // ==========================================================================

  // Reset is forced in the first cycle only and free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assert (gold == gate);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  // The cancel pulses may differ only while nothing is armed and no arming
  // write is under way, which holds in the first cycle after reset, so the
  // differing pulse leaves the selection as it is.
  always_comb begin
    assert (u_gold_regs.pready_q == u_gate_regs.pready_q);
    assert (u_gold_regs.setup_q == u_gate_regs.setup_q);
    assert (u_gold_regs.rollback_en_q == u_gate_regs.rollback_en_q);
    assert (u_gold_regs.irq_en_q == u_gate_regs.irq_en_q);
    assert (u_gold_regs.lock_q == u_gate_regs.lock_q);
    assert (u_gold_regs.retry_limit_q == u_gate_regs.retry_limit_q);
    assert (u_gold_regs.retry_window_q == u_gate_regs.retry_window_q);
    assert (u_gold_regs.bus_timeout_q == u_gate_regs.bus_timeout_q);
    assert (u_gold_regs.inject_cfg_q == u_gate_regs.inject_cfg_q);
    assert (u_gold_regs.inject_write_q == u_gate_regs.inject_write_q);
    assert (u_gold_regs.selftest_start_q == u_gate_regs.selftest_start_q);
    assert (u_gold_regs.cause_q == u_gate_regs.cause_q);
    assert (u_gold_regs.bus_error_addr_q == u_gate_regs.bus_error_addr_q);
    assert (u_gold_regs.stray_q == u_gate_regs.stray_q);
    assert (u_gold_regs.mem_windows_q == u_gate_regs.mem_windows_q);
    assert (u_gold_inject.armed_q == u_gate_inject.armed_q);
    assert (u_gold_inject.armed_cfg_q == u_gate_inject.armed_cfg_q);
    assert (u_gold_inject.active_q == u_gate_inject.active_q);
    assert (u_gold_inject.active_cfg_q == u_gate_inject.active_cfg_q);
    assert (u_gold_inject.fetch_waiting_q == u_gate_inject.fetch_waiting_q);
    assert (u_gold_inject.data_waiting_q == u_gate_inject.data_waiting_q);
    assert (u_gold_inject.live_q == u_gate_inject.live_q);
    assert ((u_gold_regs.inject_cancel_q == u_gate_regs.inject_cancel_q)
            || (!u_gold_inject.armed_q && !u_gold_regs.inject_write_q));
  end

endmodule
