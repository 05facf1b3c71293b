// ============================================================================
// tks_ls_recovery_formal.sv : recovery step order and rollback bound harness
// ============================================================================

module tks_ls_recovery_formal
  import tks_ls_pkg::*;
#(
    parameter int unsigned BeatCountW = 4
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input recovery_cfg_t                  cfg_i,
    input logic                           mismatch_i,
    input logic          [ NumGroups-1:0] mismatch_group_i,
    input logic                           rollback_error_i,
    input fatal_req_t                     fatal_req_i,
    input logic                           fetch_idle_i,
    input logic                           data_idle_i,
    input logic                           checkpoint_busy_i,
    input logic          [BeatCountW-1:0] staged_at_flag_i,
    input logic                           restore_corrected_i,
    input logic                           restore_double_i,
    input logic          [     AddrW-1:0] checkpoint_pc_i,
    input logic                           checkpoint_pc_single_i,
    input logic                           checkpoint_pc_double_i,
    input logic                           instruction_done_i
);

  // Small build
  localparam int unsigned NSTATE = 32;
  localparam int unsigned SKEW = 1;
  localparam int unsigned MAX_BEATS = 4;
  localparam int unsigned CoreIndexW = $clog2(NSTATE);
  localparam int unsigned RollbackBound = NSTATE + MAX_BEATS + SKEW + 16;
  localparam int unsigned CountW = 7;

  step_e                      step;
  logic                       flag;
  logic                       hold;
  logic                       flush;
  logic                       compare_enable;
  logic                       load;
  logic                       read;
  logic      [CoreIndexW-1:0] read_index;
  logic                       restart;
  logic      [     AddrW-1:0] restart_pc;
  logic                       rollback;
  logic                       corrected;
  logic                       fatal;
  fatal_e                     fatal_cause;
  logic      [     AddrW-1:0] mismatch_pc;
  logic      [ NumGroups-1:0] mismatch_group;
  counters_t                  counters;

  logic                       checkpoint_idle;
  logic                       load_done;
  logic                       restore_valid;
  logic                       restore_double;
  logic                       restore_corrected;

  tks_ls_recovery #(
      .NSTATE   (NSTATE),
      .SKEW     (SKEW),
      .MAX_BEATS(MAX_BEATS)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .mismatch_i            (mismatch_i),
      .mismatch_group_i      (mismatch_group_i),
      .rollback_error_i      (rollback_error_i),
      .fatal_req_i           (fatal_req_i),
      .fetch_idle_i          (fetch_idle_i),
      .data_idle_i           (data_idle_i),
      .checkpoint_idle_i     (checkpoint_idle),
      .load_done_i           (load_done),
      .restore_valid_i       (restore_valid),
      .restore_corrected_i   (restore_corrected),
      .restore_double_i      (restore_double),
      .checkpoint_pc_i       (checkpoint_pc_i),
      .checkpoint_pc_single_i(checkpoint_pc_single_i),
      .checkpoint_pc_double_i(checkpoint_pc_double_i),
      .instruction_done_i    (instruction_done_i),
      .step_o                (step),
      .flag_o                (flag),
      .hold_o                (hold),
      .flush_o               (flush),
      .compare_enable_o      (compare_enable),
      .load_o                (load),
      .read_o                (read),
      .read_index_o          (read_index),
      .restart_o             (restart),
      .restart_pc_o          (restart_pc),
      .rollback_o            (rollback),
      .corrected_o           (corrected),
      .fatal_o               (fatal),
      .fatal_cause_o         (fatal_cause),
      .mismatch_pc_o         (mismatch_pc),
      .mismatch_group_o      (mismatch_group),
      .counters_o            (counters)
  );

  // ==========================================================================
  // Checkpoint model
  // ==========================================================================

  // The load takes NSTATE cycles, a restore word returns two cycles after its
  // read, and the staging holds at most MAX_BEATS committed beats at the flag
  // and empties one per cycle from the next cycle on, one cycle later than
  // the checkpoint unit does.
  logic                  init_q = 1'b1;
  logic [CoreIndexW-1:0] load_count_q;
  logic                  load_done_q;
  logic [           1:0] read_pipe_q;
  logic [BeatCountW-1:0] staged_q;
  logic                  flag_run;

  assign flag_run          = step == StepRun && flag;
  assign load_done         = load_done_q;
  assign restore_valid     = read_pipe_q[1] && !restore_double_i;
  assign restore_double    = read_pipe_q[1] && restore_double_i;
  assign restore_corrected = read_pipe_q[1] && restore_corrected_i && !restore_double_i;
  assign checkpoint_idle   = staged_q == '0 && (step != StepRun || !checkpoint_busy_i);

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      load_count_q <= '0;
      load_done_q  <= 1'b0;
      read_pipe_q  <= '0;
      staged_q     <= '0;
    end else begin
      if (load && !load_done_q) begin
        load_count_q <= load_count_q + CoreIndexW'(1);
        load_done_q  <= load_count_q == CoreIndexW'(NSTATE - 1);
      end
      read_pipe_q <= {read_pipe_q[0], read};
      if (flag_run) begin
        staged_q <= staged_at_flag_i;
      end else if (staged_q != '0) begin
        staged_q <= staged_q - BeatCountW'(1);
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    assume (rst_ni == !init_q);
    assume (staged_at_flag_i <= BeatCountW'(MAX_BEATS));
  end

  // ==========================================================================
  // Reference counters
  // ==========================================================================

  step_e                  step_q;
  logic                   past_q;
  logic  [    CountW-1:0] step_cycles_q;
  logic  [    CountW-1:0] rollback_cycles_q;
  logic                   rolling_q;
  logic  [CoreIndexW-1:0] read_index_q;
  logic                   read_q;
  logic                   busy;
  logic  [    CountW-1:0] step_cycles;

  // Cycles spent in the current step, this one included
  always_comb begin
    if (step != step_q || !past_q) begin
      step_cycles = CountW'(1);
    end else if (step_cycles_q != '1) begin
      step_cycles = step_cycles_q + CountW'(1);
    end else begin
      step_cycles = step_cycles_q;
    end
  end

  assign busy = (step == StepFlush || step == StepDrain) && !(fetch_idle_i && data_idle_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q            <= StepStart;
      past_q            <= 1'b0;
      step_cycles_q     <= '0;
      rollback_cycles_q <= '0;
      rolling_q         <= 1'b0;
      read_q            <= 1'b0;
      read_index_q      <= '0;
    end else begin
      step_q        <= step;
      past_q        <= 1'b1;
      read_q        <= read;
      read_index_q  <= read_index;
      step_cycles_q <= step_cycles;
      if (flag_run || (rolling_q && busy)) begin
        rollback_cycles_q <= CountW'(1);
      end else if (rolling_q && rollback_cycles_q != '1) begin
        rollback_cycles_q <= rollback_cycles_q + CountW'(1);
      end
      if (flag_run) begin
        rolling_q <= 1'b1;
      end else if (restart || step == StepFatal) begin
        rolling_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni && past_q) begin
      // Steps in order
      if (step_q == StepStart) assert (step inside {StepStart, StepRestart, StepFatal});
      if (step_q == StepRun) assert (step inside {StepRun, StepFlush, StepFatal});
      if (step_q == StepFlush) assert (step inside {StepDrain, StepFatal});
      if (step_q == StepDrain) assert (step inside {StepDrain, StepRestore, StepFatal});
      if (step_q == StepRestore) assert (step inside {StepRestore, StepRestart, StepFatal});
      if (step_q == StepRestart) assert (step inside {StepRestart, StepRun, StepFatal});
      if (step_q == StepFatal) assert (step == StepFatal);

      // RUN only after the trail restart, RESTART lasting SKEW + 1 cycles
      if (step_q == StepRestart && step == StepRun) assert (step_cycles_q == CountW'(SKEW + 1));
      if (step == StepRestart) assert (step_cycles <= CountW'(SKEW + 1));
      if (step == StepRestart) assert (hold);
      assert (restart == (step == StepRestart && step_cycles == CountW'(1)));

      // Restore reads one per cycle in order
      if (read) assert (step == StepRestore);
      if (read && !read_q) assert (read_index == '0);
      if (read && read_q) assert (read_index == read_index_q + CoreIndexW'(1));
      if (read_q && !read && step == StepRestore) assert (read_index_q == CoreIndexW'(NSTATE - 1));

      // START, FLUSH and RESTORE lengths
      if (step == StepStart) assert (step_cycles <= CountW'(NSTATE + 1));
      if (step == StepRestore) assert (step_cycles <= CountW'(NSTATE + 2));

      // Rollback bound from the later of the flag and the last busy cycle
      if (rolling_q) assert (rollback_cycles_q <= CountW'(RollbackBound));

      // Outputs tied to the step
      assert (hold == flag);
      assert (flush == (step inside {StepStart, StepFlush, StepFatal}));
      assert (fatal == (step == StepFatal));
      if (fatal) assert (fatal_cause != FatalNone);

      cover (step_q == StepRestart && step == StepRun && counters.rollbacks != '0);
      cover (rolling_q && restart && rollback_cycles_q >= CountW'(NSTATE + MAX_BEATS));
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{compare_enable, restart_pc, rollback, corrected, mismatch_pc,
                            mismatch_group, counters.mismatches, counters.corrected,
                            counters.instructions};

endmodule
