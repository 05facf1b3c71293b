// ============================================================================
// tks_foc_mul.sv : pipelined signed multiplier with an operation tag
// ============================================================================

`include "tks_assert.svh"

module tks_foc_mul #(
    parameter int unsigned OPERAND_W = 25,
    parameter int unsigned SPLIT     = 13,
    parameter int unsigned TAG_W     = 5
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic        [      TAG_W-1:0] tag_i,
    input  logic signed [  OPERAND_W-1:0] a_i,
    input  logic signed [  OPERAND_W-1:0] b_i,
    output logic        [      TAG_W-1:0] tag_o,
    output logic signed [2*OPERAND_W-1:0] product_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned ProductW = 2 * OPERAND_W;
  localparam int unsigned HighW = OPERAND_W - SPLIT;
  localparam int unsigned LowW = SPLIT + 1;
  localparam int unsigned Latency = 3;

  `TKS_STATIC_ASSERT(a_split_range, SPLIT > 0 && SPLIT < OPERAND_W - 1,
                     "SPLIT must leave a signed upper part")

  // ==========================================================================
  // Operand registers
  // ==========================================================================

  logic signed [OPERAND_W-1:0] a_q;
  logic signed [OPERAND_W-1:0] b_q;

  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  // b is split into a signed upper part and an unsigned lower part, so each
  // stage holds a multiply of half the width.
  logic signed [    LowW-1:0] b_low;
  logic signed [   HighW-1:0] b_high;
  logic signed [ProductW-1:0] partial_low_q;
  logic signed [ProductW-1:0] partial_high_q;

  assign b_low  = {1'b0, b_q[SPLIT-1:0]};
  assign b_high = b_q[OPERAND_W-1:SPLIT];

  always_ff @(posedge clk_i) begin
    partial_low_q  <= ProductW'(a_q * b_low);
    partial_high_q <= ProductW'(a_q * b_high);
  end

  // ==========================================================================
  // Sum
  // ==========================================================================

  logic signed [ProductW-1:0] product_q;

  always_ff @(posedge clk_i) begin
    product_q <= (partial_high_q <<< SPLIT) + partial_low_q;
  end

  assign product_o = product_q;

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================

  // A zero tag marks an empty slot, and a flush empties every slot
  logic [TAG_W-1:0] tag_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Latency; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[0] <= flush_i ? '0 : tag_i;
      for (int k = 1; k < Latency; k++) begin
        tag_q[k] <= flush_i ? '0 : tag_q[k-1];
      end
    end
  end

  assign tag_o = tag_q[Latency-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_tag_known, clk_i, rst_ni, tag_o)

endmodule
