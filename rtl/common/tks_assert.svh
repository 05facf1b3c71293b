// ============================================================================
// tks_assert.svh : assertion macros shared by every module
// ============================================================================

`ifndef TKS_ASSERT_SVH
`define TKS_ASSERT_SVH

// Concurrent assertion, disabled while the domain is in reset. Verilator can
// see a clock edge in its first evaluation, before the testbench has driven
// the reset, so nothing is checked at time zero.
`ifndef SYNTHESIS
`define TKS_ASSERT(name, clk, rst_n, prop) \
  name: assert property (@(posedge clk) disable iff (!(rst_n) || $time == 0) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`else
`define TKS_ASSERT(name, clk, rst_n, prop)
`endif

// Cover point, disabled while the domain is in reset
`ifndef SYNTHESIS
`define TKS_COVER(name, clk, rst_n, prop) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define TKS_COVER(name, clk, rst_n, prop)
`endif

// Known value check on a control signal once out of reset
`define TKS_ASSERT_KNOWN(name, clk, rst_n, sig) \
  `TKS_ASSERT(name, clk, rst_n, !$isunknown(sig))

// Elaboration-time check
`define TKS_STATIC_ASSERT(name, cond, msg) \
  if (!(cond)) begin : name \
    $error("%m: %s", msg); \
  end

`endif
