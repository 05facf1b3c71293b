// ============================================================================
// tks_motion_track_formal.sv : speed filter state proof harness
// ============================================================================

module tks_motion_track_formal
  import tks_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 10
) (
    input logic                       clk_i,
    input logic                       valid_i,
    input logic signed [SAMPLE_W-1:0] angle_i,
    input logic        [ SpeedKW-1:0] speed_k_i
);

  localparam int unsigned StateW = SAMPLE_W + 32;
  localparam int unsigned RefW = StateW + 2;

  logic rst_n_q = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n_q <= 1'b1;
  end

  logic signed [    PosW-1:0] pos;
  logic                       referenced;
  logic                       overflow;
  logic signed [SAMPLE_W-1:0] angle;
  logic        [        31:0] speed;
  logic                       fast;
  logic                       still;

  tks_motion_track #(
      .SAMPLE_W(SAMPLE_W)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n_q),
      .valid_i       (valid_i),
      .angle_i       (angle_i),
      .loss_i        (1'b0),
      .preset_i      (1'b0),
      .preset_value_i('0),
      .speed_k_i     (speed_k_i),
      .fast_limit_i  ('1),
      .still_limit_i ('0),
      .pos_o         (pos),
      .referenced_o  (referenced),
      .overflow_o    (overflow),
      .angle_o       (angle),
      .speed_o       (speed),
      .fast_o        (fast),
      .still_o       (still)
  );

  // ==========================================================================
  // Reference recurrence
  // ==========================================================================

  logic signed [RefW-1:0] state_ref;
  logic signed [RefW-1:0] speed_ref_q[2];
  logic signed [RefW-1:0] state_held;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      state_ref   <= '0;
      speed_ref_q <= '{default: '0};
    end else begin
      if (u_dut.step_valid_q) begin
        state_ref <= state_ref - (state_ref >>> speed_k_i) + (RefW'(u_dut.step_q) <<< SpeedFracW);
      end
      speed_ref_q[0] <= state_ref >>> speed_k_i;
      speed_ref_q[1] <= speed_ref_q[0];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The bound on u keeps the block form free of wrap for any sequence of k
  assign state_held = RefW'(u_dut.state_q) + RefW'(u_dut.carry_vector);

  always_comb begin
    if (rst_n_q) begin
      assert (state_held == state_ref);
      assert (state_ref <= (RefW'(1) <<< (StateW - 2)) + RefW'((1 << 15) - 1));
      assert (state_ref >= -(RefW'(1) <<< (StateW - 2)));
      assert (RefW'(u_dut.speed_q) == speed_ref_q[1]);
    end
  end

endmodule
