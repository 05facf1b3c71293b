// ============================================================================
// tks_rst_sync.sv : reset synchronizer wrapper
// ============================================================================

`include "tks_assert.svh"

module tks_rst_sync #(
    parameter bit ASYNC_ASSERT = 1'b1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic pending_o
);

  logic [1:0] stage_q;

  if (ASYNC_ASSERT) begin : g_async
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= 2'b00;
      end else begin
        stage_q <= {stage_q[0], 1'b1};
      end
    end

    assign pending_o = 1'b0;
  end else begin : g_sync
    logic request_q;
    logic request_held;
    logic stage_in;

    // A reset pulse while clk_i is stopped would never reach the flops, so
    // it is held in a set flop until the output has asserted. The request is
    // kept while either stage is high and cleared only while both are low, so
    // the pin can release the set with D different from Q only then. Both
    // stages stay low for the cycle after such a release, which masks a
    // metastable request until it has settled, as long as the rise of rst_ni
    // reaches the set pin no later than the first stage (a layout check). A
    // request held in the last cycle of a reset starts the next one.
    assign request_held = request_q && (stage_q[1] || stage_q[0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_q <= 1'b1;
      end else begin
        request_q <= request_held;
      end
    end

    // Both edges of the reset pass the two flops, so the domain behind this
    // reset never sees an asynchronous change.
    assign pending_o = request_q && stage_q[1];
    assign stage_in  = rst_ni && !request_held;

    always_ff @(posedge clk_i) begin
      stage_q <= {stage_q[0], stage_in};
    end

    // Held request reaches the stages
    `TKS_ASSERT(a_request_enters_stages, clk_i, 1'b1, request_held |=> !stage_q[0])

    // Pending window ends in reset
    `TKS_ASSERT(a_pending_reaches_output, clk_i, 1'b1, pending_o |=> ##1 !rst_no)
    `TKS_ASSERT(a_pending_until_output, clk_i, 1'b1, $fell(pending_o) |-> !rst_no)
  end

  assign rst_no = stage_q[1];

endmodule
