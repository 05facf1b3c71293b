// ============================================================================
// tks_ls_skew.sv : delay lines between the lead and the trail core
// ============================================================================

`include "tks_assert.svh"

module tks_ls_skew
  import tks_ls_pkg::*;
#(
    parameter int unsigned SKEW      = 2,
    parameter int unsigned IRQ_W     = 16,
    parameter int unsigned AUX_IN_W  = 8,
    parameter int unsigned AUX_OUT_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic hold_i,

    // Lead core inputs
    input logic                lead_fetch_ready_i,
    input rsp_t                lead_fetch_rsp_i,
    input logic                lead_data_ready_i,
    input rsp_t                lead_data_rsp_i,
    input logic [   IRQ_W-1:0] irq_i,
    input logic [AUX_IN_W-1:0] aux_i,
    input logic                restart_i,

    // Lead core outputs
    input fetch_req_t                 lead_fetch_i,
    input data_req_t                  lead_data_i,
    input retire_t                    lead_retire_i,
    input logic       [AUX_OUT_W-1:0] lead_aux_out_i,

    // Trail core inputs
    output logic                trail_fetch_ready_o,
    output rsp_t                trail_fetch_rsp_o,
    output logic                trail_data_ready_o,
    output rsp_t                trail_data_rsp_o,
    output logic [   IRQ_W-1:0] trail_irq_o,
    output logic [AUX_IN_W-1:0] trail_aux_in_o,
    output logic                trail_restart_o,

    // Lead core outputs for the comparators
    output fetch_req_t                 lead_fetch_delayed_o,
    output data_req_t                  lead_data_delayed_o,
    output retire_t                    lead_retire_delayed_o,
    output logic       [AUX_OUT_W-1:0] lead_aux_out_delayed_o
);

  `TKS_STATIC_ASSERT(g_skew_range, SKEW >= 1 && SKEW <= SkewMax, "SKEW out of range")

  // ==========================================================================
  // Line contents
  // ==========================================================================

  // Emptied at a flush
  typedef struct packed {
    logic fetch_ready;
    logic fetch_rsp_valid;
    logic data_ready;
    logic data_rsp_valid;
    logic restart;
    logic fetch_valid;
    logic data_valid;
    logic retire_valid;
  } control_t;

  // Level signals, reset but kept at a flush
  typedef struct packed {
    logic [IRQ_W-1:0]     irq;
    logic [AUX_IN_W-1:0]  aux_in;
    logic [AUX_OUT_W-1:0] aux_out;
  } level_t;

  // Only read while the matching valid is high
  typedef struct packed {
    logic                      fetch_rsp_error;
    logic [DataW-1:0]          fetch_rsp_data;
    logic                      data_rsp_error;
    logic [DataW-1:0]          data_rsp_data;
    logic [FetchPayloadW-1:0]  fetch;
    logic [DataPayloadW-1:0]   data;
    logic [RetirePayloadW-1:0] retire;
  } payload_t;

  control_t control_in;
  level_t   level_in;
  payload_t payload_in;

  always_comb begin
    control_in.fetch_ready     = lead_fetch_ready_i;
    control_in.fetch_rsp_valid = lead_fetch_rsp_i.valid;
    control_in.data_ready      = lead_data_ready_i;
    control_in.data_rsp_valid  = lead_data_rsp_i.valid;
    control_in.restart         = restart_i;
    control_in.fetch_valid     = lead_fetch_i.valid;
    control_in.data_valid      = lead_data_i.valid;
    control_in.retire_valid    = lead_retire_i.valid;

    level_in.irq               = irq_i;
    level_in.aux_in            = aux_i;
    level_in.aux_out           = lead_aux_out_i;

    payload_in.fetch_rsp_error = lead_fetch_rsp_i.error;
    payload_in.fetch_rsp_data  = lead_fetch_rsp_i.data;
    payload_in.data_rsp_error  = lead_data_rsp_i.error;
    payload_in.data_rsp_data   = lead_data_rsp_i.data;
    payload_in.fetch           = lead_fetch_i[FetchPayloadW-1:0];
    payload_in.data            = lead_data_i[DataPayloadW-1:0];
    payload_in.retire          = lead_retire_i[RetirePayloadW-1:0];
  end

  // ==========================================================================
  // Delay lines
  // ==========================================================================

  control_t control_q[SKEW];
  level_t   level_q  [SKEW];
  payload_t payload_q[SKEW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < SKEW; stage++) begin
        control_q[stage] <= '0;
      end
    end else if (clear_i) begin
      for (int unsigned stage = 0; stage < SKEW; stage++) begin
        control_q[stage] <= '0;
      end
    end else begin
      control_q[0] <= control_in;
      for (int unsigned stage = 1; stage < SKEW; stage++) begin
        control_q[stage] <= control_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < SKEW; stage++) begin
        level_q[stage] <= '0;
      end
    end else begin
      level_q[0] <= level_in;
      for (int unsigned stage = 1; stage < SKEW; stage++) begin
        level_q[stage] <= level_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    payload_q[0] <= payload_in;
    for (int unsigned stage = 1; stage < SKEW; stage++) begin
      payload_q[stage] <= payload_q[stage-1];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  control_t control_out;
  level_t   level_out;
  payload_t payload_out;

  assign control_out = control_q[SKEW-1];
  assign level_out = level_q[SKEW-1];
  assign payload_out = payload_q[SKEW-1];

  assign trail_fetch_ready_o = control_out.fetch_ready && !hold_i;
  assign trail_data_ready_o = control_out.data_ready && !hold_i;

  always_comb begin
    trail_fetch_rsp_o.valid = control_out.fetch_rsp_valid;
    trail_fetch_rsp_o.error = payload_out.fetch_rsp_error;
    trail_fetch_rsp_o.data  = payload_out.fetch_rsp_data;
    trail_data_rsp_o.valid  = control_out.data_rsp_valid;
    trail_data_rsp_o.error  = payload_out.data_rsp_error;
    trail_data_rsp_o.data   = payload_out.data_rsp_data;
  end

  assign trail_irq_o            = level_out.irq;
  assign trail_aux_in_o         = level_out.aux_in;
  assign trail_restart_o        = control_out.restart;

  assign lead_fetch_delayed_o   = {control_out.fetch_valid, payload_out.fetch};
  assign lead_data_delayed_o    = {control_out.data_valid, payload_out.data};
  assign lead_retire_delayed_o  = {control_out.retire_valid, payload_out.retire};
  assign lead_aux_out_delayed_o = level_out.aux_out;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Cycles since reset or the last clear, saturating at SKEW
  localparam int unsigned FillW = $clog2(SKEW + 1);

  logic [FillW-1:0] fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (clear_i) begin
      fill_q <= '0;
    end else if (fill_q != FillW'(SKEW)) begin
      fill_q <= fill_q + FillW'(1);
    end
  end

  // The level lines are not emptied by a clear, so they keep their own count
  logic [FillW-1:0] level_fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_fill_q <= '0;
    end else if (level_fill_q != FillW'(SKEW)) begin
      level_fill_q <= level_fill_q + FillW'(1);
    end
  end

  logic line_full;
  logic level_full;

  assign line_full  = fill_q == FillW'(SKEW);
  assign level_full = level_fill_q == FillW'(SKEW);

  `TKS_ASSERT_KNOWN(a_control_known, clk_i, rst_ni, control_out)
  `TKS_ASSERT(a_control_exact, clk_i, rst_ni, line_full |-> control_out == $past(control_in, SKEW))
  `TKS_ASSERT(a_level_exact, clk_i, rst_ni, level_full |-> level_out == $past(level_in, SKEW))
  `TKS_ASSERT(a_level_reset, clk_i, rst_ni, !level_full |-> level_out == '0)
  `TKS_ASSERT(a_cleared_empty, clk_i, rst_ni, !line_full |-> control_out == '0)
  `TKS_ASSERT(a_fetch_exact, clk_i, rst_ni, control_out.fetch_valid |-> payload_out.fetch == $past
                                            (payload_in.fetch, SKEW))
  `TKS_ASSERT(a_data_exact, clk_i, rst_ni, control_out.data_valid |-> payload_out.data == $past
                                           (payload_in.data, SKEW))
  `TKS_ASSERT(a_retire_exact, clk_i, rst_ni,
              control_out.retire_valid |-> payload_out.retire == $past(payload_in.retire, SKEW))
  `TKS_ASSERT(
      a_fetch_rsp_exact, clk_i, rst_ni,
      control_out.fetch_rsp_valid |-> {payload_out.fetch_rsp_error, payload_out.fetch_rsp_data} == $past
      ({payload_in.fetch_rsp_error, payload_in.fetch_rsp_data}, SKEW))
  `TKS_ASSERT(
      a_data_rsp_exact, clk_i, rst_ni,
      control_out.data_rsp_valid |-> {payload_out.data_rsp_error, payload_out.data_rsp_data} == $past
      ({payload_in.data_rsp_error, payload_in.data_rsp_data}, SKEW))
  `TKS_ASSERT(a_hold_trail_ready, clk_i, rst_ni,
              hold_i |-> !trail_fetch_ready_o && !trail_data_ready_o)
  `TKS_COVER(c_clear_with_restart, clk_i, rst_ni, clear_i && control_q[0].restart)

endmodule
