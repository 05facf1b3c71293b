// ============================================================================
// tks_foc_rotate.sv : pipelined CORDIC vector rotator
// ============================================================================

`include "tks_assert.svh"

module tks_foc_rotate
  import tks_foc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    output logic                        ready_o,
    input  logic                        valid_i,
    input  logic signed [    DataW-1:0] x_i,
    input  logic signed [    DataW-1:0] y_i,
    input  logic        [AdvAngleW-1:0] angle_i,
    output logic                        valid_o,
    output logic signed [    DataW-1:0] x_o,
    output logic signed [    DataW-1:0] y_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  // Stage 1 holds the quarter turn and micro-rotation 0, stage i + 1 holds
  // micro-rotation i, and the last stage also rounds and saturates.
  localparam int unsigned Latency = RotIterations;

  localparam int unsigned QuarterW = AdvAngleW - 2;
  localparam int unsigned SumW = RotXyW - RotXyShift;
  localparam int unsigned RoundW = RotXyW + 1;
  localparam int unsigned OutShift = RotXyShift;
  localparam logic signed [DataW-1:0] OutMax = {1'b0, {(DataW - 1) {1'b1}}};
  localparam logic signed [DataW-1:0] OutMin = {1'b1, {(DataW - 1) {1'b0}}};

  // Bound of the residual angle before micro-rotation i. The angle starts
  // inside a quarter turn and each step leaves at most the larger of the
  // remainder and the step, so the later stages carry fewer angle bits.
  function automatic longint residual_bound(int unsigned index);
    longint bound;
    bound = (longint'(1) << (QuarterW + RotAngleShift)) - 1;
    for (int unsigned k = 0; k < index; k++) begin
      bound = (bound - longint'(rot_atan(k)) > longint'(rot_atan(k))) ?
          bound - longint'(rot_atan(k)) : longint'(rot_atan(k));
    end
    return bound;
  endfunction

  function automatic int unsigned residual_width(int unsigned index);
    return $clog2(residual_bound(index) + 1) + 1;
  endfunction

  `TKS_STATIC_ASSERT(g_angle_fits, residual_width(1) <= RotAngleW,
                     "residual angle exceeds its format")

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign ready_o = 1'b1;

  // ==========================================================================
  // Stage 1: quarter turn and micro-rotation 0
  // ==========================================================================

  // The residual angle starts within a quarter turn, so micro-rotation 0
  // always turns counterclockwise and the pair becomes a sum and a difference
  // of the inputs. The four signed combinations are formed in parallel and
  // the quarter selects among them. They fit in DataW bits because the vector
  // is shorter than 4 pu.
  logic signed [     SumW-1:0] sum;
  logic signed [     SumW-1:0] diff;
  logic signed [     SumW-1:0] rdiff;
  logic signed [     SumW-1:0] nsum;
  logic signed [     SumW-1:0] first_x;
  logic signed [     SumW-1:0] first_y;
  logic signed [RotAngleW-1:0] start_angle;

  logic signed [   RotXyW-1:0] x_q         [1:Latency-1];
  logic signed [   RotXyW-1:0] y_q         [1:Latency-1];
  logic signed [RotAngleW-1:0] angle_q     [1:Latency-1];

  assign sum   = SumW'(x_i) + SumW'(y_i);
  assign diff  = SumW'(x_i) - SumW'(y_i);
  assign rdiff = SumW'(y_i) - SumW'(x_i);
  assign nsum  = -SumW'(x_i) - SumW'(y_i);

  always_comb begin
    unique case (angle_i[AdvAngleW-1-:2])
      2'd0: begin
        first_x = diff;
        first_y = sum;
      end
      2'd1: begin
        first_x = nsum;
        first_y = diff;
      end
      2'd2: begin
        first_x = rdiff;
        first_y = nsum;
      end
      default: begin
        first_x = sum;
        first_y = rdiff;
      end
    endcase
  end

  assign start_angle = {2'b00, angle_i[QuarterW-1:0], RotAngleShift'(0)};

  always_ff @(posedge clk_i) begin
    x_q[1]     <= {first_x, RotXyShift'(0)};
    y_q[1]     <= {first_y, RotXyShift'(0)};
    angle_q[1] <= start_angle - RotAngleW'(rot_atan(0));
  end

  // ==========================================================================
  // One micro-rotation per further stage
  // ==========================================================================

  // R(v, i) = (v >>> i) + v[i-1]. The rounding bit enters the adder as its
  // carry-in: a subtraction inverts the shifted operand and takes the
  // inverted bit as carry, so each update stays one adder.
  for (genvar i = 1; i < RotIterations; i++) begin : g_step
    localparam int unsigned ResidualW = residual_width(i);
    localparam logic signed [ResidualW-1:0] Atan = ResidualW'(rot_atan(i));

    logic signed [ResidualW-1:0] angle;
    logic                        counter;
    logic signed [   RotXyW-1:0] x_shift;
    logic signed [   RotXyW-1:0] y_shift;
    logic signed [   RotXyW-1:0] x_next;
    logic signed [   RotXyW-1:0] y_next;

    // The upper angle bits only repeat the sign and merge in synthesis
    assign angle   = ResidualW'(angle_q[i]);

    assign counter = !angle[ResidualW-1];
    assign x_shift = x_q[i] >>> i;
    assign y_shift = y_q[i] >>> i;

    assign x_next  = x_q[i] + (y_shift ^ {RotXyW{counter}}) + RotXyW'(y_q[i][i-1] ^ counter);
    assign y_next  = y_q[i] + (x_shift ^ {RotXyW{!counter}}) + RotXyW'(x_q[i][i-1] ^ !counter);

    // Vector out, rounded and saturated after the last step
    if (i < RotIterations - 1) begin : g_vector
      localparam int unsigned NextAngleW = residual_width(i + 1);

      logic signed [NextAngleW-1:0] angle_next;

      assign angle_next = NextAngleW'(counter ? angle - Atan : angle + Atan);

      always_ff @(posedge clk_i) begin
        x_q[i+1]     <= x_next;
        y_q[i+1]     <= y_next;
        angle_q[i+1] <= RotAngleW'(angle_next);
      end
    end else begin : g_output
      logic signed [RoundW-1:0] x_round;
      logic signed [RoundW-1:0] y_round;

      assign x_round = (RoundW'(x_next) + RoundW'(1 << (OutShift - 1))) >>> OutShift;
      assign y_round = (RoundW'(y_next) + RoundW'(1 << (OutShift - 1))) >>> OutShift;

      always_ff @(posedge clk_i) begin
        x_o <= saturate(x_round);
        y_o <= saturate(y_round);
      end
    end
  end

  function automatic logic signed [DataW-1:0] saturate(logic signed [RoundW-1:0] value);
    if (value > RoundW'(OutMax)) return OutMax;
    if (value < RoundW'(OutMin)) return OutMin;
    return DataW'(value);
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Vector length below 4 pu, so that K times it stays inside RotXyW
  localparam longint LengthLimit = longint'(1) << (2 * (DataFracW + 2));

  `TKS_ASSERT(
      a_input_range, clk_i, rst_ni,
      valid_i |-> longint'(x_i) * longint'(x_i) + longint'(y_i) * longint'(y_i) < LengthLimit)
  `TKS_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, valid_o)

endmodule
