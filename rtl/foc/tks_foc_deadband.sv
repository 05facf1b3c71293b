// ============================================================================
// tks_foc_deadband.sv : dead-time generator of one inverter leg
// ============================================================================

`include "tks_assert.svh"

module tks_foc_deadband
  import tks_foc_pkg::*;
#(
    // Narrower in the proofs only
    parameter int unsigned DEADTIME_W = TimeW
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic     [DEADTIME_W-1:0] deadtime_i,
    input  leg_req_e                  req_i,
    input  logic                      safe_i,
    input  leg_req_e                  safe_req_i,
    output logic                      gate_high_o,
    output logic                      gate_low_o
);

  // ==========================================================================
  // Request
  // ==========================================================================

  leg_req_e                  request;
  leg_req_e                  request_q;
  logic                      gate_high_q;
  logic                      gate_low_q;
  logic                      gate_high_d;
  logic                      gate_low_d;
  logic                      both_off;
  logic                      settled;
  logic     [DEADTIME_W-1:0] settle_q;
  logic     [DEADTIME_W-1:0] settle;

  assign request  = safe_i ? safe_req_i : req_i;
  assign both_off = !gate_high_q && !gate_low_q;

  // ==========================================================================
  // Settle count
  // ==========================================================================

  // settle is the number of cycles up to this one in which the request
  // equalled that of the cycle before and both gates were off. It saturates
  // at the largest dead time.
  always_comb begin
    settle = '0;
    if (request == request_q && both_off) begin
      settle = (settle_q == '1) ? settle_q : settle_q + DEADTIME_W'(1);
    end
  end

  assign settled = settle >= deadtime_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= LegOff;
      settle_q  <= '0;
    end else begin
      request_q <= request;
      settle_q  <= settle;
    end
  end

  // ==========================================================================
  // Gate flops
  // ==========================================================================

  always_comb begin
    gate_high_d = 1'b0;
    gate_low_d  = 1'b0;
    unique case (request)
      LegHigh: gate_high_d = !gate_low_q && (gate_high_q || (both_off && settled));
      LegLow:  gate_low_d = !gate_high_q && (gate_low_q || (both_off && settled));
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_high_q <= 1'b0;
      gate_low_q  <= 1'b0;
    end else begin
      gate_high_q <= gate_high_d;
      gate_low_q  <= gate_low_d;
    end
  end

  assign gate_high_o = gate_high_q;
  assign gate_low_o  = gate_low_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_never_both_on, clk_i, rst_ni, !(gate_high_q && gate_low_q))
  `TKS_ASSERT(a_request_known, clk_i, rst_ni, request inside {LegOff, LegHigh, LegLow})
  `TKS_ASSERT_KNOWN(a_gates_known, clk_i, rst_ni, {gate_high_o, gate_low_o})

  `TKS_COVER(c_high_on, clk_i, rst_ni, both_off && gate_high_d)
  `TKS_COVER(c_low_on, clk_i, rst_ni, both_off && gate_low_d)
  `TKS_COVER(c_restart, clk_i, rst_ni, both_off && request != request_q && settle_q != '0)

`ifndef SYNTHESIS
  // Cycles with both gates off up to this one, counted apart from settle
  int unsigned off_cycles_q;
  int unsigned off_cycles;

  assign off_cycles = both_off ? off_cycles_q + 1 : 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_cycles_q <= 0;
    end else if (!both_off) begin
      off_cycles_q <= 0;
    end else if (off_cycles_q <= (1 << DEADTIME_W)) begin
      off_cycles_q <= off_cycles;
    end
  end

  `TKS_ASSERT(a_dead_time_kept, clk_i, rst_ni,
              both_off && (gate_high_d || gate_low_d) |-> off_cycles >= deadtime_i)
  `TKS_ASSERT(a_off_on_request, clk_i, rst_ni, request == LegOff |=> both_off)
`endif

endmodule
