// ============================================================================
// tks_sync2.sv : two-flop synchronizer wrapper
// ============================================================================

module tks_sync2 #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit                      FALLING     = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  (* async_reg = "true" *)logic [WIDTH-1:0] meta_q;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_q;

  if (FALLING) begin : g_falling
    always_ff @(negedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= RESET_VALUE;
        sync_q <= RESET_VALUE;
      end else begin
        meta_q <= d_i;
        sync_q <= meta_q;
      end
    end
  end else begin : g_rising
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= RESET_VALUE;
        sync_q <= RESET_VALUE;
      end else begin
        meta_q <= d_i;
        sync_q <= meta_q;
      end
    end
  end

  assign q_o = sync_q;

endmodule
