// ============================================================================
// tks_foc_sense.sv : sample capture, offset trim and sample checks
// ============================================================================

`include "tks_assert.svh"

module tks_foc_sense
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic running_i,
    input logic trig_i,
    input logic loop_busy_i,

    // ADC and rotor position
    input logic                     adc_valid_i,
    input logic signed [ ADC_W-1:0] adc_ia_i,
    input logic signed [ ADC_W-1:0] adc_ib_i,
    input logic signed [ ADC_W-1:0] adc_ic_i,
    input logic        [ ADC_W-1:0] adc_vdc_i,
    input logic        [AngleW-1:0] pos_theta_i,
    input logic signed [SpeedW-1:0] pos_omega_i,
    input logic                     pos_valid_i,

    // Update token
    output logic   token_valid_o,
    output token_t token_o,
    output logic   busy_o,

    // Checks and events
    output causes_t causes_o,
    output logic    stray_o,
    output logic    overrun_o
);

  `TKS_STATIC_ASSERT(g_adc_w_range, ADC_W >= AdcWMin && ADC_W <= AdcWMax,
                     "ADC_W must lie in 10 to 16")

  // ==========================================================================
  // Widths
  // ==========================================================================

  // Sample minus offset is exact in DiffW bits for every ADC_W
  localparam int unsigned DiffW = LimitW + 1;
  localparam int unsigned TrimW = ADC_W + 1;
  localparam int unsigned CheckW = CurrentW + 1;
  localparam logic signed [CheckW-1:0] ThirdMax = CheckW'(2 ** (ADC_W + 1));

  function automatic logic signed [TrimW-1:0] saturate(logic signed [DiffW-1:0] value);
    logic [DiffW-TrimW:0] upper;
    upper = value[DiffW-1:TrimW-1];
    if ((upper == '0) || (upper == '1)) begin
      return value[TrimW-1:0];
    end
    return value[DiffW-1] ? {1'b1, {(TrimW - 1) {1'b0}}} : {1'b0, {(TrimW - 1) {1'b1}}};
  endfunction

  // Magnitude of x + y + z above limit. The limit is added into the sum, so
  // that each side takes one carry chain: x + y + z > limit when the sum plus
  // ~limit is not negative, and x + y + z < -limit when the sum plus limit is.
  function automatic logic beyond(logic signed [CheckW-1:0] x, logic signed [CheckW-1:0] y,
                                  logic signed [CheckW-1:0] z, logic [LimitW-1:0] limit);
    logic signed [CheckW-1:0] bound;
    logic signed [CheckW-1:0] above;
    logic signed [CheckW-1:0] below;
    bound = $signed(CheckW'(limit));
    above = x + y + z + ~bound;
    below = x + y + z + bound;
    return !above[CheckW-1] || below[CheckW-1];
  endfunction

  // ==========================================================================
  // Pending conversion and time-out
  // ==========================================================================

  logic               pending_q;
  logic               pending_d;
  logic [PeriodW-1:0] timeout_left_q;
  logic [PeriodW-1:0] timeout_left_d;
  logic               timeout_q;
  logic               timeout_d;
  logic               pending;
  logic               answer;
  logic               unanswered;

  assign pending    = running_i && pending_q;
  assign answer     = adc_valid_i && pending;
  assign unanswered = pending && !answer;

  // A trigger that finds the conversion unanswered times out at once and
  // keeps the older count, which is never restarted.
  always_comb begin
    timeout_d      = unanswered && (trig_i || (timeout_left_q == PeriodW'(1)));
    pending_d      = unanswered;
    timeout_left_d = timeout_left_q;
    if (pending && (timeout_left_q != '0)) begin
      timeout_left_d = timeout_left_q - PeriodW'(1);
    end
    if (running_i && trig_i && !unanswered) begin
      pending_d      = 1'b1;
      timeout_left_d = cfg_i.sample_timeout;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      timeout_left_q <= '0;
      timeout_q      <= 1'b0;
    end else begin
      pending_q      <= pending_d;
      timeout_left_q <= timeout_left_d;
      timeout_q      <= timeout_d;
    end
  end

  // ==========================================================================
  // Set handling
  // ==========================================================================

  typedef struct packed {
    logic signed [TrimW-1:0]  trim_a;
    logic signed [TrimW-1:0]  trim_b;
    logic signed [TrimW-1:0]  trim_c;
    logic [ADC_W-1:0]         vdc;
    logic [AngleW-1:0]        theta;
    logic signed [SpeedW-1:0] omega;
    logic                     pos_valid;
  } sample_t;

  // The offsets are subtracted in the cycle of the set, with the OFFSET
  // registers of that cycle, so only the compares remain on the path from
  // the capture registers to causes_o.
  logic signed [TrimW-1:0] trim_a;
  logic signed [TrimW-1:0] trim_b;
  logic signed [TrimW-1:0] trim_c;

  assign trim_a = saturate(DiffW'(adc_ia_i) - DiffW'(cfg_i.offset_a));
  assign trim_b = saturate(DiffW'(adc_ib_i) - DiffW'(cfg_i.offset_b));
  assign trim_c = saturate(DiffW'(adc_ic_i) - DiffW'(cfg_i.offset_c));

  sample_t sample_q;
  logic    in_flight;
  logic    start;
  logic    start_q;
  logic    checked_q;
  logic    stray_q;
  logic    overrun_q;
  logic    token_valid_q;

  assign in_flight = busy_o || loop_busy_i;
  assign start     = answer && !in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q   <= 1'b0;
      checked_q <= 1'b0;
      stray_q   <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      start_q   <= start;
      checked_q <= adc_valid_i && running_i;
      stray_q   <= adc_valid_i && !pending;
      overrun_q <= answer && in_flight;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (adc_valid_i) begin
      sample_q.trim_a    <= trim_a;
      sample_q.trim_b    <= trim_b;
      sample_q.trim_c    <= trim_c;
      sample_q.vdc       <= adc_vdc_i;
      sample_q.theta     <= pos_theta_i;
      sample_q.omega     <= pos_omega_i;
      sample_q.pos_valid <= pos_valid_i;
    end
  end

  // ==========================================================================
  // Phase currents
  // ==========================================================================

  logic signed [CheckW-1:0] current_a;
  logic signed [CheckW-1:0] current_b;
  logic signed [CheckW-1:0] current_c;
  logic signed [CheckW-1:0] measured_c;

  assign current_a  = CheckW'(sample_q.trim_a);
  assign current_b  = CheckW'(sample_q.trim_b);
  assign measured_c = CheckW'(sample_q.trim_c);

  // Two-phase sensing ignores adc_ic_i
  assign current_c  = cfg_i.three_phase ? measured_c : -(current_a + current_b);

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic over_a;
  logic over_b;
  logic over_c;
  logic over_third;
  logic over_sum;

  // The reconstructed current is checked as the sum of the trimmed a and b
  // currents, whose magnitude is the same, to keep the negation off the path
  // to causes_o.
  assign over_a     = beyond(current_a, '0, '0, cfg_i.oc_limit);
  assign over_b     = beyond(current_b, '0, '0, cfg_i.oc_limit);
  assign over_c     = beyond(measured_c, '0, '0, cfg_i.oc_limit);
  assign over_third = beyond(current_a, current_b, '0, cfg_i.oc_limit);
  assign over_sum   = beyond(current_a, current_b, measured_c, cfg_i.sum_limit);

  causes_t check_causes;

  always_comb begin
    check_causes             = '0;
    check_causes.overcurrent = over_a || over_b || (cfg_i.three_phase ? over_c : over_third);
    check_causes.phase_sum   = cfg_i.three_phase && over_sum;
    check_causes.vdc_high    = LimitW'(sample_q.vdc) > cfg_i.vdc_max;
    check_causes.vdc_low     = LimitW'(sample_q.vdc) < cfg_i.vdc_min;
    check_causes.position    = !sample_q.pos_valid;
    if (!checked_q) begin
      check_causes = '0;
    end
  end

  // Sense causes count only while running
  always_comb begin
    causes_o                = check_causes;
    causes_o.sample_timeout = timeout_q;
    if (!running_i) begin
      causes_o = '0;
    end
  end

  assign stray_o   = stray_q;
  assign overrun_o = overrun_q;

  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // ==========================================================================
  // Update token
  // ==========================================================================

  token_t token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
      token_q       <= '0;
    end else begin
      token_valid_q <= start_q && running_i;
      if (start_q) begin
        token_q.current_a <= CurrentW'(current_a);
        token_q.current_b <= CurrentW'(current_b);
        token_q.current_c <= CurrentW'(current_c);
        token_q.vdc       <= AdcWMax'(sample_q.vdc);
        token_q.theta     <= sample_q.theta;
        token_q.omega     <= sample_q.omega;
      end
    end
  end

  assign token_o       = token_q;
  assign token_valid_o = running_i && token_valid_q;
  assign busy_o        = running_i && (start_q || token_valid_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_token_after_start, clk_i, rst_ni, token_valid_o |-> $past(start, 2))
  `TKS_ASSERT(a_token_spaced, clk_i, rst_ni, token_valid_o |=> !token_valid_o)
  `TKS_ASSERT(a_token_running, clk_i, rst_ni, token_valid_o |-> running_i)
  `TKS_ASSERT(a_one_outcome, clk_i, rst_ni, $onehot0({start_q, stray_o, overrun_o}))
  `TKS_ASSERT(a_outcome_has_set, clk_i, rst_ni, !$past(adc_valid_i)
                                                |-> !start_q && !stray_o && !overrun_o)
  `TKS_ASSERT(a_unchecked_quiet, clk_i, rst_ni, !checked_q |-> check_causes == '0)
  `TKS_ASSERT(a_own_causes, clk_i, rst_ni, !causes_o.hardware && !causes_o.software)
  `TKS_ASSERT(a_timeout_pending, clk_i, rst_ni, timeout_d |-> pending)
  `TKS_ASSERT(a_third_range, clk_i, rst_ni, (current_c <= ThirdMax) && (current_c >= -ThirdMax))
  `TKS_ASSERT_KNOWN(a_token_valid_known, clk_i, rst_ni, token_valid_o)
  `TKS_ASSERT_KNOWN(a_busy_known, clk_i, rst_ni, busy_o)
  `TKS_ASSERT_KNOWN(a_causes_known, clk_i, rst_ni, causes_o)
  `TKS_ASSERT_KNOWN(a_events_known, clk_i, rst_ni, {stray_o, overrun_o})
  `TKS_ASSERT_KNOWN(a_token_known, clk_i, rst_ni, token_valid_o ? token_o : '0)
  `TKS_COVER(c_overrun, clk_i, rst_ni, overrun_o)
  `TKS_COVER(c_trigger_while_pending, clk_i, rst_ni, trig_i && unanswered)
  `TKS_COVER(c_timeout, clk_i, rst_ni, causes_o.sample_timeout)

endmodule
