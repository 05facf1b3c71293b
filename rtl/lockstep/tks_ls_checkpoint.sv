// ============================================================================
// tks_ls_checkpoint.sv : beat staging, shadow state and checkpoint PC
// ============================================================================

`include "tks_assert.svh"

module tks_ls_checkpoint
  import tks_ls_pkg::*;
#(
    parameter int unsigned                    NSTATE      = 64,
    parameter int unsigned                    MAX_BEATS   = 4,
    parameter logic        [NSTATE*DataW-1:0] STATE_RESET = '0,

    localparam int unsigned CoreIndexW = $clog2(NSTATE)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [AddrW-1:0] boot_addr_i,
    input logic             flush_i,

    // Compared retire beats
    input  logic    retire_equal_i,
    input  retire_t retire_i,
    output logic    instruction_done_o,

    // Shadow state load after reset
    input  logic load_i,
    output logic load_done_o,

    // Restore reads
    input  logic                      read_i,
    input  logic     [CoreIndexW-1:0] read_index_i,
    output restore_t                  restore_o,
    output logic                      restore_corrected_o,
    output logic                      restore_double_o,

    // Checkpoint PC
    output logic [AddrW-1:0] checkpoint_pc_o,
    output logic             checkpoint_pc_single_o,
    output logic             checkpoint_pc_double_o,

    output logic idle_o,
    output logic fatal_checkpoint_o
);

  `TKS_STATIC_ASSERT(g_nstate_range, NSTATE == 32 || NSTATE == 64, "NSTATE must be 32 or 64")
  `TKS_STATIC_ASSERT(g_beats_range, MAX_BEATS >= 1 && MAX_BEATS <= MaxBeatsMax,
                     "MAX_BEATS out of range")

  localparam int unsigned SlotW = MAX_BEATS > 1 ? $clog2(MAX_BEATS) : 1;

  typedef struct packed {
    logic                  parity;
    logic [CoreIndexW-1:0] index;
    logic [CodeW-1:0]      code;
  } staged_t;

  function automatic logic [SlotW-1:0] next_slot(logic [SlotW-1:0] slot);
    return slot == SlotW'(MAX_BEATS - 1) ? '0 : slot + SlotW'(1);
  endfunction

  // ==========================================================================
  // Staging of compared beats
  // ==========================================================================

  // Only beats that write a state entry are staged. The staging is a ring in
  // program order: committed entries (whose instruction's last beat compared
  // equal) run from head_q to commit_q, the open instruction from commit_q to
  // tail_q. A committed head is written to the shadow state in every cycle,
  // so the open instruction never holds more than MAX_BEATS - 1 entries when
  // its next beat arrives, and MAX_BEATS entries sustain one beat per cycle.
  // staging_valid and staging_committed keep their test access names.
  staged_t                 staging_q         [MAX_BEATS];
  logic    [MAX_BEATS-1:0] staging_valid;
  logic    [MAX_BEATS-1:0] staging_committed;
  logic    [    SlotW-1:0] head_q;
  logic    [    SlotW-1:0] commit_q;
  logic    [    SlotW-1:0] tail_q;

  logic    [MAX_BEATS-1:0] valid_d;
  logic    [MAX_BEATS-1:0] committed_d;
  logic    [    SlotW-1:0] head_d;
  logic    [    SlotW-1:0] commit_d;
  logic    [    SlotW-1:0] tail_d;

  logic                    beat_arrives;
  logic                    beat_writes;
  logic                    beat_last;
  logic                    beat_staged;
  logic                    overflow;
  staged_t                 incoming;

  logic                    drain;
  staged_t                 outgoing;
  logic                    index_error;

  // A flush wins over a beat in the same cycle, so nothing is committed
  assign beat_arrives = retire_equal_i && retire_i.valid && !flush_i;
  assign beat_writes  = beat_arrives && retire_i.we;
  assign beat_last    = beat_arrives && retire_i.last;

  // Encode before staging
  always_comb begin
    incoming.code   = secded_encode(retire_i.data);
    incoming.index  = retire_i.index[CoreIndexW-1:0];
    incoming.parity = ^retire_i.index[CoreIndexW-1:0];
  end

  // Head write to the shadow state
  assign drain       = staging_committed[head_q];
  assign outgoing    = staging_q[head_q];
  assign index_error = drain && (^{outgoing.parity, outgoing.index});

  // A full ring frees its head slot in the cycle it drains, so a beat that
  // finds the ring full with nothing to drain breaks the MAX_BEATS rule of
  // the core contract. Its write cannot be kept, so it is fatal.
  assign overflow    = beat_writes && staging_valid[tail_q] && !drain;
  assign beat_staged = beat_writes && !overflow;

  always_comb begin
    valid_d     = staging_valid;
    committed_d = staging_committed;
    head_d      = head_q;
    commit_d    = commit_q;
    tail_d      = tail_q;

    if (drain) begin
      valid_d[head_q]     = 1'b0;
      committed_d[head_q] = 1'b0;
      head_d              = next_slot(head_q);
    end

    if (beat_staged) begin
      valid_d[tail_q] = 1'b1;
      tail_d          = next_slot(tail_q);
    end

    if (beat_last) begin
      committed_d = valid_d;
      commit_d    = tail_d;
    end

    // Drop the open instruction
    if (flush_i) begin
      valid_d = valid_d & committed_d;
      tail_d  = commit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_valid     <= '0;
      staging_committed <= '0;
      head_q            <= '0;
      commit_q          <= '0;
      tail_q            <= '0;
    end else begin
      staging_valid     <= valid_d;
      staging_committed <= committed_d;
      head_q            <= head_d;
      commit_q          <= commit_d;
      tail_q            <= tail_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_staged) begin
      staging_q[tail_q] <= incoming;
    end
  end

  // ==========================================================================
  // Shadow state load after reset
  // ==========================================================================

  logic [CoreIndexW-1:0] load_index_q;
  logic                  load_done_q;
  logic                  load_write;
  logic [     DataW-1:0] reset_value;

  assign load_write  = load_i && !load_done_q;
  assign reset_value = STATE_RESET[load_index_q*DataW+:DataW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_index_q <= '0;
      load_done_q  <= 1'b0;
    end else if (load_write) begin
      load_index_q <= load_index_q + CoreIndexW'(1);
      load_done_q  <= load_index_q == CoreIndexW'(NSTATE - 1);
    end
  end

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  logic                  shadow_we;
  logic [CoreIndexW-1:0] shadow_waddr;
  logic [     CodeW-1:0] shadow_wdata;
  logic [     CodeW-1:0] shadow_rdata;

  // A staged beat whose index fails parity is never written
  always_comb begin
    shadow_we    = load_write || (drain && !index_error);
    shadow_waddr = outgoing.index;
    shadow_wdata = outgoing.code;
    if (load_write) begin
      shadow_waddr = load_index_q;
      shadow_wdata = secded_encode(reset_value);
    end
  end

  tks_ram_1r1w #(
      .DEPTH(NSTATE),
      .WIDTH(CodeW)
  ) u_shadow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (shadow_we),
      .waddr_i(shadow_waddr),
      .wdata_i(shadow_wdata),
      .re_i   (read_i),
      .raddr_i(read_index_i),
      .rdata_o(shadow_rdata)
  );

  // ==========================================================================
  // Restore reads
  // ==========================================================================

  // restore_o follows read_i by two cycles: the RAM read register, then the
  // corrected word registered once more before it reaches the core ports.
  logic                            read_valid_q;
  logic           [CoreIndexW-1:0] read_index_q;
  secded_result_t                  read_decoded;
  restore_t                        restore_q;
  logic                            restore_corrected_q;
  logic                            restore_double_q;

  assign read_decoded = secded_decode(shadow_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q        <= 1'b0;
      read_index_q        <= '0;
      restore_q           <= '0;
      restore_corrected_q <= 1'b0;
      restore_double_q    <= 1'b0;
    end else begin
      read_valid_q        <= read_i;
      read_index_q        <= read_index_i;
      // A word with a double error is not delivered
      restore_q.valid     <= read_valid_q && !read_decoded.double_error;
      restore_q.index     <= IndexW'(read_index_q);
      restore_q.data      <= read_decoded.data;
      restore_corrected_q <= read_valid_q && read_decoded.single_error;
      restore_double_q    <= read_valid_q && read_decoded.double_error;
    end
  end

  // ==========================================================================
  // Checkpoint PC
  // ==========================================================================

  // Zero is a valid code word, and START loads the boot address anyway
  logic           [CodeW-1:0] checkpoint_pc_q;
  secded_result_t             pc_decoded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checkpoint_pc_q <= '0;
    end else if (load_i) begin
      checkpoint_pc_q <= secded_encode(boot_addr_i);
    end else if (beat_last) begin
      checkpoint_pc_q <= secded_encode(retire_i.next_pc);
    end
  end

  assign pc_decoded             = secded_decode(checkpoint_pc_q);

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign instruction_done_o     = beat_last;
  assign load_done_o            = load_done_q;

  assign restore_o              = restore_q;
  assign restore_corrected_o    = restore_corrected_q;
  assign restore_double_o       = restore_double_q;

  assign checkpoint_pc_o        = pc_decoded.data;
  assign checkpoint_pc_single_o = pc_decoded.single_error;
  assign checkpoint_pc_double_o = pc_decoded.double_error;

  assign idle_o                 = staging_committed == '0;
  assign fatal_checkpoint_o     = index_error || overflow;

  // Fields not kept in the checkpoint
  logic unused_retire;
  assign unused_retire = ^retire_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_committed_is_valid, clk_i, rst_ni, (staging_committed & ~staging_valid) == '0)
  `TKS_ASSERT(a_head_occupied, clk_i, rst_ni, (staging_valid != '0) |-> staging_valid[head_q])
  `TKS_ASSERT(a_tail_free, clk_i, rst_ni,
              (staging_valid != {MAX_BEATS{1'b1}}) |-> !staging_valid[tail_q])
  `TKS_ASSERT(a_committed_from_head, clk_i, rst_ni,
              (staging_committed != '0) |-> staging_committed[head_q])
  `TKS_ASSERT(a_flush_drops_open, clk_i, rst_ni, flush_i |=> staging_valid == staging_committed)
  `TKS_ASSERT(a_load_alone, clk_i, rst_ni, !(load_write && drain))
  `TKS_ASSERT(a_no_beat_in_load, clk_i, rst_ni, !(load_i && beat_arrives))
  `TKS_ASSERT(a_restore_no_write, clk_i, rst_ni, !(read_i && shadow_we))
  `TKS_ASSERT(a_restore_after_drain, clk_i, rst_ni, read_i |-> idle_o)
  `TKS_ASSERT(a_restore_latency, clk_i, rst_ni,
              read_i |-> ##2 (restore_o.valid || restore_double_o))
  `TKS_ASSERT(a_restore_order, clk_i, rst_ni, read_i |-> ##2 (restore_o.index == IndexW'($past
                                              (read_index_i, 2))))
  `TKS_ASSERT(a_load_done_stays, clk_i, rst_ni, load_done_o |=> load_done_o)
  `TKS_ASSERT_KNOWN(a_restore_valid_known, clk_i, rst_ni, restore_o.valid)
  `TKS_ASSERT_KNOWN(a_flags_known, clk_i, rst_ni, {restore_corrected_o, restore_double_o, idle_o,
                                                   fatal_checkpoint_o})
  `TKS_ASSERT_KNOWN(a_instruction_done_known, clk_i, rst_ni, instruction_done_o)
  `TKS_COVER(c_full_drain_and_arrive, clk_i, rst_ni,
             staging_valid == {MAX_BEATS{1'b1}} && drain && beat_staged)
  `TKS_COVER(c_flush_with_open, clk_i, rst_ni, flush_i && (staging_valid != staging_committed))
  `TKS_COVER(c_restore_corrected, clk_i, rst_ni, restore_corrected_o)

endmodule
