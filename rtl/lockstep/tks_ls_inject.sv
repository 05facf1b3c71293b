// ============================================================================
// tks_ls_inject.sv : one-shot fault injection at the checker input
// ============================================================================

`include "tks_assert.svh"

module tks_ls_inject
  import tks_ls_pkg::*;
#(
    parameter int unsigned AUX_OUT_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flag_i,

    // Selection from the register file
    input  logic    inject_write_i,
    input  logic    inject_cancel_i,
    input  inject_t inject_cfg_i,
    output logic    inject_pending_o,

    // Core outputs as presented
    input fetch_req_t                 lead_fetch_i,
    input logic                       lead_fetch_ready_i,
    input data_req_t                  lead_data_i,
    input logic                       lead_data_ready_i,
    input retire_t                    lead_retire_i,
    input logic       [AUX_OUT_W-1:0] lead_aux_out_i,
    input fetch_req_t                 trail_fetch_i,
    input logic                       trail_fetch_ready_i,
    input data_req_t                  trail_data_i,
    input logic                       trail_data_ready_i,
    input retire_t                    trail_retire_i,
    input logic       [AUX_OUT_W-1:0] trail_aux_out_i,

    // Core outputs with the fault applied
    output fetch_req_t                 lead_fetch_o,
    output data_req_t                  lead_data_o,
    output retire_t                    lead_retire_o,
    output logic       [AUX_OUT_W-1:0] lead_aux_out_o,
    output fetch_req_t                 trail_fetch_o,
    output data_req_t                  trail_data_o,
    output retire_t                    trail_retire_o,
    output logic       [AUX_OUT_W-1:0] trail_aux_out_o
);

  `TKS_STATIC_ASSERT(g_aux_range, AUX_OUT_W >= 1 && AUX_OUT_W <= SideWMax, "AUX_OUT_W out of range")

  localparam int unsigned NumCores = 2;
  localparam int unsigned CoreLead = 0;
  localparam int unsigned CoreTrail = 1;

  // ==========================================================================
  // Core outputs by core
  // ==========================================================================

  fetch_req_t                 fetch_in   [NumCores];
  data_req_t                  data_in    [NumCores];
  retire_t                    retire_in  [NumCores];
  logic       [AUX_OUT_W-1:0] aux_in     [NumCores];
  logic                       fetch_ready[NumCores];
  logic                       data_ready [NumCores];

  assign fetch_in[CoreLead]     = lead_fetch_i;
  assign fetch_in[CoreTrail]    = trail_fetch_i;
  assign data_in[CoreLead]      = lead_data_i;
  assign data_in[CoreTrail]     = trail_data_i;
  assign retire_in[CoreLead]    = lead_retire_i;
  assign retire_in[CoreTrail]   = trail_retire_i;
  assign aux_in[CoreLead]       = lead_aux_out_i;
  assign aux_in[CoreTrail]      = trail_aux_out_i;
  assign fetch_ready[CoreLead]  = lead_fetch_ready_i;
  assign fetch_ready[CoreTrail] = trail_fetch_ready_i;
  assign data_ready[CoreLead]   = lead_data_ready_i;
  assign data_ready[CoreTrail]  = trail_data_ready_i;

  // ==========================================================================
  // Selection state
  // ==========================================================================

  // An armed selection waits for its beat. A fetch or data request that was
  // not taken in its first cycle moves to the active copy, which keeps the
  // flip until the request is taken or withdrawn at a flush, while the armed
  // copy is free for a new write.
  logic armed_q;
  logic armed_d;
  inject_t armed_cfg_q;
  inject_t armed_cfg_d;
  logic active_q;
  logic active_d;
  inject_t active_cfg_q;
  inject_t active_cfg_d;

  // A flip starts only on the first cycle of a request, so a waiting request
  // keeps a stable payload.
  logic [NumCores-1:0] fetch_waiting_q;
  logic [NumCores-1:0] data_waiting_q;

  // No beat starts from the cycle after a flag until the trail core is back
  // in RUN, so the selection survives the rollback. The flag is kept off the
  // core output paths, so a beat in the flag cycle itself is still flipped,
  // but it leaves the selection armed because the rollback discards it.
  logic live_q;

  logic armed_live;

  assign armed_live = armed_q && live_q && !active_q;

  function automatic logic selects(logic cfg_core, group_e cfg_group, logic core, group_e group);
    return (cfg_core == core) && (cfg_group == group);
  endfunction

  // ==========================================================================
  // Flips
  // ==========================================================================

  logic [NumCores-1:0] fetch_start;
  logic [NumCores-1:0] data_start;
  logic [NumCores-1:0] retire_start;
  logic [NumCores-1:0] aux_start;
  logic [NumCores-1:0] fetch_active;
  logic [NumCores-1:0] data_active;

  logic [BitIndexW-1:0] flip_index;
  logic [RetirePayloadW-1:0] flip_mask;

  assign flip_index = active_q ? active_cfg_q.bit_index : armed_cfg_q.bit_index;
  assign flip_mask  = RetirePayloadW'(1) << flip_index;

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      fetch_active[core] = active_q &&
          selects(active_cfg_q.core, active_cfg_q.group, 1'(core), GroupFetch);
      data_active[core] = active_q &&
          selects(active_cfg_q.core, active_cfg_q.group, 1'(core), GroupData);
      fetch_start[core] = armed_live &&
          selects(armed_cfg_q.core, armed_cfg_q.group, 1'(core), GroupFetch) &&
          fetch_in[core].valid && !fetch_waiting_q[core];
      data_start[core] = armed_live &&
          selects(armed_cfg_q.core, armed_cfg_q.group, 1'(core), GroupData) &&
          data_in[core].valid && !data_waiting_q[core];
      retire_start[core] = armed_live && selects(armed_cfg_q.core, armed_cfg_q.group, 1'(core),
                                                 GroupRetire) && retire_in[core].valid;
      aux_start[core] = armed_live &&
          selects(armed_cfg_q.core, armed_cfg_q.group, 1'(core), GroupAux);
    end
  end

  fetch_req_t                 fetch_out [NumCores];
  data_req_t                  data_out  [NumCores];
  retire_t                    retire_out[NumCores];
  logic       [AUX_OUT_W-1:0] aux_out   [NumCores];

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      logic fetch_flip;
      logic data_flip;

      fetch_flip = fetch_start[core] || (fetch_active[core] && fetch_in[core].valid);
      data_flip = data_start[core] || (data_active[core] && data_in[core].valid);

      fetch_out[core] = fetch_in[core];
      fetch_out[core].addr = fetch_in[core].addr ^
          (flip_mask[FetchPayloadW-1:0] & {FetchPayloadW{fetch_flip}});

      data_out[core] = data_in[core] ^
          {1'b0, flip_mask[DataPayloadW-1:0] & {DataPayloadW{data_flip}}};

      retire_out[core] = retire_in[core] ^ {1'b0, flip_mask & {RetirePayloadW{retire_start[core]}}};

      aux_out[core] = aux_in[core] ^ (flip_mask[AUX_OUT_W-1:0] & {AUX_OUT_W{aux_start[core]}});
    end
  end

  assign lead_fetch_o     = fetch_out[CoreLead];
  assign lead_data_o      = data_out[CoreLead];
  assign lead_retire_o    = retire_out[CoreLead];
  assign lead_aux_out_o   = aux_out[CoreLead];
  assign trail_fetch_o    = fetch_out[CoreTrail];
  assign trail_data_o     = data_out[CoreTrail];
  assign trail_retire_o   = retire_out[CoreTrail];
  assign trail_aux_out_o  = aux_out[CoreTrail];

  assign inject_pending_o = armed_q || active_q;

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic started;
  logic start_waits;
  logic active_ends;

  always_comb begin
    started     = 1'b0;
    start_waits = 1'b0;
    active_ends = 1'b0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      started = started || fetch_start[core] || data_start[core] || retire_start[core] ||
          aux_start[core];
      start_waits = start_waits || (fetch_start[core] && !fetch_ready[core]) ||
          (data_start[core] && !data_ready[core]);
      active_ends = active_ends ||
          (fetch_active[core] && (!fetch_in[core].valid || fetch_ready[core])) ||
          (data_active[core] && (!data_in[core].valid || data_ready[core]));
    end
  end

  always_comb begin
    armed_d      = armed_q;
    armed_cfg_d  = armed_cfg_q;
    active_d     = active_q;
    active_cfg_d = active_cfg_q;

    if (active_ends) begin
      active_d = 1'b0;
    end
    if (start_waits) begin
      active_d     = 1'b1;
      active_cfg_d = armed_cfg_q;
    end

    if (inject_write_i) begin
      armed_d     = 1'b1;
      armed_cfg_d = inject_cfg_i;
    end else if (inject_cancel_i || (started && !flag_i)) begin
      armed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q         <= 1'b0;
      armed_cfg_q     <= '0;
      active_q        <= 1'b0;
      active_cfg_q    <= '0;
      fetch_waiting_q <= '0;
      data_waiting_q  <= '0;
      live_q          <= 1'b0;
    end else begin
      armed_q      <= armed_d;
      armed_cfg_q  <= armed_cfg_d;
      active_q     <= active_d;
      active_cfg_q <= active_cfg_d;
      for (int unsigned core = 0; core < NumCores; core++) begin
        fetch_waiting_q[core] <= fetch_in[core].valid && !fetch_ready[core];
        data_waiting_q[core]  <= data_in[core].valid && !data_ready[core];
      end
      live_q <= !flag_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NumCores-1:0] flipped;

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      flipped[core] = (fetch_out[core] != fetch_in[core]) || (data_out[core] != data_in[core]) ||
          (retire_out[core] != retire_in[core]) || (aux_out[core] != aux_in[core]);
    end
  end

  `TKS_ASSERT_KNOWN(a_pending_known, clk_i, rst_ni, inject_pending_o)
  `TKS_ASSERT(a_idle_transparent, clk_i, rst_ni, !armed_q && !active_q |-> flipped == '0)
  `TKS_ASSERT(a_one_stream, clk_i, rst_ni, $onehot0(flipped))
  `TKS_ASSERT(a_one_start, clk_i, rst_ni, $onehot0(
                                              {fetch_start, data_start, retire_start, aux_start}))
  `TKS_ASSERT(a_active_waits, clk_i, rst_ni,
              active_q |-> fetch_waiting_q != '0 || data_waiting_q != '0)
  `TKS_ASSERT(a_lead_fetch_stable, clk_i, rst_ni, $past(lead_fetch_i.valid && !lead_fetch_ready_i)
                                                  && $stable(lead_fetch_i) |-> $stable(lead_fetch_o
                                                                                          ))
  `TKS_ASSERT(a_lead_data_stable, clk_i, rst_ni, $past(lead_data_i.valid && !lead_data_ready_i)
                                                 && $stable(lead_data_i) |-> $stable(lead_data_o))
  `TKS_ASSERT(a_trail_fetch_stable, clk_i, rst_ni,
              $past(trail_fetch_i.valid && !trail_fetch_ready_i) && $stable(trail_fetch_i)
              |-> $stable(trail_fetch_o))
  `TKS_ASSERT(a_trail_data_stable, clk_i, rst_ni, $past(trail_data_i.valid && !trail_data_ready_i)
                                                  && $stable(trail_data_i) |-> $stable(trail_data_o
                                                                                          ))
  `TKS_COVER(c_request_flip_waits, clk_i, rst_ni, start_waits)
  `TKS_COVER(c_write_while_active, clk_i, rst_ni, inject_write_i && active_q)

endmodule
