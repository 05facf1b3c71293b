// ============================================================================
// tks_motion_track.sv : unwrap, position and speed of one channel
// ============================================================================

`include "tks_assert.svh"

module tks_motion_track
  import tks_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 18
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [SAMPLE_W-1:0] angle_i,
    input  logic                       loss_i,
    input  logic                       preset_i,
    input  logic        [    PosW-1:0] preset_value_i,
    input  logic        [ SpeedKW-1:0] speed_k_i,
    input  logic        [        31:0] fast_limit_i,
    input  logic        [        31:0] still_limit_i,
    output logic signed [    PosW-1:0] pos_o,
    output logic                       referenced_o,
    output logic                       overflow_o,
    output logic signed [SAMPLE_W-1:0] angle_o,
    output logic        [        31:0] speed_o,
    output logic                       fast_o,
    output logic                       still_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned StateW     = SAMPLE_W + 32;
  localparam int unsigned BlockW     = 16;
  localparam int unsigned Blocks     = (StateW + BlockW - 1) / BlockW;
  localparam int unsigned TopW       = StateW - BlockW * (Blocks - 1);
  localparam int unsigned SpeedLowW  = StateW / 2;
  localparam int unsigned SpeedHighW = StateW - SpeedLowW;
  localparam int unsigned CompareW   = StateW + 2;
  // verilog_format: on

  localparam logic signed [StateW-1:0] SpeedMax = StateW'(32'sh7FFF_FFFF);
  localparam logic signed [StateW-1:0] SpeedMin = ~SpeedMax;

  `TKS_STATIC_ASSERT(a_shift_range, (1 << SpeedKW) <= BlockW,
                     "speed shift must stay below the carry block width")

  // ==========================================================================
  // Stage 1: circular step
  // ==========================================================================

  logic                       seen_q;
  logic signed [SAMPLE_W-1:0] last_q;
  logic signed [SAMPLE_W-1:0] step_d;
  logic signed [SAMPLE_W-1:0] step_q;
  logic                       step_valid_q;
  logic                       preset_q;
  logic        [    PosW-1:0] preset_value_q;
  logic                       loss_q;

  // The W-bit difference wraps, which gives the shorter way round
  assign step_d = seen_q ? angle_i - last_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= 1'b0;
      last_q       <= '0;
      step_valid_q <= 1'b0;
      preset_q     <= 1'b0;
      loss_q       <= 1'b0;
    end else begin
      if (valid_i) begin
        seen_q <= 1'b1;
        last_q <= angle_i;
      end
      step_valid_q <= valid_i;
      preset_q     <= preset_i;
      loss_q       <= loss_i;
    end
  end

  always_ff @(posedge clk_i) begin
    step_q         <= step_d;
    preset_value_q <= preset_value_i;
  end

  // ==========================================================================
  // Stage 2: position
  // ==========================================================================

  logic signed [  PosW:0] pos_sum;
  logic                   pos_wrap;
  logic signed [PosW-1:0] pos_q;
  logic                   referenced_q;
  logic                   overflow_q;

  assign pos_sum  = (PosW + 1)'(pos_q) + (PosW + 1)'(step_q);
  assign pos_wrap = pos_sum[PosW] != pos_sum[PosW-1];

  // A preset loads the position in place of a same-cycle step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q      <= '0;
      overflow_q <= 1'b0;
    end else if (preset_q) begin
      pos_q      <= preset_value_q;
      overflow_q <= 1'b0;
    end else if (step_valid_q) begin
      if (pos_wrap) begin
        overflow_q <= 1'b1;
      end else begin
        pos_q <= pos_sum[PosW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      referenced_q <= 1'b0;
    end else if (loss_q) begin
      referenced_q <= 1'b0;
    end else if (preset_q) begin
      referenced_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage 2: speed filter state
  // ==========================================================================

  // The state u is held as a W+32 bit value plus one pending carry at each
  // 16-bit block boundary, so the recurrence needs only a carry-save tree
  // and 16-bit adds and still takes a step every cycle. Because k < 16 the
  // pending carries shift right without loss, and u >>> k splits exactly
  // into the shifted value plus the shifted carries.
  logic signed [StateW-1:0] state_q;
  logic        [Blocks-2:0] carry_q;
  logic        [StateW-1:0] carry_vector;
  logic signed [StateW-1:0] state_shifted;
  logic        [StateW-1:0] carry_shifted;
  logic        [StateW-1:0] step_term;
  logic signed [StateW-1:0] state_d;
  logic        [Blocks-2:0] carry_d;

  always_comb begin
    carry_vector = '0;
    for (int block = 1; block < Blocks; block++) begin
      carry_vector[BlockW*block] = carry_q[block-1];
    end
  end

  assign state_shifted = state_q >>> speed_k_i;
  assign carry_shifted = carry_vector >> speed_k_i;
  assign step_term     = StateW'(step_q) << SpeedFracW;

  function automatic logic [1:0][StateW-1:0] compress(logic [StateW-1:0] a, logic [StateW-1:0] b,
                                                      logic [StateW-1:0] c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  // Carry-save sum of u - (u >>> k) + step * 2^16, the two negations
  // contributing the constant 2
  logic [1:0][StateW-1:0] level_a;
  logic [1:0][StateW-1:0] level_b;
  logic [1:0][StateW-1:0] level_c;
  logic [1:0][StateW-1:0] level_d;

  assign level_a = compress(state_q, carry_vector, ~state_shifted);
  assign level_b = compress(~carry_shifted, step_term, StateW'(2));
  assign level_c = compress(level_a[0], level_a[1], level_b[0]);
  assign level_d = compress(level_c[0], level_c[1], level_b[1]);

  always_comb begin
    logic [BlockW:0] block_sum;
    state_d = '0;
    carry_d = '0;
    for (int block = 0; block < Blocks - 1; block++) begin
      block_sum = {1'b0, level_d[0][BlockW*block+:BlockW]} +
                  {1'b0, level_d[1][BlockW*block+:BlockW]};
      state_d[BlockW*block+:BlockW] = block_sum[BlockW-1:0];
      carry_d[block] = block_sum[BlockW];
    end
    state_d[StateW-1-:TopW] = level_d[0][StateW-1-:TopW] + level_d[1][StateW-1-:TopW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      carry_q <= '0;
    end else if (step_valid_q) begin
      state_q <= state_d;
      carry_q <= carry_d;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: speed v = u >>> k
  // ==========================================================================

  logic        [   SpeedLowW:0] speed_low_q;
  logic        [SpeedHighW-1:0] state_high_q;
  logic        [SpeedHighW-1:0] carry_high_q;
  logic signed [    StateW-1:0] speed_q;

  // Reset so that no limit is judged on an unknown speed after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      speed_low_q  <= '0;
      state_high_q <= '0;
      carry_high_q <= '0;
      speed_q      <= '0;
    end else begin
      speed_low_q <= {1'b0, state_shifted[SpeedLowW-1:0]} + {1'b0, carry_shifted[SpeedLowW-1:0]};
      state_high_q <= state_shifted[StateW-1:SpeedLowW];
      carry_high_q <= carry_shifted[StateW-1:SpeedLowW];
      speed_q <= {
        state_high_q + carry_high_q + SpeedHighW'(speed_low_q[SpeedLowW]),
        speed_low_q[SpeedLowW-1:0]
      };
    end
  end

  // ==========================================================================
  // Stage 5: limits and saturation
  // ==========================================================================

  function automatic logic magnitude_above(logic signed [StateW-1:0] speed, logic [31:0] limit);
    logic signed [CompareW-1:0] wide;
    logic signed [CompareW-1:0] bound;
    wide  = CompareW'(speed);
    bound = $signed(CompareW'(limit));
    return (wide > bound) || (wide + bound < 0);
  endfunction

  logic        fast_q;
  logic        still_q;
  logic [31:0] speed_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_q      <= 1'b0;
      still_q     <= 1'b1;
      speed_sat_q <= '0;
    end else begin
      fast_q  <= magnitude_above(speed_q, fast_limit_i);
      still_q <= !magnitude_above(speed_q, still_limit_i);
      if (speed_q > SpeedMax) begin
        speed_sat_q <= 32'h7FFF_FFFF;
      end else if (speed_q < SpeedMin) begin
        speed_sat_q <= 32'h8000_0000;
      end else begin
        speed_sat_q <= speed_q[31:0];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pos_o        = pos_q;
  assign referenced_o = referenced_q;
  assign overflow_o   = overflow_q;
  assign angle_o      = last_q;
  assign speed_o      = speed_sat_q;
  assign fast_o       = fast_q;
  assign still_o      = still_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_reference_lost_on_loss, clk_i, rst_ni, loss_q |=> !referenced_q)
  `TKS_ASSERT(a_preset_clears_overflow, clk_i, rst_ni, preset_q |=> !overflow_q)
  `TKS_ASSERT(a_position_held_on_wrap, clk_i, rst_ni,
              step_valid_q && !preset_q && pos_wrap |=> $stable(pos_q))
  `TKS_ASSERT_KNOWN(a_flags_known, clk_i, rst_ni, {referenced_o, overflow_o, fast_o, still_o})

endmodule
