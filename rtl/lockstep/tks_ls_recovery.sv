// ============================================================================
// tks_ls_recovery.sv : rollback step machine, retry policy and counters
// ============================================================================

`include "tks_assert.svh"

module tks_ls_recovery
  import tks_ls_pkg::*;
#(
    parameter int unsigned NSTATE    = 64,
    parameter int unsigned SKEW      = 2,
    parameter int unsigned MAX_BEATS = 4,

    localparam int unsigned CoreIndexW = $clog2(NSTATE)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input recovery_cfg_t cfg_i,

    // Flag and fatal sources
    input logic                       mismatch_i,
    input logic       [NumGroups-1:0] mismatch_group_i,
    input logic                       rollback_error_i,
    input fatal_req_t                 fatal_req_i,

    // Drain, load and restore status
    input logic fetch_idle_i,
    input logic data_idle_i,
    input logic checkpoint_idle_i,
    input logic load_done_i,
    input logic restore_valid_i,
    input logic restore_corrected_i,
    input logic restore_double_i,

    // Checkpoint
    input logic [AddrW-1:0] checkpoint_pc_i,
    input logic             checkpoint_pc_single_i,
    input logic             checkpoint_pc_double_i,
    input logic             instruction_done_i,

    // Control
    output step_e                  step_o,
    output logic                   flag_o,
    output logic                   hold_o,
    output logic                   flush_o,
    output logic                   compare_enable_o,
    output logic                   load_o,
    output logic                   read_o,
    output logic  [CoreIndexW-1:0] read_index_o,
    output logic                   restart_o,
    output logic  [     AddrW-1:0] restart_pc_o,

    // Events and status
    output logic                      rollback_o,
    output logic                      corrected_o,
    output logic                      fatal_o,
    output fatal_e                    fatal_cause_o,
    output logic      [    AddrW-1:0] mismatch_pc_o,
    output logic      [NumGroups-1:0] mismatch_group_o,
    output counters_t                 counters_o
);

  `TKS_STATIC_ASSERT(g_nstate_range, NSTATE == 32 || NSTATE == 64, "NSTATE must be 32 or 64")
  `TKS_STATIC_ASSERT(g_skew_range, SKEW >= 1 && SKEW <= SkewMax, "SKEW out of range")
  `TKS_STATIC_ASSERT(g_beats_range, MAX_BEATS >= 1 && MAX_BEATS <= MaxBeatsMax,
                     "MAX_BEATS out of range")

  localparam int unsigned RestartW = $clog2(SkewMax + 1);
  localparam int unsigned ReturnW = CoreIndexW + 1;
  localparam int unsigned NumCauses = 9;

  // ==========================================================================
  // Step register and flag
  // ==========================================================================

  step_e step_q;
  step_e step_d;
  logic  error_q;

  logic  in_run;
  logic  in_drain;
  logic  in_restore;
  logic  flag_run;

  assign in_run     = step_q == StepRun;
  assign in_drain   = step_q == StepDrain;
  assign in_restore = step_q == StepRestore;

  // A parity error counts one cycle late, so the flag is built from flops
  // and the registered compare result only.
  assign flag_run   = in_run && (mismatch_i || error_q);
  assign flag_o     = !in_run || mismatch_i || error_q;

  // ==========================================================================
  // Retry policy
  // ==========================================================================

  logic [RetryWindowW-1:0] since_restart_q;
  logic [ RetryLimitW-1:0] retry_count_q;
  logic [ RetryLimitW-1:0] retry_base;
  logic                    retry_exhausted;

  // Clear first when the window was met, then compare with the limit. A
  // count above a lowered limit is taken as reaching it.
  always_comb begin
    retry_base      = since_restart_q >= cfg_i.retry_window ? '0 : retry_count_q;
    retry_exhausted = retry_base >= cfg_i.retry_limit;
  end

  // ==========================================================================
  // Drain, restore and restart progress
  // ==========================================================================

  logic [BusTimeoutW-1:0] drain_cycles_q;
  logic                   drain_done;
  logic                   drain_timeout;

  logic                   read_q;
  logic [ CoreIndexW-1:0] read_index_q;
  logic [    ReturnW-1:0] returned_q;
  logic                   restore_done;

  logic                   restart_q;
  logic [   RestartW-1:0] restart_count_q;
  logic [      AddrW-1:0] restart_pc_q;
  logic                   restart_done;

  logic                   load_finished;
  logic                   pc_check;

  // drain_cycles_q holds n in the n-th DRAIN cycle
  assign drain_done    = in_drain && fetch_idle_i && data_idle_i && checkpoint_idle_i;
  assign drain_timeout = in_drain && !drain_done && (drain_cycles_q >= cfg_i.bus_timeout);

  assign restore_done  = in_restore && restore_valid_i && (returned_q == ReturnW'(NSTATE - 1));
  assign restart_done  = (step_q == StepRestart) && (restart_count_q == RestartW'(SKEW));
  assign load_finished = (step_q == StepStart) && load_done_i;

  // The checkpoint PC is checked once, as it is taken for the restart
  assign pc_check      = load_finished || restore_done;

  // ==========================================================================
  // Fatal causes
  // ==========================================================================

  logic   [NumCauses-1:0] cause_raised;
  logic                   fatal_now;
  fatal_e                 cause_lowest;

  always_comb begin
    cause_raised = '0;
    cause_raised[FatalCompare] = fatal_req_i.compare;
    cause_raised[FatalSelftest] = fatal_req_i.selftest;
    cause_raised[FatalQueue] = fatal_req_i.queue_parity;
    cause_raised[FatalDeviceRead] = fatal_req_i.device_read;
    cause_raised[FatalCheckpoint] = fatal_req_i.checkpoint
                                  || (in_restore && restore_double_i)
                                  || (pc_check && checkpoint_pc_double_i);
    cause_raised[FatalPermanent] = fatal_req_i.permanent || (flag_run && retry_exhausted);
    cause_raised[FatalTimeout] = fatal_req_i.timeout || drain_timeout;
    cause_raised[FatalMismatch] = flag_run && !cfg_i.rollback_en;
  end

  always_comb begin
    cause_lowest = FatalNone;
    for (int code = NumCauses - 1; code > 0; code--) begin
      if (cause_raised[code]) begin
        cause_lowest = fatal_e'(code);
      end
    end
  end

  assign fatal_now = (step_q != StepFatal) && (cause_raised != '0);

  // ==========================================================================
  // Step sequence
  // ==========================================================================

  always_comb begin
    step_d = step_q;
    unique case (step_q)
      StepStart:   if (load_finished) step_d = StepRestart;
      StepRun:     if (flag_run) step_d = StepFlush;
      StepFlush:   step_d = StepDrain;
      StepDrain:   if (drain_done) step_d = StepRestore;
      StepRestore: if (restore_done) step_d = StepRestart;
      StepRestart: if (restart_done) step_d = StepRun;
      default:     step_d = StepFatal;
    endcase
    if (fatal_now) begin
      step_d = StepFatal;
    end
  end

  logic   enter_restart;
  logic   flush_q;
  logic   fatal_q;
  fatal_e cause_q;

  assign enter_restart = (step_d == StepRestart) && (step_q != StepRestart);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= StepStart;
      error_q <= 1'b0;
      flush_q <= 1'b1;
      fatal_q <= 1'b0;
      cause_q <= FatalNone;
    end else begin
      step_q  <= step_d;
      error_q <= in_run && rollback_error_i;
      flush_q <= step_d inside {StepStart, StepFlush, StepFatal};
      fatal_q <= step_d == StepFatal;
      if (fatal_now) begin
        cause_q <= cause_lowest;
      end
    end
  end

  // Retry count and instructions since the last restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_restart_q <= '0;
      retry_count_q   <= '0;
    end else begin
      if (enter_restart) begin
        since_restart_q <= '0;
      end else if (instruction_done_i && since_restart_q != '1) begin
        since_restart_q <= since_restart_q + RetryWindowW'(1);
      end
      if (flag_run && !fatal_now) begin
        retry_count_q <= retry_base + RetryLimitW'(1);
      end
    end
  end

  // Drain cycle count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_cycles_q <= '0;
    end else if (step_q == StepFlush) begin
      drain_cycles_q <= BusTimeoutW'(1);
    end else if (in_drain && drain_cycles_q != '1) begin
      drain_cycles_q <= drain_cycles_q + BusTimeoutW'(1);
    end
  end

  // Restore reads, one per cycle from entry 0, and the words returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_index_q <= '0;
      returned_q   <= '0;
    end else begin
      if (step_d == StepRestore && !in_restore) begin
        read_q       <= 1'b1;
        read_index_q <= '0;
        returned_q   <= '0;
      end else if (read_q) begin
        read_q       <= read_index_q != CoreIndexW'(NSTATE - 1) && step_d == StepRestore;
        read_index_q <= read_index_q + CoreIndexW'(1);
      end
      if (in_restore && restore_valid_i) begin
        returned_q <= returned_q + ReturnW'(1);
      end
    end
  end

  // Lead restart in the first RESTART cycle, the trail's SKEW cycles later.
  // The restart PC stays put until the next restart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q       <= 1'b0;
      restart_count_q <= '0;
      restart_pc_q    <= '0;
    end else begin
      restart_q <= enter_restart;
      if (enter_restart) begin
        restart_count_q <= '0;
        restart_pc_q    <= checkpoint_pc_i;
      end else if (step_q == StepRestart) begin
        restart_count_q <= restart_count_q + RestartW'(1);
      end
    end
  end

  // ==========================================================================
  // Mismatch capture and counters
  // ==========================================================================

  logic      [    AddrW-1:0] mismatch_pc_q;
  logic      [NumGroups-1:0] mismatch_group_q;
  counters_t                 counters_q;

  logic                      corrected_word;
  logic                      corrected_pc;
  logic      [     CountW:0] corrected_sum;

  assign corrected_word = in_restore && restore_corrected_i;
  assign corrected_pc = pc_check && checkpoint_pc_single_i;
  assign corrected_sum  = {1'b0, counters_q.corrected}
                        + (CountW + 1)'(corrected_word)
                        + (CountW + 1)'(corrected_pc);

  // Group mask zero for a flag raised by a parity error alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_pc_q    <= '0;
      mismatch_group_q <= '0;
    end else if (flag_run) begin
      mismatch_pc_q    <= checkpoint_pc_i;
      mismatch_group_q <= mismatch_i ? mismatch_group_i : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else begin
      if (step_q == StepFlush && counters_q.rollbacks != '1) begin
        counters_q.rollbacks <= counters_q.rollbacks + CountW'(1);
      end
      if (flag_run && mismatch_i && counters_q.mismatches != '1) begin
        counters_q.mismatches <= counters_q.mismatches + CountW'(1);
      end
      if (corrected_word || corrected_pc) begin
        counters_q.corrected <= corrected_sum[CountW] ? '1 : corrected_sum[CountW-1:0];
      end
      if (instruction_done_i) begin
        counters_q.instructions <= counters_q.instructions + CountW'(1);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign step_o           = step_q;
  assign hold_o           = flag_o;
  assign flush_o          = flush_q;
  assign compare_enable_o = in_run;
  assign load_o           = step_q == StepStart;
  assign read_o           = read_q;
  assign read_index_o     = read_index_q;
  assign restart_o        = restart_q;
  assign restart_pc_o     = restart_pc_q;

  assign rollback_o       = step_q == StepFlush;
  assign corrected_o      = corrected_word || corrected_pc;
  assign fatal_o          = fatal_q;
  assign fatal_cause_o    = cause_q;
  assign mismatch_pc_o    = mismatch_pc_q;
  assign mismatch_group_o = mismatch_group_q;
  assign counters_o       = counters_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Steps in order
  `TKS_ASSERT(a_start_next, clk_i, rst_ni,
              step_q == StepStart |=> step_q inside {StepStart, StepRestart, StepFatal})
  `TKS_ASSERT(a_run_next, clk_i, rst_ni,
              step_q == StepRun |=> step_q inside {StepRun, StepFlush, StepFatal})
  `TKS_ASSERT(a_flush_one_cycle, clk_i, rst_ni,
              step_q == StepFlush |=> step_q inside {StepDrain, StepFatal})
  `TKS_ASSERT(a_drain_next, clk_i, rst_ni,
              step_q == StepDrain |=> step_q inside {StepDrain, StepRestore, StepFatal})
  `TKS_ASSERT(a_restore_next, clk_i, rst_ni,
              step_q == StepRestore |=> step_q inside {StepRestore, StepRestart, StepFatal})
  `TKS_ASSERT(a_restart_next, clk_i, rst_ni,
              step_q == StepRestart |=> step_q inside {StepRestart, StepRun, StepFatal})
  `TKS_ASSERT(a_fatal_absorbing, clk_i, rst_ni,
              step_q == StepFatal |=> step_q == StepFatal && $stable(fatal_cause_o))
  `TKS_ASSERT(a_fatal_level, clk_i, rst_ni, fatal_o == (step_q == StepFatal))
  `TKS_ASSERT(a_fatal_has_cause, clk_i, rst_ni, fatal_o |-> fatal_cause_o != FatalNone)
  `TKS_ASSERT(a_flush_steps, clk_i, rst_ni,
              flush_o == (step_q inside {StepStart, StepFlush, StepFatal}))

  // Restore reads one per cycle in order
  `TKS_ASSERT(a_read_in_restore, clk_i, rst_ni, read_o |-> in_restore)
  `TKS_ASSERT(a_read_first, clk_i, rst_ni, $rose(read_o) |-> read_index_o == '0)
  `TKS_ASSERT(a_read_next, clk_i, rst_ni,
              read_o && read_index_o != CoreIndexW'(NSTATE - 1) |=> (read_o && read_index_o == $past
              (read_index_o) + CoreIndexW'(1)) || step_q == StepFatal)
  `TKS_ASSERT(a_read_count, clk_i, rst_ni,
              read_o && read_index_o == CoreIndexW'(NSTATE - 1) |=> !read_o)
  `TKS_ASSERT(a_restore_all_read, clk_i, rst_ni,
              in_restore && step_d == StepRestart |-> !read_o && $past(read_o, 2))

  // Hold from the flag through the trail restart
  `TKS_ASSERT(a_hold_flag, clk_i, rst_ni, flag_o |-> hold_o)
  `TKS_ASSERT(a_hold_steps, clk_i, rst_ni, !in_run |-> hold_o)
  `TKS_ASSERT(a_hold_lead_restart, clk_i, rst_ni, restart_o |-> hold_o)
  for (genvar delay = 1; delay <= SKEW; delay++) begin : g_hold_restart
    `TKS_ASSERT(a_hold_trail_restart, clk_i, rst_ni, $past(restart_o, delay) |-> hold_o)
  end
  `TKS_ASSERT(a_run_after_trail, clk_i, rst_ni, in_run && $past(step_q) != StepRun |-> $past
                                                (restart_o, SKEW + 1))
  `TKS_ASSERT(a_restart_pc_stable, clk_i, rst_ni, step_q == StepRestart && !restart_o |-> $stable
                                                  (restart_pc_o))
  `TKS_ASSERT(a_restart_in_step, clk_i, rst_ni, restart_o |-> step_q == StepRestart)

  // Checkpoint staging empties within MAX_BEATS cycles of the flag
  `TKS_ASSERT(a_staging_drained, clk_i, rst_ni,
              in_drain && drain_cycles_q > BusTimeoutW'(MAX_BEATS) |-> checkpoint_idle_i)

  `TKS_ASSERT_KNOWN(a_step_known, clk_i, rst_ni, step_q)
  `TKS_ASSERT_KNOWN(a_control_known, clk_i, rst_ni, {flag_o, hold_o, flush_o, read_o, restart_o,
                                                     rollback_o, corrected_o})

  `TKS_COVER(c_rollback, clk_i, rst_ni, rollback_o)
  `TKS_COVER(c_permanent, clk_i, rst_ni, fatal_now && cause_lowest == FatalPermanent)
  `TKS_COVER(c_timeout, clk_i, rst_ni, fatal_now && cause_lowest == FatalTimeout)
  `TKS_COVER(c_parity_flag, clk_i, rst_ni, flag_run && !mismatch_i)

`ifndef SYNTHESIS
  // Rollback bound, counted from the later of the flag and the last cycle in
  // which the fetch or data port was still busy during the drain
  localparam int unsigned RollbackBound = NSTATE + MAX_BEATS + SKEW + 16;

  int unsigned rollback_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_cycles_q <= 0;
    end else if (flag_run || (step_q inside {StepFlush, StepDrain}
                               && !(fetch_idle_i && data_idle_i))) begin
      rollback_cycles_q <= 1;
    end else if (rollback_cycles_q != 0 && rollback_cycles_q < RollbackBound + 1) begin
      rollback_cycles_q <= rollback_cycles_q + 1;
    end
  end

  `TKS_ASSERT(a_rollback_bound, clk_i, rst_ni,
              restart_o && rollback_cycles_q != 0 |-> rollback_cycles_q <= RollbackBound)
`endif

endmodule
