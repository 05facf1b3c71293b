// ============================================================================
// tks_foc_pwm_formal.sv : carrier, compare load, trigger and pulse harness
// ============================================================================

module tks_foc_pwm_formal
  import tks_foc_pkg::*;
#(
    parameter int unsigned PERIOD_W = 4
) (
    input logic     clk_i,
    input logic     rst_ni,
    input cfg_t     cfg_i,
    input logic     tripped_i,
    input logic     busy_i,
    input logic     pending_valid_i,
    input cmp_set_t pending_i
);

  // Stretches are counted up to a few carrier periods
  localparam int unsigned StretchW = PERIOD_W + 2;
  localparam int unsigned TrigCountW = 2;

  logic                     take;
  logic                     active_valid;
  cmp_set_t                 active;
  leg_req_e   [NumLegs-1:0] leg_req;
  logic                     adc_trig;
  logic                     late;
  run_state_e               state;
  logic                     running;
  mode_e                    mode;

  tks_foc_pwm #(
      .PERIOD_W(PERIOD_W)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .tripped_i      (tripped_i),
      .busy_i         (busy_i),
      .pending_valid_i(pending_valid_i),
      .pending_i      (pending_i),
      .take_o         (take),
      .active_valid_o (active_valid),
      .active_o       (active),
      .leg_req_o      (leg_req),
      .adc_trig_o     (adc_trig),
      .late_o         (late),
      .state_o        (state),
      .running_o      (running),
      .mode_o         (mode)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Reset in the first cycle only. MIN_PULSE is stopped-only, so it is held.
  // Every pending set obeys the minimum pulse rule for its own PERIOD, and
  // every PERIOD fits the carrier and is at least 2 x MIN_PULSE. The
  // registers and every pending set keep the trigger delay below their PERIOD.
  logic                            init_q = 1'b1;
  logic [  TimeW-1:0]              min_pulse_q;
  logic [NumLegs-1:0][PeriodW-1:0] pending_compare;

  assign pending_compare = {pending_i.cmp_c, pending_i.cmp_b, pending_i.cmp_a};

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    min_pulse_q <= cfg_i.min_pulse;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (cfg_i.min_pulse == min_pulse_q);
    end
    assume (cfg_i.mode inside {ModeCurrent, ModeVoltage, ModeDuty});
    assume (cfg_i.period != '0 && cfg_i.period < PeriodW'(1 << PERIOD_W));
    assume (cfg_i.trig_delay < cfg_i.period);
    assume (pending_i.period < PeriodW'(1 << PERIOD_W));
    assume (pending_i.period != '0);
    assume (pending_i.trig_delay < pending_i.period);
    assume (pending_i.period >= 2 * PeriodW'(cfg_i.min_pulse));
    for (int leg = 0; leg < NumLegs; leg++) begin
      assume (pending_compare[leg] <= pending_i.period);
      assume (pending_compare[leg] == '0 || pending_compare[leg] >= PeriodW'(cfg_i.min_pulse));
      assume (pending_compare[leg] == pending_i.period ||
              pending_i.period - pending_compare[leg] >= PeriodW'(cfg_i.min_pulse));
    end
  end

  // ==========================================================================
  // Reference carrier
  // ==========================================================================

  // phase counts the cycles of the current half, so the carrier count is
  // phase on the way up and PERIOD - phase on the way down
  logic                up_q;
  logic [PERIOD_W-1:0] phase_q;
  logic [PERIOD_W-1:0] period_q;
  logic                double_q;
  logic [PERIOD_W-1:0] delay_q;
  logic                half_end;
  logic                valley_next;
  logic                update_point;
  logic                update_next;
  logic [PERIOD_W-1:0] count;

  assign count        = up_q ? phase_q : period_q - phase_q;
  assign half_end     = PeriodW'(phase_q) + 1 >= PeriodW'(period_q);
  assign valley_next  = !up_q && half_end;
  assign update_next  = half_end && (!up_q || double_q);
  assign update_point = phase_q == '0 && (up_q || double_q);

  // ==========================================================================
  // Reference run state and sets
  // ==========================================================================

  logic                               stopped_q;
  logic                               run;
  logic                               set_fits;
  logic                               load;
  logic                               leaving;
  mode_e                              mode_q;
  logic                               valid_q;
  logic  [ NumLegs-1:0][PERIOD_W-1:0] set_compare_q;
  logic  [PERIOD_W-1:0]               set_period_q;
  logic                               set_double_q;

  assign run = !stopped_q && !tripped_i;
  assign set_fits = valley_next || (pending_i.period == PeriodW'(period_q) &&
                                    pending_i.double_update == double_q);
  assign load = run && update_next && pending_valid_i && set_fits;
  assign leaving = !run || (update_next && !cfg_i.enable);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      up_q          <= 1'b1;
      phase_q       <= '0;
      period_q      <= PeriodReset[PERIOD_W-1:0];
      double_q      <= 1'b0;
      delay_q       <= TrigDelayReset[PERIOD_W-1:0];
      stopped_q     <= 1'b1;
      mode_q        <= ModeCurrent;
      valid_q       <= 1'b0;
      set_compare_q <= '0;
      set_period_q  <= '0;
      set_double_q  <= 1'b0;
    end else begin
      phase_q <= half_end ? '0 : phase_q + PERIOD_W'(1);
      up_q    <= half_end ? !up_q : up_q;
      if (valley_next) begin
        if (!run) begin
          period_q <= cfg_i.period[PERIOD_W-1:0];
          double_q <= cfg_i.double_update;
          delay_q  <= cfg_i.trig_delay[PERIOD_W-1:0];
        end else if (load) begin
          period_q <= pending_i.period[PERIOD_W-1:0];
          double_q <= pending_i.double_update;
        end
      end
      if (load) begin
        delay_q <= pending_i.trig_delay[PERIOD_W-1:0];
      end
      if (tripped_i || (run && update_next && !cfg_i.enable)) begin
        stopped_q <= 1'b1;
      end else if (stopped_q && valley_next && cfg_i.enable) begin
        stopped_q <= 1'b0;
      end
      if (update_next) begin
        mode_q <= cfg_i.mode;
      end
      if (leaving) begin
        valid_q <= 1'b0;
      end else if (load) begin
        valid_q      <= 1'b1;
        set_period_q <= pending_i.period[PERIOD_W-1:0];
        set_double_q <= pending_i.double_update;
        for (int leg = 0; leg < NumLegs; leg++) begin
          set_compare_q[leg] <= pending_compare[leg][PERIOD_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Reference legs and stretches
  // ==========================================================================

  leg_req_e [NumLegs-1:0]               reference;
  leg_req_e [NumLegs-1:0]               reference_q;
  leg_req_e [NumLegs-1:0]               leg_req_q;
  logic     [NumLegs-1:0][StretchW-1:0] stretch_q;
  logic                                 tripped_q;
  logic                                 trig_q;
  logic                                 late_q;
  logic                                 past_q;
  logic                                 update_point_q;
  cmp_set_t                             pending_q;
  logic                                 take_q;
  logic                                 active_valid_q;
  logic     [NumLegs-1:0][ PeriodW-1:0] active_compare;
  logic     [NumLegs-1:0][ PeriodW-1:0] active_compare_q;

  assign active_compare = {active.cmp_c, active.cmp_b, active.cmp_a};

  always_comb begin
    for (int leg = 0; leg < NumLegs; leg++) begin
      reference[leg] = LegOff;
      if (run && valid_q) begin
        if ((up_q && count < set_compare_q[leg]) || (!up_q && count <= set_compare_q[leg])) begin
          reference[leg] = LegHigh;
        end else begin
          reference[leg] = LegLow;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reference_q      <= {NumLegs{LegOff}};
      leg_req_q        <= {NumLegs{LegOff}};
      stretch_q        <= '0;
      tripped_q        <= 1'b0;
      trig_q           <= 1'b0;
      late_q           <= 1'b0;
      past_q           <= 1'b0;
      pending_q        <= '0;
      take_q           <= 1'b0;
      active_valid_q   <= 1'b0;
      active_compare_q <= '0;
    end else begin
      reference_q      <= reference;
      leg_req_q        <= leg_req;
      tripped_q        <= tripped_i;
      trig_q           <= run && (up_q || double_q) && phase_q == delay_q;
      late_q           <= run && update_next && busy_i;
      past_q           <= 1'b1;
      pending_q        <= pending_i;
      take_q           <= take;
      active_valid_q   <= active_valid;
      active_compare_q <= active_compare;
      for (int leg = 0; leg < NumLegs; leg++) begin
        if (leg_req[leg] != leg_req_q[leg]) begin
          stretch_q[leg] <= StretchW'(1);
        end else if (stretch_q[leg] != '1) begin
          stretch_q[leg] <= stretch_q[leg] + StretchW'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Triggers per half-period
  // ==========================================================================

  // A trigger on adc_trig_o in cycle t belongs to cycle t - 1, so the
  // half-period of cycle t - 1 is kept for one cycle: whether an update point
  // started it and whether the block ran through it. trig_count_q counts its
  // triggers seen before cycle t, and a phase of 0 in cycle t shows that it
  // ended in t - 1.
  logic                  update_half;
  logic                  last_update_half_q;
  logic                  last_run_q;
  logic                  half_done;
  logic                  run_half;
  logic                  run_half_q;
  logic [TrigCountW-1:0] trig_count_q;
  logic [TrigCountW-1:0] trig_total;
  logic [  PERIOD_W-1:0] last_period_q;
  logic [  PERIOD_W-1:0] last_delay_q;

  // DOUBLE changes only at a valley, so it holds for a whole half-period
  assign update_half = up_q || double_q;
  assign run_half    = run && (phase_q == '0 || run_half_q);
  assign trig_total  = trig_count_q + TrigCountW'(adc_trig);
  assign half_done   = past_q && phase_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_update_half_q <= 1'b0;
      last_run_q         <= 1'b0;
      run_half_q         <= 1'b0;
      trig_count_q       <= '0;
      last_period_q      <= '0;
      last_delay_q       <= '0;
    end else begin
      last_update_half_q <= update_half;
      last_run_q         <= run;
      run_half_q         <= run_half;
      trig_count_q       <= phase_q == '0 ? '0 : trig_total;
      last_period_q      <= period_q;
      last_delay_q       <= delay_q;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Carrier, run state and mode follow the reference
      assert (u_dut.count_q == count);
      assert (u_dut.down_q == !up_q);
      assert (u_dut.period_q == period_q);
      assert (u_dut.double_q == double_q);
      assert (u_dut.trig_delay_q == delay_q);
      assert (running == run);
      assert (state == (tripped_i ? StateTripped : stopped_q ? StateStopped : StateRunning));
      assert (mode == mode_q);
      assert (take == load);

      // The active set changes only at update points, as a whole, and runs
      // against the PERIOD and DOUBLE it was computed for
      assert (active_valid == valid_q);
      if (valid_q) begin
        assert (set_period_q == period_q && set_double_q == double_q);
        for (int leg = 0; leg < NumLegs; leg++) begin
          assert (active_compare[leg] == PeriodW'(set_compare_q[leg]));
        end
      end
      if (past_q && active_valid && (!active_valid_q || active_compare != active_compare_q)) begin
        assert (update_point && take_q);
        assert (active_compare == {pending_q.cmp_c, pending_q.cmp_b, pending_q.cmp_a});
        assert (active.period == pending_q.period);
        assert (active.double_update == pending_q.double_update);
      end
      assert (active.period == PeriodW'(period_q) && active.double_update == double_q);

      // Registered outputs
      assert (leg_req == reference_q);
      assert (adc_trig == trig_q);
      assert (late == late_q);

      // The delay in effect lies below the PERIOD in effect
      assert (delay_q < period_q);
      assert (u_dut.trig_delay_q < u_dut.period_q);

      // A trigger only while RUNNING in a half-period that an update point
      // started, at most one in each, and exactly one where the block ran
      // through the whole half-period
      if (adc_trig) begin
        assert (past_q && last_run_q && last_update_half_q);
      end
      assert (trig_total <= TrigCountW'(1));
      if (half_done && last_update_half_q && run_half_q) begin
        assert (trig_total == TrigCountW'(1));
      end

      // Every stretch of a leg reference ended by another request is at
      // least MIN_PULSE long, unless a trip turned the reference off
      for (int leg = 0; leg < NumLegs; leg++) begin
        if (past_q && leg_req_q[leg] != LegOff && leg_req[leg] != leg_req_q[leg] && !tripped_q)
        begin
          assert (stretch_q[leg] >= StretchW'(cfg_i.min_pulse));
        end
      end

      cover (past_q && take_q && !up_q && phase_q == '0);
      cover (past_q && take_q && up_q && phase_q == '0 && period_q != PeriodReset[PERIOD_W-1:0]);
      cover (past_q && leg_req_q[0] == LegHigh && leg_req[0] == LegLow &&
             stretch_q[0] == StretchW'(cfg_i.min_pulse) && cfg_i.min_pulse == TimeW'(3));
      cover (adc_trig && double_q && !up_q && delay_q == PERIOD_W'(2));
      cover (past_q && take_q && !up_q && phase_q == '0 && delay_q != last_delay_q);
      cover (past_q && take_q && up_q && phase_q == '0 && delay_q >= last_period_q);
      cover (late && running);
    end
  end

endmodule
