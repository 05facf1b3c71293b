// ============================================================================
// tks_delay.sv : fixed delay line for a valid flag and data
// ============================================================================

`include "tks_assert.svh"

module tks_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    output logic [WIDTH-1:0] out_data_o
);

  `TKS_STATIC_ASSERT(a_width, WIDTH >= 1, "data width must be at least one bit")

  if (DEPTH == 0) begin : g_bypass

    assign out_valid_o = in_valid_i;
    assign out_data_o  = in_data_i;

  end else begin : g_line

    logic [DEPTH-1:0]            valid_q;
    logic [DEPTH-1:0][WIDTH-1:0] data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= in_valid_i;
        for (int unsigned k = 1; k < DEPTH; k++) valid_q[k] <= valid_q[k-1];
      end
    end

    always_ff @(posedge clk_i) begin
      data_q[0] <= in_data_i;
      for (int unsigned k = 1; k < DEPTH; k++) data_q[k] <= data_q[k-1];
    end

    assign out_valid_o = valid_q[DEPTH-1];
    assign out_data_o  = data_q[DEPTH-1];

  end

  `TKS_ASSERT_KNOWN(a_out_valid_known, clk_i, rst_ni, out_valid_o)

endmodule
