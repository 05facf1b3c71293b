// ============================================================================
// tks_foc_isqrt.sv : integer square root, one bit per cycle
// ============================================================================

`include "tks_assert.svh"

module tks_foc_isqrt #(
    parameter int unsigned ROOT_W = 20
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic [2*ROOT_W-1:0] radicand_i,
    output logic                done_o,
    output logic [  ROOT_W-1:0] root_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned RadicandW = 2 * ROOT_W;
  localparam int unsigned PartialW = ROOT_W + 2;
  localparam int unsigned CountW = $clog2(ROOT_W + 1);

  // ==========================================================================
  // Digit recurrence
  // ==========================================================================

  logic [RadicandW-1:0] radicand_q;
  logic [   ROOT_W-1:0] remainder_q;
  logic [   ROOT_W-1:0] root_q;
  logic [   CountW-1:0] count_q;
  logic                 done_q;

  logic [ PartialW-1:0] partial;
  logic [ PartialW-1:0] trial;
  logic                 fits;

  // Bring down the next two radicand bits and try a one as the next root bit.
  // The remainder stays below 2^ROOT_W until the last step, whose remainder
  // is not kept.
  assign partial = {remainder_q, radicand_q[RadicandW-1-:2]};
  assign trial   = {root_q, 2'b01};
  assign fits    = partial >= trial;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      radicand_q  <= radicand_i;
      remainder_q <= '0;
      root_q      <= '0;
    end else if (count_q != '0) begin
      radicand_q  <= radicand_q << 2;
      remainder_q <= ROOT_W'(fits ? partial - trial : partial);
      root_q      <= {root_q[ROOT_W-2:0], fits};
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= count_q == CountW'(1) && !start_i;
      if (start_i) begin
        count_q <= CountW'(ROOT_W);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign root_o = root_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_no_restart, clk_i, rst_ni, !(start_i && count_q != '0))
  `TKS_ASSERT_KNOWN(a_done_known, clk_i, rst_ni, done_o)

endmodule
