// ============================================================================
// tks_ram_1r1w.sv : one-write one-read RAM with registered read
// ============================================================================

`include "tks_assert.svh"

module tks_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 39,

    localparam int unsigned AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,

    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  `TKS_STATIC_ASSERT(g_depth_range, DEPTH >= 1, "DEPTH must be at least 1")
  `TKS_STATIC_ASSERT(g_width_range, WIDTH >= 1, "WIDTH must be at least 1")

  // ==========================================================================
  // Storage
  // ==========================================================================

  // A read and a write of the same address in one cycle return the old data.
  // A memory macro that replaces this body must keep that behaviour, which
  // the assertion below checks against the array.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // Read port
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic             collision_q;
  logic [WIDTH-1:0] collision_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collision_q <= 1'b0;
    end else begin
      collision_q <= re_i && we_i && (raddr_i == waddr_i);
    end
  end

  always_ff @(posedge clk_i) begin
    collision_old_q <= mem_q[raddr_i];
  end

  `TKS_ASSERT(a_collision_old_data, clk_i, rst_ni, collision_q |-> rdata_o == collision_old_q)
  `TKS_COVER(c_collision, clk_i, rst_ni, collision_q)
`endif

  `TKS_ASSERT(a_waddr_range, clk_i, rst_ni, we_i |-> 32'(waddr_i) < 32'(DEPTH))
  `TKS_ASSERT(a_raddr_range, clk_i, rst_ni, re_i |-> 32'(raddr_i) < 32'(DEPTH))
  `TKS_ASSERT_KNOWN(a_we_known, clk_i, rst_ni, we_i)
  `TKS_ASSERT_KNOWN(a_re_known, clk_i, rst_ni, re_i)

endmodule
