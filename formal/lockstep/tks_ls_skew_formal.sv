// ============================================================================
// tks_ls_skew_formal.sv : skew line exactness proof harness
// ============================================================================

module tks_ls_skew_formal
  import tks_ls_pkg::*;
#(
    parameter int unsigned SKEW      = 1,
    parameter int unsigned IRQ_W     = 16,
    parameter int unsigned AUX_IN_W  = 8,
    parameter int unsigned AUX_OUT_W = 8
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       clear_i,
    input logic                       hold_i,
    input logic                       lead_fetch_ready_i,
    input rsp_t                       lead_fetch_rsp_i,
    input logic                       lead_data_ready_i,
    input rsp_t                       lead_data_rsp_i,
    input logic       [    IRQ_W-1:0] irq_i,
    input logic       [ AUX_IN_W-1:0] aux_i,
    input logic                       restart_i,
    input fetch_req_t                 lead_fetch_i,
    input data_req_t                  lead_data_i,
    input retire_t                    lead_retire_i,
    input logic       [AUX_OUT_W-1:0] lead_aux_out_i
);

  localparam int unsigned AgeW = $clog2(SKEW + 1);

  logic                       trail_fetch_ready;
  rsp_t                       trail_fetch_rsp;
  logic                       trail_data_ready;
  rsp_t                       trail_data_rsp;
  logic       [    IRQ_W-1:0] trail_irq;
  logic       [ AUX_IN_W-1:0] trail_aux_in;
  logic                       trail_restart;
  fetch_req_t                 fetch_delayed;
  data_req_t                  data_delayed;
  retire_t                    retire_delayed;
  logic       [AUX_OUT_W-1:0] aux_out_delayed;

  tks_ls_skew #(
      .SKEW     (SKEW),
      .IRQ_W    (IRQ_W),
      .AUX_IN_W (AUX_IN_W),
      .AUX_OUT_W(AUX_OUT_W)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear_i),
      .hold_i                (hold_i),
      .lead_fetch_ready_i    (lead_fetch_ready_i),
      .lead_fetch_rsp_i      (lead_fetch_rsp_i),
      .lead_data_ready_i     (lead_data_ready_i),
      .lead_data_rsp_i       (lead_data_rsp_i),
      .irq_i                 (irq_i),
      .aux_i                 (aux_i),
      .restart_i             (restart_i),
      .lead_fetch_i          (lead_fetch_i),
      .lead_data_i           (lead_data_i),
      .lead_retire_i         (lead_retire_i),
      .lead_aux_out_i        (lead_aux_out_i),
      .trail_fetch_ready_o   (trail_fetch_ready),
      .trail_fetch_rsp_o     (trail_fetch_rsp),
      .trail_data_ready_o    (trail_data_ready),
      .trail_data_rsp_o      (trail_data_rsp),
      .trail_irq_o           (trail_irq),
      .trail_aux_in_o        (trail_aux_in),
      .trail_restart_o       (trail_restart),
      .lead_fetch_delayed_o  (fetch_delayed),
      .lead_data_delayed_o   (data_delayed),
      .lead_retire_delayed_o (retire_delayed),
      .lead_aux_out_delayed_o(aux_out_delayed)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ==========================================================================
  // Reference lines
  // ==========================================================================

  // One record of every input, shifted along a line of SKEW entries
  typedef struct packed {
    logic                 fetch_ready;
    rsp_t                 fetch_rsp;
    logic                 data_ready;
    rsp_t                 data_rsp;
    logic [IRQ_W-1:0]     irq;
    logic [AUX_IN_W-1:0]  aux_in;
    logic                 restart;
    fetch_req_t           fetch;
    data_req_t            data;
    retire_t              retire;
    logic [AUX_OUT_W-1:0] aux_out;
  } sample_t;

  sample_t            sample;
  sample_t            line_q        [SKEW];
  logic    [AgeW-1:0] since_clear_q;

  always_comb begin
    sample.fetch_ready = lead_fetch_ready_i;
    sample.fetch_rsp   = lead_fetch_rsp_i;
    sample.data_ready  = lead_data_ready_i;
    sample.data_rsp    = lead_data_rsp_i;
    sample.irq         = irq_i;
    sample.aux_in      = aux_i;
    sample.restart     = restart_i;
    sample.fetch       = lead_fetch_i;
    sample.data        = lead_data_i;
    sample.retire      = lead_retire_i;
    sample.aux_out     = lead_aux_out_i;
  end

  // Zeros after reset stand for the reset value of the levels
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < SKEW; stage++) begin
        line_q[stage] <= '0;
      end
    end else begin
      line_q[0] <= sample;
      for (int unsigned stage = 1; stage < SKEW; stage++) begin
        line_q[stage] <= line_q[stage-1];
      end
    end
  end

  // Clean cycles since the last clear or reset, saturating at SKEW
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      since_clear_q <= '0;
    end else if (since_clear_q < AgeW'(SKEW)) begin
      since_clear_q <= since_clear_q + AgeW'(1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  sample_t past;
  logic    clean;

  assign past  = line_q[SKEW-1];
  assign clean = since_clear_q >= AgeW'(SKEW);

  always_comb begin
    if (rst_ni) begin
      // Valids and readies SKEW cycles late, or zero after a clear
      if (clean) begin
        assert (trail_fetch_ready == (past.fetch_ready && !hold_i));
        assert (trail_data_ready == (past.data_ready && !hold_i));
        assert (trail_fetch_rsp.valid == past.fetch_rsp.valid);
        assert (trail_data_rsp.valid == past.data_rsp.valid);
        assert (trail_restart == past.restart);
        assert (fetch_delayed.valid == past.fetch.valid);
        assert (data_delayed.valid == past.data.valid);
        assert (retire_delayed.valid == past.retire.valid);
      end else begin
        assert (!trail_fetch_ready && !trail_data_ready);
        assert (!trail_fetch_rsp.valid && !trail_data_rsp.valid);
        assert (!trail_restart);
        assert (!fetch_delayed.valid && !data_delayed.valid && !retire_delayed.valid);
      end

      // Payloads exact while their valid is high
      if (trail_fetch_rsp.valid) assert (trail_fetch_rsp == past.fetch_rsp);
      if (trail_data_rsp.valid) assert (trail_data_rsp == past.data_rsp);
      if (fetch_delayed.valid) assert (fetch_delayed == past.fetch);
      if (data_delayed.valid) assert (data_delayed == past.data);
      if (retire_delayed.valid) assert (retire_delayed == past.retire);

      // Levels kept across a clear, zero until SKEW cycles after reset
      assert (trail_irq == past.irq);
      assert (trail_aux_in == past.aux_in);
      assert (aux_out_delayed == past.aux_out);

      cover (clean && retire_delayed.valid && trail_data_rsp.valid && hold_i);
      cover (clear_i && fetch_delayed.valid && data_delayed.valid);
      cover (!clean && since_clear_q != '0 && trail_irq != '0);
    end
  end

endmodule
