// ============================================================================
// mutant_27_miter.sv : recovery step machine against its mutant
// ============================================================================

module mutant_27_miter
  import tks_ls_pkg::*;
#(
    parameter int unsigned NSTATE    = 64,
    parameter int unsigned SKEW      = 2,
    parameter int unsigned MAX_BEATS = 4,

    localparam int unsigned CoreIndexW = $clog2(NSTATE)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input recovery_cfg_t              cfg_i,
    input logic                       mismatch_i,
    input logic       [NumGroups-1:0] mismatch_group_i,
    input logic                       rollback_error_i,
    input fatal_req_t                 fatal_req_i,
    input logic                       fetch_idle_i,
    input logic                       data_idle_i,
    input logic                       checkpoint_idle_i,
    input logic                       load_done_i,
    input logic                       restore_valid_i,
    input logic                       restore_corrected_i,
    input logic                       restore_double_i,
    input logic       [    AddrW-1:0] checkpoint_pc_i,
    input logic                       checkpoint_pc_single_i,
    input logic                       checkpoint_pc_double_i,
    input logic                       instruction_done_i
);

  typedef struct packed {
    step_e                     step;
    logic                      flag;
    logic                      hold;
    logic                      flush;
    logic                      compare_enable;
    logic                      load;
    logic                      read;
    logic      [CoreIndexW-1:0] read_index;
    logic                      restart;
    logic      [     AddrW-1:0] restart_pc;
    logic                      rollback;
    logic                      corrected;
    logic                      fatal;
    fatal_e                    fatal_cause;
    logic      [     AddrW-1:0] mismatch_pc;
    logic      [ NumGroups-1:0] mismatch_group;
    counters_t                 counters;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  tks_ls_recovery #(
      .NSTATE   (NSTATE),
      .SKEW     (SKEW),
      .MAX_BEATS(MAX_BEATS)
  ) u_gold (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .mismatch_i            (mismatch_i),
      .mismatch_group_i      (mismatch_group_i),
      .rollback_error_i      (rollback_error_i),
      .fatal_req_i           (fatal_req_i),
      .fetch_idle_i          (fetch_idle_i),
      .data_idle_i           (data_idle_i),
      .checkpoint_idle_i     (checkpoint_idle_i),
      .load_done_i           (load_done_i),
      .restore_valid_i       (restore_valid_i),
      .restore_corrected_i   (restore_corrected_i),
      .restore_double_i      (restore_double_i),
      .checkpoint_pc_i       (checkpoint_pc_i),
      .checkpoint_pc_single_i(checkpoint_pc_single_i),
      .checkpoint_pc_double_i(checkpoint_pc_double_i),
      .instruction_done_i    (instruction_done_i),
      .step_o                (gold.step),
      .flag_o                (gold.flag),
      .hold_o                (gold.hold),
      .flush_o               (gold.flush),
      .compare_enable_o      (gold.compare_enable),
      .load_o                (gold.load),
      .read_o                (gold.read),
      .read_index_o          (gold.read_index),
      .restart_o             (gold.restart),
      .restart_pc_o          (gold.restart_pc),
      .rollback_o            (gold.rollback),
      .corrected_o           (gold.corrected),
      .fatal_o               (gold.fatal),
      .fatal_cause_o         (gold.fatal_cause),
      .mismatch_pc_o         (gold.mismatch_pc),
      .mismatch_group_o      (gold.mismatch_group),
      .counters_o            (gold.counters)
  );

  tks_ls_recovery_mutant #(
      .NSTATE   (NSTATE),
      .SKEW     (SKEW),
      .MAX_BEATS(MAX_BEATS)
  ) u_gate (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .mismatch_i            (mismatch_i),
      .mismatch_group_i      (mismatch_group_i),
      .rollback_error_i      (rollback_error_i),
      .fatal_req_i           (fatal_req_i),
      .fetch_idle_i          (fetch_idle_i),
      .data_idle_i           (data_idle_i),
      .checkpoint_idle_i     (checkpoint_idle_i),
      .load_done_i           (load_done_i),
      .restore_valid_i       (restore_valid_i),
      .restore_corrected_i   (restore_corrected_i),
      .restore_double_i      (restore_double_i),
      .checkpoint_pc_i       (checkpoint_pc_i),
      .checkpoint_pc_single_i(checkpoint_pc_single_i),
      .checkpoint_pc_double_i(checkpoint_pc_double_i),
      .instruction_done_i    (instruction_done_i),
      .step_o                (gate.step),
      .flag_o                (gate.flag),
      .hold_o                (gate.hold),
      .flush_o               (gate.flush),
      .compare_enable_o      (gate.compare_enable),
      .load_o                (gate.load),
      .read_o                (gate.read),
      .read_index_o          (gate.read_index),
      .restart_o             (gate.restart),
      .restart_pc_o          (gate.restart_pc),
      .rollback_o            (gate.rollback),
      .corrected_o           (gate.corrected),
      .fatal_o               (gate.fatal),
      .fatal_cause_o         (gate.fatal_cause),
      .mismatch_pc_o         (gate.mismatch_pc),
      .mismatch_group_o      (gate.mismatch_group),
      .counters_o            (gate.counters)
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

  // The returned-word count is cleared on entry to RESTORE and read only in
  // that step, so the two may differ only outside it.
  always_comb begin
    assert (u_gold.step_q == u_gate.step_q);
    assert (u_gold.error_q == u_gate.error_q);
    assert (u_gold.flush_q == u_gate.flush_q);
    assert (u_gold.fatal_q == u_gate.fatal_q);
    assert (u_gold.cause_q == u_gate.cause_q);
    assert (u_gold.since_restart_q == u_gate.since_restart_q);
    assert (u_gold.retry_count_q == u_gate.retry_count_q);
    assert (u_gold.drain_cycles_q == u_gate.drain_cycles_q);
    assert (u_gold.read_q == u_gate.read_q);
    assert (u_gold.read_index_q == u_gate.read_index_q);
    assert (u_gold.restart_q == u_gate.restart_q);
    assert (u_gold.restart_count_q == u_gate.restart_count_q);
    assert (u_gold.restart_pc_q == u_gate.restart_pc_q);
    assert (u_gold.mismatch_pc_q == u_gate.mismatch_pc_q);
    assert (u_gold.mismatch_group_q == u_gate.mismatch_group_q);
    assert (u_gold.counters_q == u_gate.counters_q);
    assert (u_gold.step_q != StepRestore || (u_gold.returned_q == u_gate.returned_q));
  end

endmodule
