// ============================================================================
// tks_foc_pwm.sv : carrier, update points, run state and leg references
// ============================================================================

`include "tks_assert.svh"

module tks_foc_pwm
  import tks_foc_pkg::*;
#(
    // Narrower carrier in the proofs only, which keep every PERIOD below 2^PERIOD_W
    parameter int unsigned PERIOD_W = PeriodW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  cfg_t                     cfg_i,
    input  logic                     tripped_i,
    input  logic                     busy_i,
    input  logic                     pending_valid_i,
    input  cmp_set_t                 pending_i,
    output logic                     take_o,
    output logic                     active_valid_o,
    output cmp_set_t                 active_o,
    output leg_req_e   [NumLegs-1:0] leg_req_o,
    output logic                     adc_trig_o,
    output logic                     late_o,
    output run_state_e               state_o,
    output logic                     running_o,
    output mode_e                    mode_o
);

  `TKS_STATIC_ASSERT(g_period_w_range, PERIOD_W >= 2 && PERIOD_W <= PeriodW,
                     "PERIOD_W must lie in 2 to the PERIOD field width")

  // ==========================================================================
  // Carrier
  // ==========================================================================

  logic [PERIOD_W-1:0] count_q;
  logic [PERIOD_W-1:0] count_d;
  logic                down_q;
  logic                down_d;
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] period_d;
  logic                double_q;
  logic                double_d;
  logic [PERIOD_W-1:0] trig_delay_q;
  logic [PERIOD_W-1:0] trig_delay_d;

  logic                valley_next;
  logic                peak_next;
  logic                update_next;

  // A period of 0 or 1 turns at once, so a bad value can never stall the count
  assign peak_next   = !down_q && ({1'b0, count_q} + 1'b1 >= {1'b0, period_q});
  assign valley_next = down_q && (count_q <= PERIOD_W'(1));
  assign update_next = valley_next || (double_q && peak_next);

  always_comb begin
    count_d = count_q + PERIOD_W'(1);
    down_d  = down_q;
    if (down_q) begin
      count_d = count_q - PERIOD_W'(1);
      if (valley_next) begin
        count_d = '0;
        down_d  = 1'b0;
      end
    end else if (peak_next) begin
      count_d = period_q;
      down_d  = 1'b1;
    end
  end

  // ==========================================================================
  // Run state
  // ==========================================================================

  run_state_e state_q;
  run_state_e state_d;
  mode_e      mode_q;
  mode_e      mode_d;
  logic       running;
  logic       stays_running;

  assign running       = (state_q == StateRunning) && !tripped_i;
  assign stays_running = running && !(update_next && !cfg_i.enable);

  always_comb begin
    state_d = state_q;
    if (tripped_i) begin
      state_d = StateStopped;
    end else if (running && update_next && !cfg_i.enable) begin
      state_d = StateStopped;
    end else if (state_q == StateStopped && valley_next && cfg_i.enable) begin
      state_d = StateRunning;
    end
  end

  assign mode_d = update_next ? cfg_i.mode : mode_q;

  // ==========================================================================
  // Compare set load
  // ==========================================================================

  // A set computed for another PERIOD or DOUBLE is loaded at a valley only,
  // together with its PERIOD and DOUBLE
  logic                             set_fits;
  logic                             take;
  logic                             active_valid_q;
  logic                             active_valid_d;
  logic [NumLegs-1:0][PERIOD_W-1:0] compare_q;
  logic [NumLegs-1:0][PERIOD_W-1:0] compare_d;
  logic [NumLegs-1:0][ PeriodW-1:0] pending_compare;

  assign pending_compare = {pending_i.cmp_c, pending_i.cmp_b, pending_i.cmp_a};
  assign set_fits = valley_next || (pending_i.period == PeriodW'(period_q) &&
                                    pending_i.double_update == double_q);
  assign take = running && update_next && pending_valid_i && set_fits;

  always_comb begin
    active_valid_d = active_valid_q;
    compare_d      = compare_q;
    if (!stays_running) begin
      active_valid_d = 1'b0;
      compare_d      = '0;
    end else if (take) begin
      active_valid_d = 1'b1;
      for (int leg = 0; leg < NumLegs; leg++) begin
        compare_d[leg] = pending_compare[leg][PERIOD_W-1:0];
      end
    end
  end

  // Carrier PERIOD and DOUBLE, replaced at a valley only. The trigger delay
  // travels with them, and with every set loaded at a peak, so that the delay
  // in effect always lies below the PERIOD in effect.
  always_comb begin
    period_d     = period_q;
    double_d     = double_q;
    trig_delay_d = trig_delay_q;
    if (valley_next && !running) begin
      period_d     = cfg_i.period[PERIOD_W-1:0];
      double_d     = cfg_i.double_update;
      trig_delay_d = cfg_i.trig_delay[PERIOD_W-1:0];
    end else if (take) begin
      trig_delay_d = pending_i.trig_delay[PERIOD_W-1:0];
      if (valley_next) begin
        period_d = pending_i.period[PERIOD_W-1:0];
        double_d = pending_i.double_update;
      end
    end
  end

  // ==========================================================================
  // Leg references and trigger
  // ==========================================================================

  leg_req_e [NumLegs-1:0] leg_req_q;
  leg_req_e [NumLegs-1:0] leg_req_d;
  logic                   trig_point;
  logic                   adc_trig_q;
  logic                   late_q;

  always_comb begin
    for (int leg = 0; leg < NumLegs; leg++) begin
      leg_req_d[leg] = LegOff;
      if (running && active_valid_q) begin
        if (down_q ? count_q <= compare_q[leg] : count_q < compare_q[leg]) begin
          leg_req_d[leg] = LegHigh;
        end else begin
          leg_req_d[leg] = LegLow;
        end
      end
    end
  end

  // Delay cycles after a valley, or after a peak while DOUBLE is in effect
  assign trig_point = down_q ? double_q && (count_q == period_q - trig_delay_q)
                             : count_q == trig_delay_q;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q        <= '0;
      down_q         <= 1'b0;
      period_q       <= PeriodReset[PERIOD_W-1:0];
      double_q       <= 1'b0;
      trig_delay_q   <= TrigDelayReset[PERIOD_W-1:0];
      state_q        <= StateStopped;
      mode_q         <= ModeCurrent;
      active_valid_q <= 1'b0;
      compare_q      <= '0;
      leg_req_q      <= {NumLegs{LegOff}};
      adc_trig_q     <= 1'b0;
      late_q         <= 1'b0;
    end else begin
      count_q        <= count_d;
      down_q         <= down_d;
      period_q       <= period_d;
      double_q       <= double_d;
      trig_delay_q   <= trig_delay_d;
      state_q        <= state_d;
      mode_q         <= mode_d;
      active_valid_q <= active_valid_d;
      compare_q      <= compare_d;
      leg_req_q      <= leg_req_d;
      adc_trig_q     <= running && trig_point;
      late_q         <= running && update_next && busy_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    active_o               = '0;
    active_o.cmp_a         = PeriodW'(compare_q[0]);
    active_o.cmp_b         = PeriodW'(compare_q[1]);
    active_o.cmp_c         = PeriodW'(compare_q[2]);
    active_o.period        = PeriodW'(period_q);
    active_o.double_update = double_q;
    active_o.trig_delay    = PeriodW'(trig_delay_q);
  end

  assign take_o         = take;
  assign active_valid_o = active_valid_q;
  assign leg_req_o      = leg_req_q;
  assign adc_trig_o     = adc_trig_q;
  assign late_o         = late_q;
  assign state_o        = tripped_i ? StateTripped : state_q;
  assign running_o      = running;
  assign mode_o         = mode_q;

  // The unit reads only the run and timing fields
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_take_at_update, clk_i, rst_ni, take_o |-> update_next && pending_valid_i)
  `TKS_ASSERT(a_count_in_period, clk_i, rst_ni, period_q == '0 || count_q <= period_q)
  `TKS_ASSERT(a_trig_in_period, clk_i, rst_ni, trig_delay_q < period_q)
  `TKS_ASSERT(a_period_at_valley, clk_i, rst_ni, !$stable({period_q, double_q})
                                                 |-> count_q == '0 && !down_q)
  `TKS_ASSERT(a_active_on_take, clk_i, rst_ni, active_valid_q && !$stable
                                               ({active_valid_q, compare_q}) |-> $past(take_o))
  `TKS_ASSERT(a_period_with_set, clk_i, rst_ni, active_valid_q && $past(active_valid_q) && !$stable
                                                ({period_q, double_q}) |-> $past(take_o))
  `TKS_ASSERT(a_state_two_values, clk_i, rst_ni, state_q inside {StateStopped, StateRunning})
  `TKS_ASSERT(a_off_unless_active, clk_i, rst_ni, leg_req_q != {NumLegs{LegOff}} |-> $past
                                                  (running && active_valid_q))

  `TKS_ASSERT_KNOWN(a_take_known, clk_i, rst_ni, take_o)
  `TKS_ASSERT_KNOWN(a_state_known, clk_i, rst_ni, {state_o, running_o, mode_o})
  `TKS_ASSERT_KNOWN(a_outputs_known, clk_i, rst_ni, {leg_req_o, adc_trig_o, late_o, active_valid_o})

  `TKS_COVER(c_load_valley, clk_i, rst_ni, take && valley_next)
  `TKS_COVER(c_load_peak, clk_i, rst_ni, take && peak_next)
  `TKS_COVER(c_wait_valley, clk_i, rst_ni,
             running && double_q && peak_next && pending_valid_i && !set_fits)
  `TKS_COVER(c_late, clk_i, rst_ni, running && update_next && busy_i)
  `TKS_COVER(c_stop, clk_i, rst_ni, running && update_next && !cfg_i.enable)

`ifndef SYNTHESIS
  // Length of the current stretch of each leg reference. A stretch ends
  // short only where a trip turns the reference off.
  int unsigned stretch_q[NumLegs];

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_stretch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stretch_q[leg] <= 1;
      end else if (leg_req_d[leg] != leg_req_q[leg]) begin
        stretch_q[leg] <= 1;
      end else if (stretch_q[leg] <= (1 << PERIOD_W)) begin
        stretch_q[leg] <= stretch_q[leg] + 1;
      end
    end

    `TKS_ASSERT(a_min_pulse, clk_i, rst_ni,
                leg_req_q[leg] != LegOff && leg_req_d[leg] != leg_req_q[leg] && !tripped_i
                |-> stretch_q[leg] >= cfg_i.min_pulse)
  end

  // Trigger of the current half-period so far, and whether the block has been
  // RUNNING in every cycle of it
  logic half_end;
  logic half_trig_q;
  logic half_running_q;

  assign half_end = valley_next || peak_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_trig_q    <= 1'b0;
      half_running_q <= 1'b1;
    end else if (half_end) begin
      half_trig_q    <= 1'b0;
      half_running_q <= 1'b1;
    end else begin
      half_trig_q    <= half_trig_q || (running && trig_point);
      half_running_q <= half_running_q && running;
    end
  end

  `TKS_ASSERT(a_trig_once, clk_i, rst_ni, !(half_trig_q && running && trig_point))
  `TKS_ASSERT(
      a_trig_each_update, clk_i, rst_ni,
      half_end && (!down_q || double_q) && half_running_q && running |-> half_trig_q || trig_point)
`endif

endmodule
