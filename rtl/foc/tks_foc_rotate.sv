// ============================================================================
// tks_foc_rotate.sv : iterative CORDIC vector rotator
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

  // Micro-rotation 0 runs in the cycle that takes the vector and
  // micro-rotation i in the i-th cycle after it, so valid_o follows valid_i
  // by RotIterations cycles.
  localparam int unsigned LastStep = RotIterations - 1;
  localparam int unsigned StepW = $clog2(RotIterations);

  localparam int unsigned QuarterW = AdvAngleW - 2;
  localparam int unsigned SumW = RotXyW - RotXyShift;
  localparam int unsigned RoundW = RotXyW + 1;
  localparam int unsigned OutShift = RotXyShift;
  localparam logic signed [DataW-1:0] OutMax = {1'b0, {(DataW - 1) {1'b1}}};
  localparam logic signed [DataW-1:0] OutMin = {1'b1, {(DataW - 1) {1'b0}}};

  // Bound of the residual angle before micro-rotation i. The angle starts
  // inside a quarter turn and each step leaves at most the larger of the
  // remainder and the step. The bound never grows, so the angle register
  // takes the width needed before micro-rotation 1.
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

  localparam int unsigned ResidualW = residual_width(1);

  `TKS_STATIC_ASSERT(g_angle_fits, ResidualW <= RotAngleW, "residual angle exceeds its format")

  // ==========================================================================
  // Micro-rotation angles
  // ==========================================================================

  typedef logic [RotIterations-1:0][ResidualW-1:0] atan_table_t;

  function automatic atan_table_t atan_table();
    atan_table_t angles;
    for (int unsigned k = 0; k < RotIterations; k++) begin
      angles[k] = ResidualW'(rot_atan(k));
    end
    return angles;
  endfunction

  localparam atan_table_t AtanTable = atan_table();

  // ==========================================================================
  // Control
  // ==========================================================================

  logic             busy_q;
  logic             busy_d;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_d;
  logic             last_step;
  logic             finish;

  assign last_step = step_q == StepW'(LastStep);
  assign finish    = busy_q && last_step;

  // The last micro-rotation writes only the output registers, so a new
  // vector can be taken in that cycle.
  assign ready_o   = !busy_q || last_step;

  always_comb begin
    busy_d = busy_q;
    step_d = step_q;
    if (flush_i) begin
      busy_d = 1'b0;
      step_d = '0;
    end else if (valid_i) begin
      busy_d = 1'b1;
      step_d = StepW'(1);
    end else if (finish) begin
      busy_d = 1'b0;
      step_d = '0;
    end else if (busy_q) begin
      step_d = step_q + StepW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      step_q  <= '0;
      valid_o <= 1'b0;
    end else begin
      busy_q  <= busy_d;
      step_q  <= step_d;
      valid_o <= finish && !flush_i;
    end
  end

  // ==========================================================================
  // Quarter turn and micro-rotation 0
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
  logic signed [ResidualW-1:0] first_angle;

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
  assign first_angle = ResidualW'(start_angle - RotAngleW'(rot_atan(0)));

  // ==========================================================================
  // Micro-rotations 1 to 19
  // ==========================================================================

  logic signed [   RotXyW-1:0] x_q;
  logic signed [   RotXyW-1:0] y_q;
  logic signed [ResidualW-1:0] angle_q;

  logic                        counter;
  logic signed [   RoundW-1:0] x_wide;
  logic signed [   RoundW-1:0] y_wide;
  logic signed [   RotXyW-1:0] x_shift;
  logic signed [   RotXyW-1:0] y_shift;
  logic                        x_round_bit;
  logic                        y_round_bit;
  logic signed [   RotXyW-1:0] x_next;
  logic signed [   RotXyW-1:0] y_next;
  logic signed [ResidualW-1:0] atan;
  logic signed [ResidualW-1:0] angle_next;

  assign counter = !angle_q[ResidualW-1];

  // R(v, i) = (v >>> i) + v[i-1]. Shifting v with one zero bit appended by i
  // leaves v >>> i above the rounding bit, so one shifter gives both. The
  // rounding bit enters the adder as its carry-in: a subtraction inverts the
  // shifted operand and takes the inverted bit as carry.
  assign x_wide = $signed({x_q, 1'b0}) >>> step_q;
  assign y_wide = $signed({y_q, 1'b0}) >>> step_q;
  assign x_shift = x_wide[RoundW-1:1];
  assign y_shift = y_wide[RoundW-1:1];
  assign x_round_bit = x_wide[0];
  assign y_round_bit = y_wide[0];

  assign x_next = x_q + (y_shift ^ {RotXyW{counter}}) + RotXyW'(y_round_bit ^ counter);
  assign y_next = y_q + (x_shift ^ {RotXyW{!counter}}) + RotXyW'(x_round_bit ^ !counter);

  assign atan = AtanTable[step_q];
  assign angle_next = counter ? angle_q - atan : angle_q + atan;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      x_q     <= {first_x, RotXyShift'(0)};
      y_q     <= {first_y, RotXyShift'(0)};
      angle_q <= first_angle;
    end else if (busy_q) begin
      x_q     <= x_next;
      y_q     <= y_next;
      angle_q <= angle_next;
    end
  end

  // ==========================================================================
  // Rounding and saturation
  // ==========================================================================

  logic signed [RoundW-1:0] x_round;
  logic signed [RoundW-1:0] y_round;

  assign x_round = (RoundW'(x_next) + RoundW'(1 << (OutShift - 1))) >>> OutShift;
  assign y_round = (RoundW'(y_next) + RoundW'(1 << (OutShift - 1))) >>> OutShift;

  always_ff @(posedge clk_i) begin
    if (finish) begin
      x_o <= saturate(x_round);
      y_o <= saturate(y_round);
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
  `TKS_ASSERT(a_take_ready, clk_i, rst_ni, valid_i |-> ready_o)
  `TKS_ASSERT(a_take_flush_apart, clk_i, rst_ni, !(valid_i && flush_i))
  `TKS_ASSERT(a_step_range, clk_i, rst_ni,
              busy_q |-> step_q >= StepW'(1) && step_q <= StepW'(LastStep))
  `TKS_ASSERT_KNOWN(a_ready_known, clk_i, rst_ni, ready_o)
  `TKS_ASSERT_KNOWN(a_valid_known, clk_i, rst_ni, valid_o)

  `TKS_COVER(c_take_at_finish, clk_i, rst_ni, valid_i && finish)

endmodule
