// ============================================================================
// tks_clk_gray.sv : free-running Gray counter for the clock meters
// ============================================================================

`include "tks_assert.svh"

module tks_clk_gray
  import tks_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic [GrayW-1:0] gray_o
);

  logic [GrayW-1:0] count_q;
  logic [GrayW-1:0] count_d;
  logic [GrayW-1:0] gray_q;

  assign count_d = count_q + GrayW'(1);

  // The Gray value is taken from its own flops so that the other domain
  // never samples a decoder output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      gray_q  <= '0;
    end else begin
      count_q <= count_d;
      gray_q  <= bin2gray(count_d);
    end
  end

  assign gray_o = gray_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_gray_matches_count, clk_i, rst_ni, gray_q == bin2gray(count_q))
  `TKS_ASSERT(a_gray_one_bit_step, clk_i, rst_ni, $onehot(gray_q ^ bin2gray(count_d)))

endmodule
