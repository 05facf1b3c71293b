// ============================================================================
// tks_cordic_atan2.sv : Unrolled pipelined CORDIC atan2 channel
// ============================================================================

`include "tks_assert.svh"

module tks_cordic_atan2
  import tks_cordic_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 18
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

  localparam int unsigned Iterations = cordic_iterations(SAMPLE_W);
  localparam int unsigned P = cordic_p(SAMPLE_W);
  localparam int unsigned GAlpha = cordic_g_alpha(SAMPLE_W);
  localparam int unsigned DataW = cordic_data_width(SAMPLE_W);
  localparam int unsigned AngleW = cordic_angle_width(SAMPLE_W);
  localparam int unsigned Latency = cordic_latency(SAMPLE_W);
  localparam int unsigned RotatedW = SAMPLE_W + 1;
  localparam int unsigned ShiftW = $clog2(SAMPLE_W);
  localparam int unsigned ScaleBits = P - (SAMPLE_W - 1);
  localparam int unsigned ExtendBits = DataW - RotatedW - ScaleBits;
  localparam real ErrorBound = cordic_error_bound_ulp(SAMPLE_W);

  // Accumulator start values, each holding the half ulp of the final rounding
  localparam logic signed [AngleW-1:0] HalfUlp = AngleW'(1) <<< (GAlpha - 1);
  localparam logic signed [AngleW-1:0] QuarterTurn = AngleW'(1) <<< (AngleW - 2);
  localparam logic signed [AngleW-1:0] StartRight = HalfUlp;
  localparam logic signed [AngleW-1:0] StartUpper = QuarterTurn + HalfUlp;
  localparam logic signed [AngleW-1:0] StartLower = HalfUlp - QuarterTurn;

  `TKS_STATIC_ASSERT(a_sample_w_range, SAMPLE_W >= 10 && SAMPLE_W <= 24,
                     "SAMPLE_W must lie in 10 to 24")
  `TKS_STATIC_ASSERT(a_error_budget, ErrorBound < 1.0, "CORDIC error budget is not below one ulp")

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  cordic_flags_t flags_d;
  cordic_flags_t [Latency-1:0] flags_q;

  assign flags_d.valid = in_valid_i;
  assign flags_d.ok = in_valid_i & in_ok_i & ((in_x_i != '0) | (in_y_i != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      flags_q[0] <= flags_d;
      for (int k = 1; k < Latency; k++) begin
        flags_q[k] <= flags_q[k-1];
      end
    end
  end

  // ==========================================================================
  // Stage 1: leading-sign count and pre-rotation
  // ==========================================================================

  function automatic logic [ShiftW-1:0] leading_zeros(logic [SAMPLE_W-2:0] value);
    logic [ShiftW-1:0] count;
    count = ShiftW'(SAMPLE_W - 1);
    for (int k = 0; k < SAMPLE_W - 1; k++) begin
      if (value[k]) count = ShiftW'(SAMPLE_W - 2 - k);
    end
    return count;
  endfunction

  logic             [SAMPLE_W-2:0] sign_change;
  logic signed      [RotatedW-1:0] wide_x;
  logic signed      [RotatedW-1:0] wide_y;
  logic             [  ShiftW-1:0] shift_d;
  logic             [  ShiftW-1:0] shift_q;
  cordic_quadrant_e                quadrant_d;
  cordic_quadrant_e                quadrant_q;
  logic signed      [RotatedW-1:0] rotated_x_d;
  logic signed      [RotatedW-1:0] rotated_y_d;
  logic signed      [RotatedW-1:0] rotated_x_q;
  logic signed      [RotatedW-1:0] rotated_y_q;

  // The common count is the leading-zero count of the OR of both bit-change
  // vectors, which saves a comparator after two separate counters.
  assign sign_change = (in_x_i[SAMPLE_W-1:1] ^ in_x_i[SAMPLE_W-2:0]) |
                       (in_y_i[SAMPLE_W-1:1] ^ in_y_i[SAMPLE_W-2:0]);
  assign shift_d = leading_zeros(sign_change);

  assign wide_x = RotatedW'(in_x_i);
  assign wide_y = RotatedW'(in_y_i);

  always_comb begin
    if (!in_x_i[SAMPLE_W-1]) begin
      quadrant_d  = QuadrantRight;
      rotated_x_d = wide_x;
      rotated_y_d = wide_y;
    end else if (!in_y_i[SAMPLE_W-1]) begin
      quadrant_d  = QuadrantUpper;
      rotated_x_d = wide_y;
      rotated_y_d = -wide_x;
    end else begin
      quadrant_d  = QuadrantLower;
      rotated_x_d = -wide_y;
      rotated_y_d = wide_x;
    end
  end

  always_ff @(posedge clk_i) begin
    shift_q <= shift_d;
    quadrant_q <= quadrant_d;
    rotated_x_q <= rotated_x_d;
    rotated_y_q <= rotated_y_d;
  end

  // ==========================================================================
  // Stage 2: normalization
  // ==========================================================================

  logic signed      [  RotatedW-1:0]             normalized_x;
  logic signed      [  RotatedW-1:0]             normalized_y;
  cordic_quadrant_e                              start_quadrant_q;

  logic             [Iterations-2:0][ DataW-1:0] x_q;
  logic             [Iterations-1:0][ DataW-1:0] y_q;
  logic             [Iterations-1:1][AngleW-1:0] z_q;
  logic signed      [  SAMPLE_W-1:0]             angle_q;

  assign normalized_x = rotated_x_q <<< shift_q;
  assign normalized_y = rotated_y_q <<< shift_q;

  always_ff @(posedge clk_i) begin
    x_q[0]           <= {{ExtendBits{normalized_x[RotatedW-1]}}, normalized_x, ScaleBits'(0)};
    y_q[0]           <= {{ExtendBits{normalized_y[RotatedW-1]}}, normalized_y, ScaleBits'(0)};
    start_quadrant_q <= quadrant_q;
  end

  // ==========================================================================
  // Stages 3 to n + 2: vectoring iterations
  // ==========================================================================

  for (genvar i = 0; i < Iterations; i++) begin : g_iter
    localparam logic signed [AngleW-1:0] Atan = AngleW'(cordic_atan_const(SAMPLE_W, i));

    logic                     rotate_down;
    logic signed [AngleW-1:0] z_in;
    logic signed [AngleW-1:0] z_next;

    // Accumulator start
    if (i == 0) begin : g_start
      always_comb begin
        unique case (start_quadrant_q)
          QuadrantUpper: z_in = StartUpper;
          QuadrantLower: z_in = StartLower;
          default: z_in = StartRight;
        endcase
      end
    end else begin : g_chain
      assign z_in = $signed(z_q[i]);
    end

    assign rotate_down = !y_q[i][DataW-1];
    assign z_next = rotate_down ? z_in + Atan : z_in - Atan;

    // y update
    if (i < Iterations - 1) begin : g_y
      logic signed [DataW-1:0] x_shift;

      assign x_shift = $signed(x_q[i]) >>> i;

      always_ff @(posedge clk_i) begin
        y_q[i+1] <= rotate_down ? $signed(y_q[i]) - x_shift : $signed(y_q[i]) + x_shift;
        z_q[i+1] <= z_next;
      end

      `TKS_ASSERT(a_x_positive, clk_i, rst_ni, flags_q[i+1].valid |-> !x_q[i][DataW-1])
    end else begin : g_round
      always_ff @(posedge clk_i) begin
        angle_q <= SAMPLE_W'(z_next >>> GAlpha);
      end
    end

    // x update, held once the dropped term falls below the datapath LSB
    if (i < Iterations - 2) begin : g_x
      if (cordic_x_frozen(SAMPLE_W, i)) begin : g_hold
        always_ff @(posedge clk_i) begin
          x_q[i+1] <= x_q[i];
        end
      end else begin : g_update
        logic signed [DataW-1:0] y_shift;

        assign y_shift = $signed(y_q[i]) >>> i;

        always_ff @(posedge clk_i) begin
          x_q[i+1] <= rotate_down ? $signed(x_q[i]) + y_shift : $signed(x_q[i]) - y_shift;
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign out_valid_o = flags_q[Latency-1].valid;
  assign out_ok_o    = flags_q[Latency-1].ok;
  assign out_angle_o = out_ok_o ? angle_q : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_in_valid_known, clk_i, rst_ni, in_valid_i)
  `TKS_ASSERT_KNOWN(a_out_valid_known, clk_i, rst_ni, out_valid_o)
  `TKS_ASSERT(a_out_ok_needs_valid, clk_i, rst_ni, out_ok_o |-> out_valid_o)
  `TKS_ASSERT(a_shift_lossless_x, clk_i, rst_ni,
              flags_q[0].valid |-> (normalized_x >>> shift_q) == rotated_x_q)
  `TKS_ASSERT(a_shift_lossless_y, clk_i, rst_ni,
              flags_q[0].valid |-> (normalized_y >>> shift_q) == rotated_y_q)

endmodule
