// ============================================================================
// tks_rma_atan2.sv : reciprocal-multiply-arctangent atan2 channel
// ============================================================================

`include "tks_assert.svh"

module tks_rma_atan2
  import tks_rma_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 18,
    parameter int unsigned LATENCY  = 29
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    input  logic                       in_ok_i,
    input  logic signed [SAMPLE_W-1:0] in_x_i,
    input  logic signed [SAMPLE_W-1:0] in_y_i,
    output logic                       out_valid_o,
    output logic                       out_ok_o,
    output logic signed [SAMPLE_W-1:0] out_angle_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned ShiftW = $clog2(SAMPLE_W);
  localparam int unsigned RecipFrac = rma_recip_frac(SAMPLE_W);
  localparam int unsigned QuotFrac = rma_quot_frac(SAMPLE_W);
  localparam int unsigned AngleFrac = rma_angle_frac(SAMPLE_W);
  localparam int unsigned RecipW = rma_result_width(RmaRecip, SAMPLE_W);
  localparam int unsigned AlphaW = rma_result_width(RmaAtan, SAMPLE_W);
  localparam int unsigned ProductW = SAMPLE_W + RecipW;
  localparam int unsigned QuotW = QuotFrac + 1;
  localparam int unsigned ThetaW = AngleFrac + 1;

  localparam int unsigned RecipLatency = rma_eval_latency(RmaRecip, SAMPLE_W);
  localparam int unsigned AtanLatency = rma_eval_latency(RmaAtan, SAMPLE_W);
  localparam int unsigned MulLatency = rma_mul_latency(SAMPLE_W);
  localparam int unsigned RawLatency = rma_raw_latency(SAMPLE_W);
  localparam int unsigned PadLatency = (LATENCY > RawLatency) ? LATENCY - RawLatency : 0;
  localparam real RecipError = rma_recip_error_ulp(SAMPLE_W);
  localparam real MulError = rma_mul_error_ulp(SAMPLE_W);
  localparam real AtanError = rma_atan_error_ulp(SAMPLE_W);
  localparam real ErrorBound = RecipError + MulError + AtanError + 0.5;

  localparam bit SplitSample = SAMPLE_W > RmaMulMaxW;
  localparam bit SplitRecip = RecipW > RmaMulMaxW;
  localparam int unsigned SampleLowW = SAMPLE_W / 2;
  localparam int unsigned RecipLowW = RecipW / 2;

  // Base of each octant with the half ulp of the final rounding folded in
  localparam logic [ThetaW-1:0] RoundHalf = ThetaW'(1) << (RmaAngleGuard - 1);
  localparam logic [ThetaW-1:0] BaseZero = RoundHalf;
  localparam logic [ThetaW-1:0] BaseHalf = (ThetaW'(1) << (AngleFrac - 1)) + RoundHalf;
  localparam logic [ThetaW-1:0] BaseOne = (ThetaW'(1) << AngleFrac) + RoundHalf;
  localparam logic [ThetaW-1:0] BaseMinusHalf = (ThetaW'(3) << (AngleFrac - 1)) + RoundHalf;

  localparam logic [ProductW-1:0] QuotOne = ProductW'(1) << QuotFrac;

  `TKS_STATIC_ASSERT(a_sample_w_range, SAMPLE_W >= 10 && SAMPLE_W <= 24,
                     "SAMPLE_W outside 10 to 24")
  `TKS_STATIC_ASSERT(a_latency, RawLatency <= LATENCY,
                     "LATENCY shorter than the reciprocal-multiply-arctangent pipeline")
  `TKS_STATIC_ASSERT(a_mul_split, SplitRecip || !SplitSample,
                     "a split sample needs a split reciprocal")
  `TKS_STATIC_ASSERT(a_error_budget, ErrorBound < 1.0,
                     "reciprocal-multiply-arctangent error budget is not below one ulp")

  // ==========================================================================
  // Stage 1: magnitudes
  // ==========================================================================

  logic                s1_valid_q;
  logic                s1_x_neg_q;
  logic                s1_y_neg_q;
  logic                s1_ok_q;
  logic [SAMPLE_W-1:0] s1_abs_x_q;
  logic [SAMPLE_W-1:0] s1_abs_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  // The negation of -2^(W-1) gives the unsigned magnitude 2^(W-1)
  always_ff @(posedge clk_i) begin
    s1_x_neg_q <= in_x_i[SAMPLE_W-1];
    s1_y_neg_q <= in_y_i[SAMPLE_W-1];
    s1_ok_q    <= in_ok_i && (in_x_i != '0 || in_y_i != '0);
    s1_abs_x_q <= in_x_i[SAMPLE_W-1] ? -in_x_i : in_x_i;
    s1_abs_y_q <= in_y_i[SAMPLE_W-1] ? -in_y_i : in_y_i;
  end

  // ==========================================================================
  // Stage 2: compare and swap
  // ==========================================================================

  logic                       s2_valid_q;
  rma_octant_t                s2_octant_q;
  logic        [SAMPLE_W-1:0] s2_a_q;
  logic        [SAMPLE_W-1:0] s2_b_q;
  logic                       swap;

  assign swap = s1_abs_y_q > s1_abs_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_octant_q <= '{x_neg: s1_x_neg_q, y_neg: s1_y_neg_q, swap: swap, ok: s1_ok_q};
    s2_a_q      <= swap ? s1_abs_y_q : s1_abs_x_q;
    s2_b_q      <= swap ? s1_abs_x_q : s1_abs_y_q;
  end

  // ==========================================================================
  // Stage 3: leading zeros
  // ==========================================================================

  logic                       s3_valid_q;
  rma_octant_t                s3_octant_q;
  logic        [SAMPLE_W-1:0] s3_a_q;
  logic        [SAMPLE_W-1:0] s3_b_q;
  logic        [  ShiftW-1:0] s3_shift_q;
  logic        [  ShiftW-1:0] lead_zeros;

  always_comb begin
    lead_zeros = ShiftW'(SAMPLE_W - 1);
    for (int unsigned k = 0; k < SAMPLE_W; k++) begin
      if (s2_a_q[k]) lead_zeros = ShiftW'(SAMPLE_W - 1 - k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_octant_q <= s2_octant_q;
    s3_a_q      <= s2_a_q;
    s3_b_q      <= s2_b_q;
    s3_shift_q  <= lead_zeros;
  end

  // ==========================================================================
  // Stage 4: normalization
  // ==========================================================================

  logic                       s4_valid_q;
  rma_octant_t                s4_octant_q;
  logic        [SAMPLE_W-2:0] s4_a_frac_q;
  logic        [SAMPLE_W-1:0] s4_b_q;
  logic        [SAMPLE_W-1:0] a_normalized;

  assign a_normalized = s3_a_q << s3_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  // The leading one of a is implied from here on
  always_ff @(posedge clk_i) begin
    s4_octant_q <= s3_octant_q;
    s4_a_frac_q <= a_normalized[SAMPLE_W-2:0];
    s4_b_q      <= s3_b_q << s3_shift_q;
  end

  // ==========================================================================
  // Reciprocal
  // ==========================================================================

  logic                recip_valid;
  logic [  RecipW-1:0] recip;
  logic                b_valid;
  logic [SAMPLE_W-1:0] b_aligned;

  tks_tblpoly #(
      .FUNC    (RmaRecip),
      .SAMPLE_W(SAMPLE_W)
  ) u_recip (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s4_valid_q),
      .in_arg_i   (s4_a_frac_q),
      .out_valid_o(recip_valid),
      .out_value_o(recip)
  );

  tks_delay #(
      .WIDTH(SAMPLE_W),
      .DEPTH(RecipLatency)
  ) u_b_delay (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s4_valid_q),
      .in_data_i  (s4_b_q),
      .out_valid_o(b_valid),
      .out_data_o (b_aligned)
  );

  // ==========================================================================
  // Multiply z = b * r
  // ==========================================================================

  // z is not saturated. No reciprocal lifts a * r above 1 (every normalized a
  // was swept), and each multiplier below asserts the bound.
  logic [MulLatency-1:0] mul_valid_q;
  logic [     QuotW-1:0] quot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= '0;
    end else begin
      mul_valid_q[0] <= recip_valid;
      for (int unsigned k = 1; k < MulLatency; k++) mul_valid_q[k] <= mul_valid_q[k-1];
    end
  end

  if (!SplitRecip) begin : g_mul_single

    logic [ProductW-1:0] product;

    assign product = b_aligned * recip;

    always_ff @(posedge clk_i) begin
      quot_q <= QuotW'(product >> RecipFrac);
    end

    `TKS_ASSERT(a_quotient_at_most_one, clk_i, rst_ni,
                recip_valid |-> (product >> RecipFrac) <= QuotOne)

  end else if (!SplitSample) begin : g_mul_recip_split

    localparam int unsigned RecipHighW = RecipW - RecipLowW;

    logic [ SAMPLE_W+RecipLowW-1:0] part_low_q;
    logic [SAMPLE_W+RecipHighW-1:0] part_high_q;
    logic [           ProductW-1:0] product;

    always_ff @(posedge clk_i) begin
      part_low_q  <= b_aligned * recip[RecipLowW-1:0];
      part_high_q <= b_aligned * recip[RecipW-1:RecipLowW];
    end

    assign product = (ProductW'(part_high_q) << RecipLowW) + ProductW'(part_low_q);

    always_ff @(posedge clk_i) begin
      quot_q <= QuotW'(product >> RecipFrac);
    end

    `TKS_ASSERT(a_quotient_at_most_one, clk_i, rst_ni,
                mul_valid_q[MulLatency-2] |-> (product >> RecipFrac) <= QuotOne)

  end else begin : g_mul_both_split

    localparam int unsigned RecipHighW = RecipW - RecipLowW;
    localparam int unsigned SampleHighW = SAMPLE_W - SampleLowW;
    localparam int unsigned RowLowW = SAMPLE_W + RecipLowW;
    localparam int unsigned RowHighW = SAMPLE_W + RecipHighW;

    logic [  SampleLowW+RecipLowW-1:0] part_ll_q;
    logic [ SampleHighW+RecipLowW-1:0] part_hl_q;
    logic [ SampleLowW+RecipHighW-1:0] part_lh_q;
    logic [SampleHighW+RecipHighW-1:0] part_hh_q;
    logic [               RowLowW-1:0] row_low_q;
    logic [              RowHighW-1:0] row_high_q;
    logic [              ProductW-1:0] product;

    always_ff @(posedge clk_i) begin
      part_ll_q <= b_aligned[SampleLowW-1:0] * recip[RecipLowW-1:0];
      part_hl_q <= b_aligned[SAMPLE_W-1:SampleLowW] * recip[RecipLowW-1:0];
      part_lh_q <= b_aligned[SampleLowW-1:0] * recip[RecipW-1:RecipLowW];
      part_hh_q <= b_aligned[SAMPLE_W-1:SampleLowW] * recip[RecipW-1:RecipLowW];
    end

    always_ff @(posedge clk_i) begin
      row_low_q  <= (RowLowW'(part_hl_q) << SampleLowW) + RowLowW'(part_ll_q);
      row_high_q <= (RowHighW'(part_hh_q) << SampleLowW) + RowHighW'(part_lh_q);
    end

    assign product = (ProductW'(row_high_q) << RecipLowW) + ProductW'(row_low_q);

    always_ff @(posedge clk_i) begin
      quot_q <= QuotW'(product >> RecipFrac);
    end

    `TKS_ASSERT(a_quotient_at_most_one, clk_i, rst_ni,
                mul_valid_q[MulLatency-2] |-> (product >> RecipFrac) <= QuotOne)

  end

  // ==========================================================================
  // Arctangent
  // ==========================================================================

  logic                     alpha_valid;
  logic        [AlphaW-1:0] alpha;
  logic                     octant_valid;
  rma_octant_t              octant;

  tks_tblpoly #(
      .FUNC    (RmaAtan),
      .SAMPLE_W(SAMPLE_W)
  ) u_atan (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mul_valid_q[MulLatency-1]),
      .in_arg_i   (quot_q),
      .out_valid_o(alpha_valid),
      .out_value_o(alpha)
  );

  tks_delay #(
      .WIDTH($bits(rma_octant_t)),
      .DEPTH(RecipLatency + MulLatency + AtanLatency)
  ) u_octant_delay (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s4_valid_q),
      .in_data_i  (s4_octant_q),
      .out_valid_o(octant_valid),
      .out_data_o (octant)
  );

  // ==========================================================================
  // Octant reconstruction and rounding
  // ==========================================================================

  logic                recon_valid_q;
  logic                recon_ok_q;
  logic [SAMPLE_W-1:0] recon_angle_q;
  logic [  ThetaW-1:0] base;
  logic [  ThetaW-1:0] signed_alpha;
  logic [  ThetaW-1:0] theta;
  logic                negate;

  always_comb begin
    unique case ({
      octant.y_neg, octant.x_neg, octant.swap
    })
      3'b000, 3'b100: base = BaseZero;
      3'b001, 3'b011: base = BaseHalf;
      3'b010, 3'b110: base = BaseOne;
      default:        base = BaseMinusHalf;
    endcase
  end

  assign negate       = octant.x_neg ^ octant.y_neg ^ octant.swap;
  assign signed_alpha = ThetaW'(alpha) ^ {ThetaW{negate}};
  assign theta        = base + signed_alpha + ThetaW'(negate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recon_valid_q <= 1'b0;
    end else begin
      recon_valid_q <= octant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    recon_ok_q    <= octant.ok;
    recon_angle_q <= octant.ok ? SAMPLE_W'(theta >> RmaAngleGuard) : '0;
  end

  // ==========================================================================
  // Padding to the channel latency
  // ==========================================================================

  logic                pad_valid;
  logic                pad_ok;
  logic [SAMPLE_W-1:0] pad_angle;

  tks_delay #(
      .WIDTH(SAMPLE_W + 1),
      .DEPTH(PadLatency)
  ) u_pad (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (recon_valid_q),
      .in_data_i  ({recon_ok_q, recon_angle_q}),
      .out_valid_o(pad_valid),
      .out_data_o ({pad_ok, pad_angle})
  );

  // Data registers are not reset, so the flags gate them at the port
  assign out_valid_o = pad_valid;
  assign out_ok_o    = pad_valid && pad_ok;
  assign out_angle_o = out_ok_o ? pad_angle : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_in_valid_known, clk_i, rst_ni, in_valid_i)
  `TKS_ASSERT_KNOWN(a_out_valid_known, clk_i, rst_ni, out_valid_o)
  `TKS_ASSERT(a_out_ok_needs_valid, clk_i, rst_ni, out_ok_o |-> out_valid_o)
  `TKS_ASSERT(a_angle_zero_without_ok, clk_i, rst_ni, !out_ok_o |-> out_angle_o == '0)
  `TKS_ASSERT(a_b_aligned, clk_i, rst_ni, b_valid == recip_valid)
  `TKS_ASSERT(a_octant_aligned, clk_i, rst_ni, octant_valid == alpha_valid)
  `TKS_ASSERT(a_normalized_msb_set, clk_i, rst_ni,
              s3_valid_q && s3_a_q != '0 |-> a_normalized[SAMPLE_W-1])
  `TKS_COVER(c_reciprocal_two, clk_i, rst_ni, recip_valid && recip == RecipW'(2) << RecipFrac)

endmodule
