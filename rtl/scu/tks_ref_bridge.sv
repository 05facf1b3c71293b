// ============================================================================
// tks_ref_bridge.sv : APB bridge into the reference bank
// ============================================================================

`include "tks_assert.svh"

module tks_ref_bridge
  import tks_pkg::*;
(
    // System half
    input  logic                 clk_sys_i,
    input  logic                 rst_sys_ni,
    input  logic                 rst_por_sys_ni,
    input  logic                 sel_i,
    input  ref_req_t             req_i,
    input  logic                 refuse_i,
    output logic                 ready_o,
    output ref_rsp_t             rsp_o,
    output logic                 late_o,
    output logic     [AddrW-1:0] late_addr_o,
    output logic                 timeout_o,
    output logic                 in_step_o,
    // Reference half
    input  logic                 clk_ref_i,
    input  logic                 rst_ref_ni,
    output logic                 ref_valid_o,
    output ref_req_t             ref_req_o,
    input  ref_rsp_t             ref_rsp_i
);

  localparam int unsigned WaitW = $clog2(BridgeTimeout + 1);

  // ==========================================================================
  // Request registers, system clock, reference power-on reset
  // ==========================================================================

  // The request is held until acknowledged and survives a system reset, so
  // a reset of the system half can neither lose nor repeat an access.
  logic                 req_toggle_q;
  logic     [ TagW-1:0] req_tag_q;
  ref_req_t             req_q;
  logic                 late_pending_q;

  // Acknowledge registers, reference clock
  logic                 ack_toggle_q;
  logic     [ TagW-1:0] ack_tag_q;
  ref_rsp_t             ack_rsp_q;

  // Bundled data recaptured in the receiving domain
  ref_req_t             ref_req_q;
  logic     [ TagW-1:0] ref_tag_q;
  ref_rsp_t             sys_rsp_q;
  logic     [ TagW-1:0] sys_tag_q;

  // ==========================================================================
  // System half
  // ==========================================================================

  logic                 ack_toggle_sync;
  logic                 in_step;
  logic                 wait_q;
  logic     [WaitW-1:0] wait_count_q;
  logic                 launch;
  logic                 abandon;

  tks_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk_i (clk_sys_i),
      .rst_ni(rst_por_sys_ni),
      .d_i   (ack_toggle_q),
      .q_o   (ack_toggle_sync)
  );

  assign in_step = (ack_toggle_sync == req_toggle_q);

  // Response decision
  always_comb begin
    ready_o   = 1'b0;
    rsp_o     = '0;
    timeout_o = 1'b0;
    launch    = 1'b0;
    abandon   = 1'b0;
    if (sel_i) begin
      if (!wait_q) begin
        if (refuse_i || !in_step) begin
          ready_o     = 1'b1;
          rsp_o.error = 1'b1;
        end else begin
          launch = 1'b1;
        end
      end else if (refuse_i) begin
        // Checked ahead of the in-step test, because a reference reset clears
        // both toggles and would otherwise look like an acknowledge.
        ready_o     = 1'b1;
        rsp_o.error = 1'b1;
        abandon     = 1'b1;
      end else if (in_step) begin
        ready_o = 1'b1;
        rsp_o   = sys_rsp_q;
      end else if (wait_count_q == WaitW'(BridgeTimeout)) begin
        ready_o     = 1'b1;
        rsp_o.error = 1'b1;
        timeout_o   = 1'b1;
        abandon     = 1'b1;
      end
    end
    if (rsp_o.error) begin
      rsp_o.rdata = '0;
    end
  end

  // Wait state and timeout count
  // A wait that ends with sel_i low was abandoned by the requester, which
  // leaves at once when rst_sys_ni falls. The request stays outstanding and
  // its response is dropped without ERR.LATE.
  always_ff @(posedge clk_sys_i or negedge rst_sys_ni) begin
    if (!rst_sys_ni) begin
      wait_q       <= 1'b0;
      wait_count_q <= '0;
    end else if (launch) begin
      wait_q       <= 1'b1;
      wait_count_q <= WaitW'(1);
    end else if (wait_q && (ready_o || !sel_i)) begin
      wait_q       <= 1'b0;
      wait_count_q <= '0;
    end else if (wait_q) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // Request toggle, tag and payload
  always_ff @(posedge clk_sys_i or negedge rst_por_sys_ni) begin
    if (!rst_por_sys_ni) begin
      req_toggle_q   <= 1'b0;
      req_tag_q      <= '0;
      req_q          <= '0;
      late_pending_q <= 1'b0;
    end else begin
      if (launch) begin
        req_toggle_q <= !req_toggle_q;
        req_tag_q    <= req_tag_q + 1'b1;
        req_q        <= req_i;
      end
      if (abandon) begin
        late_pending_q <= 1'b1;
      end else if (late_o) begin
        late_pending_q <= 1'b0;
      end
    end
  end

  // Copy the acknowledge payload every cycle so that the crossing is flop to
  // flop. The copy is read only after the toggle has left the second
  // synchronizer flop, by which time the payload has been stable for a full
  // clk_sys period.
  always_ff @(posedge clk_sys_i or negedge rst_por_sys_ni) begin
    if (!rst_por_sys_ni) begin
      sys_rsp_q <= '0;
      sys_tag_q <= '0;
    end else begin
      sys_rsp_q <= ack_rsp_q;
      sys_tag_q <= ack_tag_q;
    end
  end

  // A late completion that returns during a system reset is held until the
  // reset ends, so ERR.LATE is not lost with the cleared error register.
  assign late_o      = late_pending_q && in_step && rst_sys_ni;
  assign late_addr_o = req_q.addr;
  assign in_step_o   = in_step;

  // ==========================================================================
  // Reference half
  // ==========================================================================

  logic req_toggle_sync;

  tks_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_ni),
      .d_i   (req_toggle_q),
      .q_o   (req_toggle_sync)
  );

  // Same copy for the request. The copy taken at the edge where the toggle
  // leaves the second flop is one clk_ref period after the flip at least.
  always_ff @(posedge clk_ref_i or negedge rst_ref_ni) begin
    if (!rst_ref_ni) begin
      ref_req_q <= '0;
      ref_tag_q <= '0;
    end else begin
      ref_req_q <= req_q;
      ref_tag_q <= req_tag_q;
    end
  end

  assign ref_valid_o = (req_toggle_sync != ack_toggle_q);
  assign ref_req_o   = ref_req_q;

  always_ff @(posedge clk_ref_i or negedge rst_ref_ni) begin
    if (!rst_ref_ni) begin
      ack_toggle_q <= 1'b0;
      ack_tag_q    <= '0;
      ack_rsp_q    <= '0;
    end else if (ref_valid_o) begin
      ack_toggle_q <= req_toggle_sync;
      ack_tag_q    <= ref_tag_q;
      ack_rsp_q    <= ref_rsp_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // System half
  `TKS_ASSERT(a_one_outstanding, clk_sys_i, rst_sys_ni, launch |-> in_step)
  `TKS_ASSERT(a_tag_echoed, clk_sys_i, rst_por_sys_ni, in_step |-> (sys_tag_q == req_tag_q))
  `TKS_ASSERT(a_ready_needs_sel, clk_sys_i, rst_sys_ni, ready_o |-> sel_i)
  `TKS_ASSERT(a_wait_not_in_step, clk_sys_i, rst_sys_ni, (wait_q && sel_i && !ready_o) |-> !in_step)
  `TKS_ASSERT(a_payload_held, clk_sys_i, rst_por_sys_ni, !in_step |=> $stable({req_q, req_tag_q}))
  `TKS_ASSERT(a_timeout_single, clk_sys_i, rst_sys_ni, timeout_o |=> !timeout_o)

  // Reference half
  `TKS_ASSERT(a_perform_once, clk_ref_i, rst_ref_ni, ref_valid_o |=> !ref_valid_o)
  `TKS_ASSERT_KNOWN(a_valid_known, clk_ref_i, rst_ref_ni, ref_valid_o)

endmodule
