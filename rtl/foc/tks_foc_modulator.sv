// ============================================================================
// tks_foc_modulator.sv : space-vector modulation and pending compare set
// ============================================================================

`include "tks_assert.svh"

module tks_foc_modulator
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    running_i,
    input  logic                    start_i,
    input  mod_job_t                job_i,
    input  logic                    vec_valid_i,
    input  logic signed [DataW-1:0] alpha_i,
    input  logic signed [DataW-1:0] beta_i,
    output logic                    set_done_o,
    output logic                    pending_valid_o,
    output cmp_set_t                pending_o,
    input  logic                    take_i
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned MantissaW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned NumSeeds = 2 ** SeedIndexW;
  localparam int unsigned SeedIndexLsb = MantissaW - 1 - SeedIndexW;
  localparam int unsigned ScaleW = ConstFracW;

  localparam int unsigned PhaseW = DataW + 1;
  localparam int unsigned CompareW = DataW + 2;
  localparam int unsigned OperandW = DataW + 2;
  localparam int unsigned SplitW = ScaleW / 2;
  localparam int unsigned PartW = OperandW + SplitW;
  localparam int unsigned FullW = OperandW + ScaleW;
  localparam int unsigned ResultW = PeriodW + 2;
  localparam int unsigned ClampW = PeriodW + 3;

  // Fraction bits dropped by each rounding
  localparam int unsigned ErrorShift = 15;
  localparam int unsigned NewtonShift = 24;
  localparam int unsigned PeriodShift = 16;
  localparam int unsigned NewtonOne = 25;
  localparam int unsigned PhaseShift = 27;

  function automatic logic [NumSeeds-1:0][RecipW-1:0] seed_table();
    logic [NumSeeds-1:0][RecipW-1:0] table_value;
    for (int unsigned k = 0; k < NumSeeds; k++) table_value[k] = recip_seed(k);
    return table_value;
  endfunction

  localparam logic [NumSeeds-1:0][RecipW-1:0] SeedTable = seed_table();

  `TKS_STATIC_ASSERT(g_seed_fits, recip_seed(0) < (RecipW'(1) << ScaleW),
                     "reciprocal seeds exceed the multiplier operand")

  // 2^25 - R(x, 15) = floor((2^40 - x + 2^14 - 1) / 2^15), so the error term
  // of a Newton step comes from -M x y without a subtraction.
  localparam logic signed [FullW-1:0] ErrorBias =
      (FullW'(1) <<< (NewtonOne + ErrorShift)) + (FullW'(1) <<< (ErrorShift - 1)) - FullW'(1);
  localparam logic signed [FullW-1:0] FracHalf = FullW'(1) <<< (ConstFracW - 1);
  localparam logic signed [FullW-1:0] PeriodHalf = FullW'(1) <<< (PeriodShift - 1);

  // ==========================================================================
  // Job and reciprocal schedule
  // ==========================================================================

  // Each product is formed in one step and rounded in the next
  localparam int unsigned StepW = 4;
  localparam logic [StepW-1:0] StepIdle = 4'd0;
  localparam logic [StepW-1:0] StepSeed = 4'd1;
  localparam logic [StepW-1:0] StepError1 = 4'd2;
  localparam logic [StepW-1:0] StepError1Sum = 4'd3;
  localparam logic [StepW-1:0] StepNewton1 = 4'd4;
  localparam logic [StepW-1:0] StepNewton1Sum = 4'd5;
  localparam logic [StepW-1:0] StepError2 = 4'd6;
  localparam logic [StepW-1:0] StepError2Sum = 4'd7;
  localparam logic [StepW-1:0] StepNewton2 = 4'd8;
  localparam logic [StepW-1:0] StepNewton2Sum = 4'd9;
  localparam logic [StepW-1:0] StepGain = 4'd10;
  localparam logic [StepW-1:0] StepGainSum = 4'd11;
  localparam logic [StepW-1:0] StepPeriod = 4'd12;
  localparam logic [StepW-1:0] StepPeriodSum = 4'd13;
  localparam logic [StepW-1:0] StepReady = 4'd14;

  mod_job_t             job_q;
  logic                 job_active_q;
  logic                 vector_taken_q;
  logic     [StepW-1:0] step_q;
  logic                 set_done_q;

  always_ff @(posedge clk_i) begin
    if (start_i) job_q <= job_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q   <= 1'b0;
      vector_taken_q <= 1'b0;
      step_q         <= StepIdle;
    end else if (!running_i) begin
      job_active_q   <= 1'b0;
      vector_taken_q <= 1'b0;
      step_q         <= StepIdle;
    end else if (start_i) begin
      job_active_q   <= 1'b1;
      vector_taken_q <= 1'b0;
      step_q         <= StepSeed;
    end else if (set_done_q) begin
      job_active_q   <= 1'b0;
      vector_taken_q <= 1'b0;
      step_q         <= StepIdle;
    end else begin
      if (vec_valid_i) vector_taken_q <= 1'b1;
      if (step_q != StepIdle && step_q != StepReady) step_q <= step_q + StepW'(1);
    end
  end

  // ==========================================================================
  // Vector schedule
  // ==========================================================================

  // Cycle k after the vector: the multiplier forms beta x S3 in cycle 0 and
  // w x g of legs a, b and c in cycles 4 to 6. The scaled legs follow in
  // cycles 6 to 8 and their compare values in cycles 7 to 9.
  localparam int unsigned LastStage = 9;
  localparam int unsigned PhaseStage = 2;
  localparam int unsigned CenterStage = 3;
  localparam int unsigned FirstLegStage = 4;
  localparam int unsigned ScaleStage = FirstLegStage + 2;
  localparam int unsigned LimitStage = ScaleStage + 1;

  logic [LastStage:1] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q    <= '0;
      set_done_q <= 1'b0;
    end else begin
      stage_q    <= running_i ? {stage_q[LastStage-1:1], vec_valid_i} : '0;
      set_done_q <= running_i & stage_q[LastStage];
    end
  end

  // ==========================================================================
  // Normalization and seed
  // ==========================================================================

  function automatic logic [ShiftW-1:0] leading_zeros(logic [MantissaW-1:0] value);
    logic [ShiftW-1:0] count;
    count = ShiftW'(MantissaW - 1);
    for (int k = 0; k < MantissaW; k++) begin
      if (value[k]) count = ShiftW'(MantissaW - 1 - k);
    end
    return count;
  endfunction

  logic        [    ADC_W-1:0] vdc;
  logic        [MantissaW-1:0] vdc_floor;
  logic        [   ShiftW-1:0] zeros;
  logic        [MantissaW-1:0] mantissa;

  logic signed [  MantissaW:0] mantissa_neg_q;
  logic        [   ShiftW-1:0] phase_shift_q;
  logic        [  PeriodW-1:0] top_min_q;
  logic        [  PeriodW+1:0] top_twice_q;

  assign vdc = job_q.vdc[ADC_W-1:0];
  assign vdc_floor = (vdc == '0) ? MantissaW'(1) : MantissaW'(vdc);
  assign zeros = leading_zeros(vdc_floor);
  assign mantissa = vdc_floor << zeros;

  always_ff @(posedge clk_i) begin
    if (step_q == StepSeed) begin
      mantissa_neg_q <= -$signed({1'b0, mantissa});
      phase_shift_q  <= ShiftW'(PhaseShift) - (zeros - ShiftW'(MantissaW - ADC_W));
      top_min_q      <= job_q.period - PeriodW'(job_q.min_pulse);
      top_twice_q    <= {1'b0, job_q.period, 1'b0} - (PeriodW + 2)'(job_q.min_pulse);
    end
  end

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================

  // Both halves of a product are formed in one cycle and summed with a
  // rounding term in the next. The reciprocal and the vector never use the
  // multiplier in the same cycle.
  logic signed [OperandW-1:0] mul_a;
  logic        [  ScaleW-1:0] mul_b;
  logic signed [   FullW-1:0] round_term;
  logic signed [   PartW-1:0] part_low_q;
  logic signed [   PartW-1:0] part_high_q;
  logic signed [   FullW-1:0] full;
  logic signed [   FullW-1:0] full_q;
  logic        [   DataW-1:0] upper;
  logic        [  ScaleW-1:0] y_q;
  logic        [  ScaleW-1:0] scale_q;
  logic signed [  PhaseW-1:0] centered_q  [NumLegs];

  assign upper = full_q[NewtonShift+:DataW];

  always_comb begin
    mul_a = OperandW'(beta_i);
    mul_b = HalfSqrt3;
    unique case (step_q)
      StepError1: begin
        mul_a = OperandW'(mantissa_neg_q);
        mul_b = y_q;
      end
      StepError2: begin
        mul_a = OperandW'(mantissa_neg_q);
        mul_b = upper;
      end
      StepNewton1, StepNewton2: begin
        mul_a = OperandW'(full_q[ErrorShift+:NewtonOne]);
        mul_b = y_q;
      end
      StepGain: begin
        mul_a = OperandW'(InvGain);
        mul_b = upper;
      end
      StepPeriod: begin
        mul_a = OperandW'(job_q.period);
        mul_b = upper;
      end
      default: ;
    endcase
    for (int leg = 0; leg < NumLegs; leg++) begin
      if (stage_q[FirstLegStage+leg]) begin
        mul_a = OperandW'(centered_q[leg]);
        mul_b = scale_q;
      end
    end
  end

  always_comb begin
    unique case (step_q)
      StepError1Sum, StepError2Sum: round_term = ErrorBias;
      StepPeriodSum: round_term = PeriodHalf;
      StepNewton1Sum, StepNewton2Sum, StepGainSum: round_term = FracHalf;
      default: round_term = FullW'(1) <<< (phase_shift_q - ShiftW'(1));
    endcase
    if (stage_q[1]) round_term = FracHalf;
  end

  assign full = (FullW'(part_high_q) <<< SplitW) + FullW'(part_low_q) + round_term;

  always_ff @(posedge clk_i) begin
    part_low_q  <= PartW'(mul_a) * PartW'(signed'({1'b0, mul_b[SplitW-1:0]}));
    part_high_q <= PartW'(mul_a) * PartW'(signed'({1'b0, mul_b[ScaleW-1:SplitW]}));
    full_q      <= full;

    if (step_q == StepSeed) y_q <= ScaleW'(SeedTable[mantissa[SeedIndexLsb+:SeedIndexW]]);
    else if (step_q == StepError2) y_q <= upper;

    if (step_q == StepPeriodSum) scale_q <= full[PeriodShift+:ScaleW];
  end

  // ==========================================================================
  // Phase voltages and min-max injection
  // ==========================================================================

  logic signed [DataW-1:0] alpha_1_q;
  logic signed [DataW-1:0] alpha_2_q;
  logic signed [DataW-1:0] alpha_half;
  logic signed [DataW-1:0] h_q;
  logic signed [DataW-1:0] p;

  assign alpha_half = alpha_1_q >>> 1;

  always_ff @(posedge clk_i) begin
    alpha_1_q <= alpha_i;
    alpha_2_q <= alpha_1_q;
    h_q       <= alpha_half + DataW'(alpha_1_q[0]);
  end

  // Phases and their order
  logic signed [CompareW-1:0] a_minus_b;
  logic signed [CompareW-1:0] a_minus_c;
  logic signed [  PhaseW-1:0] phase_q     [NumLegs];
  logic                       a_above_b_q;
  logic                       a_above_c_q;
  logic                       b_above_c_q;
  logic                       alpha_odd_q;

  assign p = $signed(upper);
  assign a_minus_b = CompareW'(alpha_2_q) + CompareW'(h_q) - CompareW'(p);
  assign a_minus_c = CompareW'(alpha_2_q) + CompareW'(h_q) + CompareW'(p);

  always_ff @(posedge clk_i) begin
    if (stage_q[PhaseStage]) begin
      phase_q[0]  <= PhaseW'(alpha_2_q);
      phase_q[1]  <= PhaseW'(p) - PhaseW'(h_q);
      phase_q[2]  <= -PhaseW'(p) - PhaseW'(h_q);
      a_above_b_q <= a_minus_b > 0;
      a_above_c_q <= a_minus_c > 0;
      b_above_c_q <= p > 0;
      alpha_odd_q <= alpha_2_q[0];
    end
  end

  // The three phases sum to -alpha[0], so max + min = -alpha[0] - median and
  // v0 = floor((median + alpha[0]) / 2). Only the median is selected, and the
  // half LSB enters the adder as its carry-in.
  logic signed [PhaseW-1:0] median;
  logic signed [PhaseW-1:0] offset;
  logic                     offset_carry;

  always_comb begin
    if (a_above_b_q != a_above_c_q) median = phase_q[0];
    else if (a_above_b_q == b_above_c_q) median = phase_q[1];
    else median = phase_q[2];
  end

  assign offset = median >>> 1;
  assign offset_carry = alpha_odd_q & median[0];

  always_ff @(posedge clk_i) begin
    if (stage_q[CenterStage]) begin
      for (int leg = 0; leg < NumLegs; leg++) begin
        centered_q[leg] <= phase_q[leg] + offset + PhaseW'(offset_carry);
      end
    end
  end

  // ==========================================================================
  // Compare values
  // ==========================================================================

  // The rounded term is saturated to ResultW bits first. Any value cut by
  // the saturation already lies beyond 0 .. P after floor(P/2) is added.
  localparam logic signed [ResultW-1:0] ResultMax = {1'b0, {(ResultW - 1) {1'b1}}};
  localparam logic signed [ResultW-1:0] ResultMin = {1'b1, {(ResultW - 1) {1'b0}}};

  logic signed [  FullW-1:0] term;
  logic signed [ResultW-1:0] term_sat;
  logic        [PeriodW-1:0] duty;
  logic signed [ ClampW-1:0] compare_q;

  assign term = full_q >>> phase_shift_q;

  always_comb begin
    if (term > FullW'(ResultMax)) term_sat = ResultMax;
    else if (term < FullW'(ResultMin)) term_sat = ResultMin;
    else term_sat = ResultW'(term);
  end

  // A priority chain, because the stage bits are not one-hot before reset
  always_comb begin
    if (stage_q[ScaleStage+1]) duty = job_q.duty_b;
    else if (stage_q[ScaleStage+2]) duty = job_q.duty_c;
    else duty = job_q.duty_a;
  end

  always_ff @(posedge clk_i) begin
    if (job_q.duty_mode) compare_q <= ClampW'(duty);
    else compare_q <= ClampW'(job_q.period >> 1) + ClampW'(term_sat);
  end

  // Clamp to 0 .. P and minimum pulse
  logic [PeriodW-1:0] period;
  logic [PeriodW-1:0] min_pulse;
  logic [PeriodW-1:0] limited;
  logic [PeriodW-1:0] limited_q [NumLegs-1];

  assign period    = job_q.period;
  assign min_pulse = PeriodW'(job_q.min_pulse);

  always_comb begin
    if (compare_q <= 0) begin
      limited = '0;
    end else if (compare_q >= $signed(ClampW'(period))) begin
      limited = period;
    end else if ((PeriodW + 1)'(compare_q) << 1 < (PeriodW + 1)'(min_pulse)) begin
      limited = '0;
    end else if (PeriodW'(compare_q) < min_pulse) begin
      limited = min_pulse;
    end else if ((PeriodW + 2)'(compare_q) << 1 > top_twice_q) begin
      limited = period;
    end else if (PeriodW'(compare_q) > top_min_q) begin
      limited = top_min_q;
    end else begin
      limited = PeriodW'(compare_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int leg = 0; leg < NumLegs - 1; leg++) begin
      if (stage_q[LimitStage+leg]) limited_q[leg] <= limited;
    end
  end

  // ==========================================================================
  // Pending set
  // ==========================================================================

  logic     [NumLegs-1:0][PeriodW-1:0] pending_cmp;
  cmp_set_t                            pending_d;
  cmp_set_t                            pending_q;
  logic                                pending_valid_q;
  logic     [  TimeW-1:0]              pending_min_pulse_q;

  always_comb begin
    pending_d.cmp_a         = limited_q[0];
    pending_d.cmp_b         = limited_q[1];
    pending_d.cmp_c         = limited;
    pending_d.period        = job_q.period;
    pending_d.double_update = job_q.double_update;
    pending_d.trig_delay    = job_q.trig_delay;
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[LastStage]) begin
      pending_q           <= pending_d;
      pending_min_pulse_q <= job_q.min_pulse;
    end
  end

  // A set completed at the edge of a load replaces the loaded one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= 1'b0;
    end else if (!running_i) begin
      pending_valid_q <= 1'b0;
    end else if (stage_q[LastStage]) begin
      pending_valid_q <= 1'b1;
    end else if (take_i) begin
      pending_valid_q <= 1'b0;
    end
  end

  assign set_done_o      = set_done_q;
  assign pending_valid_o = pending_valid_q;
  assign pending_o       = pending_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_start_idle, clk_i, rst_ni, start_i |-> !job_active_q)
  `TKS_ASSERT(a_vdc_width, clk_i, rst_ni,
              start_i |-> {1'b0, job_i.vdc} < (AdcWMax + 1)'(1) << ADC_W)
  `TKS_ASSERT(a_min_pulse_fits, clk_i, rst_ni,
              start_i |-> (PeriodW + 1)'(job_i.min_pulse) << 1 <= (PeriodW + 1)'(job_i.period))
  `TKS_ASSERT(a_vector_with_job, clk_i, rst_ni, vec_valid_i |-> job_active_q && !vector_taken_q)
  `TKS_ASSERT(a_vector_after_reciprocal, clk_i, rst_ni, vec_valid_i |-> step_q == StepReady)
  `TKS_ASSERT(a_done_with_job, clk_i, rst_ni, set_done_o |-> job_active_q)

  assign pending_cmp = {pending_q.cmp_c, pending_q.cmp_b, pending_q.cmp_a};

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_leg_check
    `TKS_ASSERT(a_pending_range, clk_i, rst_ni,
                pending_valid_o |-> pending_cmp[leg] <= pending_q.period)
    `TKS_ASSERT(a_pending_low_pulse, clk_i, rst_ni,
                pending_valid_o |-> pending_cmp[leg] == '0 ||
                    pending_cmp[leg] >= PeriodW'(pending_min_pulse_q))
    `TKS_ASSERT(a_pending_high_pulse, clk_i, rst_ni,
                pending_valid_o |-> pending_cmp[leg] == pending_q.period ||
                    pending_q.period - pending_cmp[leg] >= PeriodW'(pending_min_pulse_q))
  end

  `TKS_ASSERT_KNOWN(a_done_known, clk_i, rst_ni, set_done_o)
  `TKS_ASSERT_KNOWN(a_pending_valid_known, clk_i, rst_ni, pending_valid_o)
  `TKS_ASSERT(a_pending_known, clk_i, rst_ni, pending_valid_o |-> !$isunknown(pending_o))

endmodule
