// ============================================================================
// tks_ls_fetch.sv : lockstep fetch port, pass-through with held copy
// ============================================================================

`include "tks_assert.svh"

module tks_ls_fetch
  import tks_ls_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic hold_i,
    input logic flush_i,

    // Lead core
    input  fetch_req_t lead_fetch_i,
    output logic       lead_fetch_ready_o,
    output rsp_t       lead_fetch_rsp_o,

    // System fetch master
    output logic             sys_fetch_req_valid_o,
    input  logic             sys_fetch_req_ready_i,
    output logic [AddrW-1:0] sys_fetch_req_addr_o,
    input  logic             sys_fetch_rsp_valid_i,
    input  logic [DataW-1:0] sys_fetch_rsp_data_i,
    input  logic             sys_fetch_rsp_error_i,

    output logic idle_o,
    output logic stray_o,
    output logic parity_error_o
);

  `TKS_STATIC_ASSERT(g_outstanding_range,
                     MAX_OUTSTANDING >= 1 && MAX_OUTSTANDING <= MaxOutstandingMax,
                     "MAX_OUTSTANDING out of range")

  localparam int unsigned OutstandingW = $clog2(MAX_OUTSTANDING + 1);

  typedef struct packed {
    logic             parity;
    logic [AddrW-1:0] addr;
  } held_t;

  // ==========================================================================
  // Request path
  // ==========================================================================

  logic                     open;
  logic                     pass;
  logic                     take_over;
  logic                     held_active;
  logic                     held_parity_bad;
  logic                     sys_take;

  logic                     pending_q;
  held_t                    held_q;
  logic                     held_valid;
  logic  [       AddrW-1:0] held_spare_q;
  logic                     parity_reported_q;
  logic  [OutstandingW-1:0] outstanding_q;

  // A fetch the system saw but did not take must stay on the bus. When the
  // core's copy goes away (hold or flush), the copy taken in the previous
  // cycle is presented instead.
  assign open = !hold_i && !held_valid && (outstanding_q != OutstandingW'(MAX_OUTSTANDING));
  assign pass = lead_fetch_i.valid && open;
  assign take_over = pending_q && !pass;
  assign held_active = held_valid || take_over;
  assign held_parity_bad = ^held_q;

  // A spare of the address keeps the bus stable when the held copy fails
  // its check while the system still waits
  assign sys_fetch_req_valid_o = pass || held_active;
  assign sys_fetch_req_addr_o = !held_active ? lead_fetch_i.addr
                              : held_parity_bad ? held_spare_q : held_q.addr;
  assign lead_fetch_ready_o = open && sys_fetch_req_ready_i;
  assign sys_take = sys_fetch_req_valid_o && sys_fetch_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= 1'b0;
      held_valid        <= 1'b0;
      held_q            <= '0;
      held_spare_q      <= '0;
      parity_reported_q <= 1'b0;
    end else begin
      pending_q <= pass && !sys_fetch_req_ready_i;
      held_valid <= held_active && !sys_fetch_req_ready_i;
      parity_reported_q <= held_active && !sys_fetch_req_ready_i
                           && (parity_reported_q || held_parity_bad);
      if (pass && !sys_fetch_req_ready_i) begin
        held_q.parity <= ^lead_fetch_i.addr;
        held_q.addr   <= lead_fetch_i.addr;
        held_spare_q  <= lead_fetch_i.addr;
      end
    end
  end

  // The held copy is checked where it leaves, once per request. The request
  // stays on the bus when the check fails, because the system has seen it.
  assign parity_error_o = held_active && held_parity_bad && !parity_reported_q;

  // ==========================================================================
  // Outstanding responses
  // ==========================================================================

  // One bit per outstanding response, oldest at bit 0, set when the lead
  // core took the request and cleared for every entry by a flush.
  logic [MAX_OUTSTANDING-1:0] owed_q;
  logic [MAX_OUTSTANDING-1:0] owed_d;
  logic [   OutstandingW-1:0] slot;
  logic                       rsp_take;

  // A response with nothing outstanding (a system that was not reset with
  // the checker) is dropped and reported, so the count cannot wrap.
  assign rsp_take = sys_fetch_rsp_valid_i && (outstanding_q != '0);
  assign stray_o  = sys_fetch_rsp_valid_i && (outstanding_q == '0);

  always_comb begin
    owed_d = owed_q;
    slot   = outstanding_q;
    if (rsp_take) begin
      owed_d = owed_q >> 1;
      slot   = outstanding_q - 1'b1;
    end
    for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
      if (sys_take && slot == OutstandingW'(i)) begin
        owed_d[i] = pass;
      end
    end
    if (flush_i) begin
      owed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      owed_q        <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(sys_take) - OutstandingW'(rsp_take);
      owed_q        <= owed_d;
    end
  end

  always_comb begin
    lead_fetch_rsp_o.valid = rsp_take && owed_q[0] && !flush_i;
    lead_fetch_rsp_o.error = sys_fetch_rsp_error_i;
    lead_fetch_rsp_o.data  = sys_fetch_rsp_data_i;
  end

  assign idle_o = (outstanding_q == '0) && !pending_q && !held_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_sys_valid_known, clk_i, rst_ni, sys_fetch_req_valid_o)
  `TKS_ASSERT_KNOWN(a_lead_ready_known, clk_i, rst_ni, lead_fetch_ready_o)
  `TKS_ASSERT_KNOWN(a_lead_rsp_known, clk_i, rst_ni, lead_fetch_rsp_o.valid)
  `TKS_ASSERT_KNOWN(a_idle_known, clk_i, rst_ni, idle_o)
  `TKS_ASSERT_KNOWN(a_parity_known, clk_i, rst_ni, parity_error_o)
  `TKS_ASSERT_KNOWN(a_stray_known, clk_i, rst_ni, stray_o)

  // Bus rules on the system side
  `TKS_ASSERT(a_sys_never_withdrawn, clk_i, rst_ni,
              sys_fetch_req_valid_o && !sys_fetch_req_ready_i |=> sys_fetch_req_valid_o)
  `TKS_ASSERT(a_sys_held_stable, clk_i, rst_ni,
              sys_fetch_req_valid_o && !sys_fetch_req_ready_i |=> !held_active || $stable
              (sys_fetch_req_addr_o))
  `TKS_ASSERT(a_stray_not_delivered, clk_i, rst_ni, stray_o |-> !lead_fetch_rsp_o.valid)
  `TKS_ASSERT(a_no_overflow, clk_i, rst_ni,
              sys_take |-> outstanding_q != OutstandingW'(MAX_OUTSTANDING))

  // Core side
  `TKS_ASSERT(a_hold_blocks_ready, clk_i, rst_ni, hold_i |-> !lead_fetch_ready_o)
  `TKS_ASSERT(a_flush_drops_rsp, clk_i, rst_ni, flush_i |-> !lead_fetch_rsp_o.valid)
  `TKS_ASSERT(a_held_not_taken_by_core, clk_i, rst_ni,
              held_active |-> !(lead_fetch_i.valid && lead_fetch_ready_o))

  `TKS_COVER(c_take_over, clk_i, rst_ni, take_over)
  `TKS_COVER(c_held_taken, clk_i, rst_ni, held_valid && sys_fetch_req_ready_i)
  `TKS_COVER(c_rsp_dropped, clk_i, rst_ni, rsp_take && !owed_q[0])
  `TKS_COVER(c_full, clk_i, rst_ni, outstanding_q == OutstandingW'(MAX_OUTSTANDING))
  `TKS_COVER(c_held_parity, clk_i, rst_ni, parity_error_o)
  `TKS_COVER(c_stray, clk_i, rst_ni, stray_o)

endmodule
