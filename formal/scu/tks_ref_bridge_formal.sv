// ============================================================================
// tks_ref_bridge_formal.sv : reference bank bridge proof harness
// ============================================================================

module tks_ref_bridge_formal
  import tks_pkg::*;
(
    input logic     clk_sys_i,
    input logic     clk_ref_i,
    input logic     rst_sys_ni,
    input logic     rst_ref_ni,
    input logic     start_i,
    input ref_req_t req_i,
    input logic     refuse_i,
    input ref_rsp_t ref_rsp_i
);

  // A running clk_ref rises at least once in every RefGap + 1 clk_sys cycles,
  // which covers 333 MHz against 25 MHz. One clk_ref edge seen by the system
  // side may coincide with the flip, so four are counted.
  localparam int unsigned RefGap = 14;
  localparam int unsigned ProgressBound = 4 * (RefGap + 1) + 2;
  localparam int unsigned CycleW = 9;
  localparam int unsigned CountW = 2;
  localparam ref_rsp_t Refused = '{rdata: '0, error: 1'b1};

  // ==========================================================================
  // Resets as built in tks_scu
  // ==========================================================================

  logic rst_por_sys_n;
  logic rst_ref_n;
  logic ref_up_sys_n;

  tks_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_rst_por_sys (
      .clk_i    (clk_sys_i),
      .rst_ni   (rst_ref_ni),
      .rst_no   (rst_por_sys_n),
      .pending_o()
  );

  tks_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_rst_ref (
      .clk_i    (clk_ref_i),
      .rst_ni   (rst_ref_ni),
      .rst_no   (rst_ref_n),
      .pending_o()
  );

  tks_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_ref_up_sys (
      .clk_i    (clk_sys_i),
      .rst_ni   (rst_ref_n),
      .rst_no   (ref_up_sys_n),
      .pending_o()
  );

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                 sel;
  ref_req_t             req;
  logic                 ready;
  ref_rsp_t             rsp;
  logic                 late;
  logic     [AddrW-1:0] late_addr;
  logic                 timeout;
  logic                 in_step;
  logic                 ref_valid;
  ref_req_t             ref_req;

  tks_ref_bridge u_dut (
      .clk_sys_i     (clk_sys_i),
      .rst_sys_ni    (rst_sys_ni),
      .rst_por_sys_ni(rst_por_sys_n),
      .sel_i         (sel),
      .req_i         (req),
      .refuse_i      (refuse_i),
      .ready_o       (ready),
      .rsp_o         (rsp),
      .late_o        (late),
      .late_addr_o   (late_addr),
      .timeout_o     (timeout),
      .in_step_o     (in_step),
      .clk_ref_i     (clk_ref_i),
      .rst_ref_ni    (rst_ref_n),
      .ref_valid_o   (ref_valid),
      .ref_req_o     (ref_req),
      .ref_rsp_i     (ref_rsp_i)
  );

  // Both resets from the start. The refusal level follows the reference
  // reset as the system side sees it, and every other cause of a refusal is
  // left to the solver.
  logic init_q = 1'b1;

  always_ff @(posedge clk_sys_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (!init_q || (!rst_sys_ni && !rst_ref_ni));
    assume (refuse_i || ref_up_sys_n);
  end

  // ==========================================================================
  // Requester
  // ==========================================================================

  // APB access phase with the request held until PREADY, and a setup cycle
  // before the next access. A system reset abandons the access at once.
  logic                  access_q;
  logic     [CycleW-1:0] cycle_q;
  ref_req_t              payload_q;
  logic                  first;

  always_ff @(posedge clk_sys_i or negedge rst_sys_ni) begin
    if (!rst_sys_ni) begin
      access_q <= 1'b0;
      cycle_q  <= '0;
    end else if (access_q && ready) begin
      access_q <= 1'b0;
      cycle_q  <= '0;
    end else if (access_q) begin
      cycle_q <= cycle_q + 1'b1;
    end else if (start_i) begin
      access_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_sys_i) begin
    if (!access_q) begin
      payload_q <= req_i;
    end
  end

  assign sel   = access_q && rst_sys_ni;
  assign req   = payload_q;
  assign first = (cycle_q == '0);

  // ==========================================================================
  // Forwarded requests
  // ==========================================================================

  // An access not refused in its first cycle has been forwarded
  logic     [CountW-1:0] forward_count_q;
  ref_req_t              forward_payload_q;
  logic                  forward;

  assign forward = sel && first && !ready;

  always_ff @(posedge clk_sys_i or negedge rst_por_sys_n) begin
    if (!rst_por_sys_n) begin
      forward_count_q <= '0;
    end else if (forward) begin
      forward_count_q <= forward_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_sys_i or negedge rst_por_sys_n) begin
    if (!rst_por_sys_n) begin
      forward_payload_q <= '0;
    end else if (forward) begin
      forward_payload_q <= req;
    end
  end

  // A reference reset cancels the forwarded request
  logic cancelled_q;

  always_ff @(posedge clk_sys_i or negedge rst_por_sys_n) begin
    if (!rst_por_sys_n) begin
      cancelled_q <= 1'b1;
    end else if (forward) begin
      cancelled_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Reference bank
  // ==========================================================================

  // Counts performed accesses and the clk_ref edges since the last flip
  logic     [CountW-1:0] perform_count_q;
  logic     [CountW-1:0] flip_seen_q;
  logic     [       1:0] ref_edges_q;
  ref_rsp_t              perform_rsp_q;
  logic                  ref_phase_q;
  logic                  outstanding;

  always_ff @(posedge clk_ref_i or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      perform_count_q <= '0;
      flip_seen_q     <= '0;
      ref_edges_q     <= 2'd3;
      ref_phase_q     <= 1'b0;
    end else begin
      ref_phase_q <= !ref_phase_q;
      if (ref_valid) begin
        perform_count_q <= perform_count_q + 1'b1;
      end
      if (forward_count_q != flip_seen_q) begin
        flip_seen_q <= forward_count_q;
        ref_edges_q <= 2'd1;
      end else if (ref_edges_q != 2'd3) begin
        ref_edges_q <= ref_edges_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_ref_i or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      perform_rsp_q <= '0;
    end else if (ref_valid) begin
      perform_rsp_q <= ref_rsp_i;
    end
  end

  assign outstanding = (forward_count_q != perform_count_q);

  // ==========================================================================
  // Acknowledge, system side
  // ==========================================================================

  logic     [CountW-1:0] perform_seen_q;
  logic     [       1:0] sys_edges_q;
  logic                  acknowledged;
  ref_rsp_t              expected_rsp;

  always_ff @(posedge clk_sys_i or negedge rst_por_sys_n) begin
    if (!rst_por_sys_n) begin
      perform_seen_q <= '0;
      sys_edges_q    <= 2'd2;
    end else if (perform_count_q != perform_seen_q) begin
      perform_seen_q <= perform_count_q;
      sys_edges_q    <= 2'd1;
    end else if (sys_edges_q != 2'd2) begin
      sys_edges_q <= sys_edges_q + 1'b1;
    end
  end

  assign acknowledged = (forward_count_q == perform_seen_q) && (sys_edges_q == 2'd2);

  always_comb begin
    expected_rsp = perform_rsp_q;
    if (perform_rsp_q.error) begin
      expected_rsp.rdata = '0;
    end
  end

  // ==========================================================================
  // Progress monitor
  // ==========================================================================

  // clk_ref edges seen by the system side since the last forward, the clk_sys
  // cycles since the last one, and whether every gap stayed within RefGap
  logic       ref_phase_seen_q;
  logic       ref_edge_seen;
  logic [2:0] observed_q;
  logic [4:0] gap_q;
  logic       fair_q;

  assign ref_edge_seen = (ref_phase_q != ref_phase_seen_q);

  always_ff @(posedge clk_sys_i or negedge rst_por_sys_n) begin
    if (!rst_por_sys_n) begin
      ref_phase_seen_q <= 1'b0;
      observed_q       <= 3'd4;
      gap_q            <= '0;
      fair_q           <= 1'b0;
    end else begin
      ref_phase_seen_q <= ref_phase_q;

      if (ref_edge_seen) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end

      if (forward) begin
        observed_q <= '0;
      end else if (ref_edge_seen && observed_q != 3'd4) begin
        observed_q <= observed_q + 1'b1;
      end

      if (gap_q > 5'(RefGap)) begin
        fair_q <= 1'b0;
      end else if (forward) begin
        fair_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    // At most one access outstanding, never more performed than forwarded
    assert (forward_count_q - perform_count_q <= CountW'(1));

    // Performed exactly once, at the third clk_ref edge after the flip, with
    // the forwarded payload
    assert (ref_valid == (outstanding && ref_edges_q == 2'd2));
    assert (!ref_valid || ref_req == forward_payload_q);

    // In step once the acknowledge has passed both system flops, with the
    // request tag echoed
    assert (in_step == acknowledged);
    assert (!in_step || u_dut.sys_tag_q == u_dut.req_tag_q);

    // First cycle, refused at once or forwarded
    if (sel && first) begin
      assert (ready == (refuse_i || !in_step));
      assert (!ready || rsp == Refused);
      assert (!timeout);
    end

    // Waiting, with the refusal ahead of the response and the timeout last
    if (sel && !first) begin
      assert (cycle_q <= CycleW'(BridgeTimeout));
      if (refuse_i || cancelled_q) begin
        assert (ready && rsp == Refused && !timeout);
      end else if (acknowledged) begin
        assert (ready && rsp == expected_rsp && !timeout);
      end else if (cycle_q == CycleW'(BridgeTimeout)) begin
        assert (ready && rsp == Refused && timeout);
      end else begin
        assert (!ready && !timeout);
      end
    end

    // Progress while clk_ref keeps up
    if (sel && !first && fair_q) begin
      assert (cycle_q <= CycleW'(ProgressBound));
    end

    if (!sel) begin
      assert (!ready && !timeout);
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // A global step without a clock edge repeats the state, so k-induction
  // gains nothing from depth and the properties must be inductive on their
  // own. These invariants bind the harness to the bridge internals for that.
  logic request_toggle;
  logic ack_toggle;

  assign request_toggle = u_dut.req_toggle_q;
  assign ack_toggle     = u_dut.ack_toggle_q;

  always_comb begin
    // Harness counters
    assert (perform_count_q - perform_seen_q <= CountW'(1));
    assert (sys_edges_q != 2'd0 && sys_edges_q != 2'd3 && ref_edges_q != 2'd0);
    assert (perform_count_q == perform_seen_q || !outstanding);
    assert (forward_count_q - flip_seen_q <= CountW'(1));
    if (!outstanding) begin
      assert (flip_seen_q == forward_count_q && ref_edges_q == 2'd3);
    end else if (flip_seen_q == forward_count_q) begin
      assert (ref_edges_q == 2'd1 || ref_edges_q == 2'd2);
    end
    assert (u_rst_por_sys.stage_q != 2'b10);
    assert (u_rst_ref.stage_q != 2'b10);
    assert (u_ref_up_sys.stage_q != 2'b10);
    assert (!u_ref_up_sys.stage_q[0] || rst_ref_n);
    assert ((u_ref_up_sys.stage_q & ~u_rst_por_sys.stage_q) == 2'b00);

    // Progress
    assert (observed_q <= 3'd4);
    if (observed_q + 3'(ref_edge_seen) >= 3'd2) begin
      assert (flip_seen_q == forward_count_q);
    end
    if (observed_q + 3'(ref_edge_seen) >= 3'd3) begin
      assert (!outstanding || ref_edges_q == 2'd2);
    end
    if (observed_q + 3'(ref_edge_seen) >= 3'd4) begin
      assert (!outstanding);
    end
    if (observed_q == 3'd4) begin
      assert (perform_seen_q == perform_count_q);
    end
    if (sel && !first && observed_q == 3'd4) begin
      assert (gap_q == '0 || (gap_q == 5'd1 && acknowledged));
    end
    if (sel && !first && fair_q && observed_q != 3'd4) begin
      assert (cycle_q <= CycleW'(observed_q) * CycleW'(RefGap + 1) + CycleW'(gap_q) + CycleW'(1));
      assert (gap_q <= 5'(RefGap + 1));
    end
    if (sel && !first && fair_q && observed_q == 3'd4) begin
      assert (cycle_q <= CycleW'(4 * (RefGap + 1) + 1) + CycleW'(acknowledged));
    end

    // Wait state
    if (sel && !first && cancelled_q) begin
      assert (u_ref_up_sys.stage_q == 2'b00);
    end
    assert (access_q || cycle_q == '0);
    assert (cycle_q <= CycleW'(BridgeTimeout));
    assert (u_dut.wait_q == (sel && !first));
    assert (u_dut.wait_count_q == (u_dut.wait_q ? cycle_q[7:0] : 8'd0));

    // Toggles and their synchronizers
    assert (outstanding == (request_toggle != ack_toggle));
    if (forward_count_q != flip_seen_q) begin
      assert (u_dut.u_sync_req.meta_q == ack_toggle);
      assert (u_dut.u_sync_req.sync_q == ack_toggle);
    end else if (outstanding && ref_edges_q == 2'd1) begin
      assert (u_dut.u_sync_req.meta_q == request_toggle);
      assert (u_dut.u_sync_req.sync_q == ack_toggle);
    end else begin
      assert (u_dut.u_sync_req.meta_q == request_toggle);
      assert (u_dut.u_sync_req.sync_q == request_toggle);
    end
    if (perform_count_q != perform_seen_q) begin
      assert (u_dut.u_sync_ack.meta_q != ack_toggle);
      assert (u_dut.u_sync_ack.sync_q != ack_toggle);
    end else if (sys_edges_q == 2'd1) begin
      assert (u_dut.u_sync_ack.meta_q == ack_toggle);
      assert (u_dut.u_sync_ack.sync_q != ack_toggle);
    end else begin
      assert (u_dut.u_sync_ack.meta_q == ack_toggle);
      assert (u_dut.u_sync_ack.sync_q == ack_toggle);
    end

    // Payload copies
    assert (u_dut.req_q == forward_payload_q);
    assert (forward_count_q != flip_seen_q || u_dut.ref_req_q == forward_payload_q);
    assert (u_dut.ack_rsp_q == perform_rsp_q);
    assert (forward_count_q != flip_seen_q || u_dut.ref_tag_q == u_dut.req_tag_q);
    assert (u_dut.ack_tag_q == u_dut.req_tag_q - TagW'(outstanding));
    assert (perform_count_q != perform_seen_q || u_dut.sys_tag_q == u_dut.ack_tag_q);
    assert (perform_count_q != perform_seen_q || u_dut.sys_rsp_q == perform_rsp_q);
  end

endmodule
