// ============================================================================
// tks_ls_dport.sv : lockstep data port, stage, queue and responses
// ============================================================================

`include "tks_assert.svh"

module tks_ls_dport
  import tks_ls_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH     = 12,
    parameter int unsigned MAX_OUTSTANDING = 4,
    parameter int unsigned MEM_WINDOWS     = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic hold_i,
    input logic flag_i,
    input logic flush_i,

    input mem_window_t [MEM_WINDOWS-1:0] mem_windows_i,

    // Lead core
    input  data_req_t lead_data_i,
    output logic      lead_data_ready_o,
    output rsp_t      lead_data_rsp_o,

    // Compare results
    input logic    data_equal_i,
    input logic    retire_equal_i,
    input retire_t retire_i,

    // System data master
    output logic             sys_data_req_valid_o,
    input  logic             sys_data_req_ready_i,
    output logic [AddrW-1:0] sys_data_req_addr_o,
    output logic             sys_data_req_write_o,
    output logic [  BeW-1:0] sys_data_req_be_o,
    output logic [DataW-1:0] sys_data_req_wdata_o,
    input  logic             sys_data_rsp_valid_i,
    input  logic [DataW-1:0] sys_data_rsp_rdata_i,
    input  logic             sys_data_rsp_error_i,

    output logic             idle_o,
    output logic             stray_o,
    output logic             parity_error_o,
    output logic             fatal_queue_o,
    output logic             fatal_device_read_o,
    output logic             bus_error_o,
    output logic [AddrW-1:0] bus_error_addr_o
);

  `TKS_STATIC_ASSERT(g_queue_range, QUEUE_DEPTH >= 4 && QUEUE_DEPTH <= QueueDepthMax,
                     "QUEUE_DEPTH out of range")
  `TKS_STATIC_ASSERT(g_outstanding_range,
                     MAX_OUTSTANDING >= 1 && MAX_OUTSTANDING <= MaxOutstandingMax,
                     "MAX_OUTSTANDING out of range")
  `TKS_STATIC_ASSERT(g_windows_range, MEM_WINDOWS >= 1 && MEM_WINDOWS <= MemWindowsMax,
                     "MEM_WINDOWS out of range")

  // ==========================================================================
  // Sizes and entries
  // ==========================================================================

  localparam int unsigned StageDepth = 2;
  localparam int unsigned OrderDepth = QUEUE_DEPTH + MAX_OUTSTANDING;
  localparam int unsigned OutstandingW = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned OrderW = $clog2(OrderDepth + 1);

  // Requests are numbered from the last flush. The number must not wrap
  // within the requests that are taken and not yet retired, which the core
  // contract bounds by the stage, the queue, the reads in flight and the
  // compare delay. The stage stops taking requests at LinkLimit.
  localparam int unsigned SeqW = $clog2(QUEUE_DEPTH + MAX_OUTSTANDING + SkewMax + 8) + 1;
  localparam int unsigned LinkLimit = 2 ** (SeqW - 1) - 2;

  typedef logic [SeqW-1:0] seq_t;

  typedef struct packed {
    logic             parity;
    seq_t             seq;
    logic             memory;
    logic             write;
    logic [BeW-1:0]   be;
    logic [DataW-1:0] wdata;
    logic [AddrW-1:0] addr;
  } entry_t;

  typedef struct packed {
    logic             write;
    logic [BeW-1:0]   be;
    logic [DataW-1:0] wdata;
    logic [AddrW-1:0] addr;
  } payload_t;

  typedef struct packed {
    logic             parity;
    logic             error;
    logic [DataW-1:0] data;
  } response_t;

  typedef struct packed {
    logic             write;
    logic             drop;
    logic [AddrW-1:0] addr;
  } issued_t;

  typedef enum logic [1:0] {
    SourceNone,
    SourceQueue,
    SourceStage
  } source_e;

  // A number lies behind a count when the count has moved past it
  function automatic logic passed(seq_t count, seq_t seq);
    seq_t distance;
    distance = count - seq - 1'b1;
    return !distance[SeqW-1];
  endfunction

  // The same, once this cycle's pulse is counted
  function automatic logic passed_next(seq_t count, logic pulse, seq_t seq);
    return passed(count, seq) || (pulse && seq == count);
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  entry_t                          stage_q         [     StageDepth];
  logic      [     StageDepth-1:0] stage_valid;
  entry_t                          queue_q         [    QUEUE_DEPTH];
  logic      [    QUEUE_DEPTH-1:0] queue_valid;
  logic      [    QUEUE_DEPTH-1:0] queue_committed;
  response_t                       rbuf_q          [MAX_OUTSTANDING];
  logic      [MAX_OUTSTANDING-1:0] rbuf_valid;
  issued_t                         issued_q        [MAX_OUTSTANDING];
  logic      [   OutstandingW-1:0] issued_count_q;
  logic      [   OutstandingW-1:0] rbuf_count_q;
  logic      [     OrderDepth-1:0] order_write_q;
  logic      [         OrderW-1:0] order_count_q;

  logic                            ready_q;
  seq_t                            request_seq_q;
  seq_t                            equal_count_q;
  seq_t                            retire_count_q;
  logic                            present_q;
  logic                            present_queue_q;
  logic                            orphan_q;
  logic                            exposed_q;
  seq_t                            exposed_seq_q;
  logic                            rollback_bad_q;
  logic                            fatal_bad_q;

  // ==========================================================================
  // Compare results
  // ==========================================================================

  logic                            equal_pulse;
  logic                            retire_pulse;
  logic                            take;

  assign equal_pulse  = data_equal_i && !flag_i;
  assign retire_pulse = retire_equal_i && retire_i.last && retire_i.access && !flag_i;

  // ==========================================================================
  // Request stage
  // ==========================================================================

  logic   memory_hit;
  entry_t stage_in;
  logic   stage_bad;

  always_comb begin
    memory_hit = 1'b0;
    for (int unsigned w = 0; w < MEM_WINDOWS; w++) begin
      if (mem_windows_i[w].enable
          && ((lead_data_i.addr[AddrW-1:2] ^ mem_windows_i[w].base) & mem_windows_i[w].mask) == '0)
      begin
        memory_hit = 1'b1;
      end
    end
  end

  always_comb begin
    stage_in.addr = lead_data_i.addr;
    stage_in.wdata = lead_data_i.wdata;
    stage_in.be = lead_data_i.be;
    stage_in.write = lead_data_i.write;
    stage_in.memory = memory_hit;
    stage_in.seq = request_seq_q;
    stage_in.parity = ^{lead_data_i.addr, lead_data_i.wdata, lead_data_i.be, lead_data_i.write,
                        memory_hit, request_seq_q};
  end

  assign lead_data_ready_o = ready_q && !hold_i;
  assign take              = lead_data_i.valid && lead_data_ready_o;
  assign stage_bad         = ^stage_q[0];

  // ==========================================================================
  // Queue checks
  // ==========================================================================

  logic [QUEUE_DEPTH-1:0] queue_bad;
  logic [QUEUE_DEPTH-1:0] would_commit;
  logic [QUEUE_DEPTH-1:0] in_checkpoint;
  logic [QUEUE_DEPTH-1:0] hazard;

  // Every occupied entry is checked in every cycle. A write whose retire has
  // compared equal is inside the checkpoint, so an error found on it is
  // fatal even in the cycle the commit would have happened.
  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      queue_bad[i] = queue_valid[i] && ^queue_q[i];
      in_checkpoint[i] = queue_valid[i] && queue_q[i].write &&
          (queue_committed[i] || passed_next(retire_count_q, retire_pulse, queue_q[i].seq));
      would_commit[i] = queue_valid[i] && queue_q[i].write && !queue_committed[i] &&
          passed_next(equal_count_q, equal_pulse, queue_q[i].seq) &&
          passed_next(retire_count_q, retire_pulse, queue_q[i].seq);
      hazard[i] = queue_valid[i] &&
          (!queue_q[i].write || queue_q[i].addr[AddrW-1:2] == stage_q[0].addr[AddrW-1:2]);
    end
  end

  // ==========================================================================
  // System request
  // ==========================================================================

  logic    rbuf_bad;
  logic    head_compared;
  logic    bus_room;
  logic    read_room;
  logic    read_freed;
  logic    [OutstandingW:0] reads_held;
  logic    queue_write_ready;
  logic    queue_read_ready;
  logic    stage_read_ready;
  source_e source;
  entry_t  bus_entry;
  logic    presented_bad;
  payload_t bus_payload;
  payload_t bus_spare_q;
  logic    accept;
  logic    queue_pop;
  logic    stage_read_pop;
  logic    release_read;
  logic    rsp_take;
  logic    rbuf_push;
  logic    deliver_buffer;

  // A response in this cycle frees its slot. Reads also count the data
  // waiting in the response buffer, because posted answers owed ahead can
  // hold it there while more reads are answered.
  assign bus_room = issued_count_q != OutstandingW'(MAX_OUTSTANDING) || rsp_take;
  assign reads_held = {1'b0, issued_count_q} + {1'b0, rbuf_count_q};
  assign read_freed = rsp_take && !rbuf_push || deliver_buffer;
  assign read_room = reads_held < (OutstandingW + 1)'(MAX_OUTSTANDING)
                     || read_freed && reads_held < (OutstandingW + 1)'(MAX_OUTSTANDING + 1)
                     || rsp_take && !rbuf_push && deliver_buffer
                        && reads_held < (OutstandingW + 1)'(MAX_OUTSTANDING + 2);

  // Committed writes also leave during the drain. Device reads wait for
  // their request compare and every older entry, memory reads for older
  // device reads and older writes to their word.
  assign queue_write_ready = queue_valid[0] && queue_q[0].write && queue_committed[0]
                             && !queue_bad[0] && !flush_i && bus_room;
  assign head_compared = passed(equal_count_q, queue_q[0].seq);
  assign queue_read_ready = queue_valid[0] && !queue_q[0].write && head_compared
                            && !queue_bad[0] && !flag_i && read_room;
  assign stage_read_ready  = stage_valid[0] && stage_q[0].memory && !stage_q[0].write
                             && !stage_bad && !(|hazard) && !flag_i && read_room;

  // A presented request keeps the bus until accepted, also across a flush
  always_comb begin
    if (present_q) begin
      source = present_queue_q ? SourceQueue : SourceStage;
    end else if (queue_write_ready || queue_read_ready) begin
      source = SourceQueue;
    end else if (stage_read_ready) begin
      source = SourceStage;
    end else begin
      source = SourceNone;
    end
  end

  // The payload is copied at its first presentation. If the stored request
  // fails its check while the system still waits, the copy stays on the bus,
  // so an upset never changes a presented payload.
  assign bus_entry = (source == SourceQueue) ? queue_q[0] : stage_q[0];
  assign presented_bad = (source == SourceQueue) ? queue_bad[0] : stage_bad;

  always_comb begin
    bus_payload.write = bus_entry.write;
    bus_payload.be    = bus_entry.be;
    bus_payload.wdata = bus_entry.wdata;
    bus_payload.addr  = bus_entry.addr;
    if (present_q && presented_bad) begin
      bus_payload = bus_spare_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (source != SourceNone && !present_q) begin
      bus_spare_q <= bus_payload;
    end
  end

  assign sys_data_req_valid_o = source != SourceNone;
  assign sys_data_req_addr_o  = bus_payload.addr;
  assign sys_data_req_write_o = bus_payload.write;
  assign sys_data_req_be_o    = bus_payload.be;
  assign sys_data_req_wdata_o = bus_payload.wdata;

  assign accept               = sys_data_req_valid_o && sys_data_req_ready_i;
  assign queue_pop            = accept && source == SourceQueue;
  assign stage_read_pop       = accept && source == SourceStage;
  assign release_read         = source == SourceQueue && !present_q && !queue_q[0].write;

  // ==========================================================================
  // Stage and queue update
  // ==========================================================================

  logic                     order_room;
  logic                     stage_to_queue;
  logic                     stage_pop;
  logic                     present_d;
  entry_t                   stage_d           [ StageDepth];
  logic   [ StageDepth-1:0] stage_valid_d;
  entry_t                   queue_d           [QUEUE_DEPTH];
  logic   [QUEUE_DEPTH-1:0] queue_valid_d;
  logic   [QUEUE_DEPTH-1:0] queue_committed_d;
  logic   [QUEUE_DEPTH-1:0] committed_now;
  logic   [QUEUE_DEPTH-1:0] valid_shifted;
  logic   [QUEUE_DEPTH-1:0] kept;
  logic   [QUEUE_DEPTH-1:0] keepable;

  assign order_room = order_count_q != OrderW'(OrderDepth);
  assign stage_to_queue = stage_valid[0] && (stage_q[0].write || !stage_q[0].memory)
                          && !stage_bad && !flag_i && order_room
                          && (!queue_valid[QUEUE_DEPTH-1] || queue_pop);
  assign stage_pop = stage_read_pop || stage_to_queue;
  assign present_d = sys_data_req_valid_o && !sys_data_req_ready_i;

  // Stage, head at entry 0. A flush keeps only a head that is on the bus.
  always_comb begin
    stage_d       = stage_q;
    stage_valid_d = stage_valid;
    if (stage_pop) begin
      stage_d[0]       = stage_q[1];
      stage_valid_d[0] = stage_valid[1];
      stage_valid_d[1] = 1'b0;
    end
    if (take) begin
      if (!stage_valid_d[0]) begin
        stage_d[0]       = stage_in;
        stage_valid_d[0] = 1'b1;
      end else begin
        stage_d[1]       = stage_in;
        stage_valid_d[1] = 1'b1;
      end
    end
    if (flush_i) begin
      stage_valid_d[0] = stage_valid_d[0] && present_d && source == SourceStage;
      stage_valid_d[1] = 1'b0;
    end
  end

  // Queue, head at entry 0, valid bits filled from the bottom
  always_comb begin
    committed_now = would_commit & ~queue_bad;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (queue_pop && i + 1 < QUEUE_DEPTH) begin
        queue_d[i]           = queue_q[i+1];
        valid_shifted[i]     = queue_valid[i+1];
        queue_committed_d[i] = queue_committed[i+1] || committed_now[i+1];
      end else if (queue_pop) begin
        queue_d[i]           = queue_q[i];
        valid_shifted[i]     = 1'b0;
        queue_committed_d[i] = 1'b0;
      end else begin
        queue_d[i]           = queue_q[i];
        valid_shifted[i]     = queue_valid[i];
        queue_committed_d[i] = queue_committed[i] || committed_now[i];
      end
    end

    queue_valid_d = valid_shifted;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (stage_to_queue && !valid_shifted[i] && (i == 0 || valid_shifted[i-1])) begin
        queue_d[i]           = stage_q[0];
        queue_valid_d[i]     = 1'b1;
        queue_committed_d[i] = 1'b0;
      end
    end

    // Committed entries and a head held on the bus survive a flush. They
    // form a prefix, so the first dropped entry ends what is kept. Nothing
    // enters the queue under a flush, and the held head may still leave.
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      keepable[i] = queue_valid[i] && (queue_committed[i] || committed_now[i]
                                       || (i == 0 && present_q && present_queue_q));
    end
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      kept[i] = &(keepable | ~QUEUE_DEPTH'((1 << (i + 1)) - 1));
    end
    if (flush_i) begin
      queue_valid_d = queue_pop ? kept >> 1 : kept;
    end
    queue_committed_d = queue_committed_d & queue_valid_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid     <= '0;
      queue_valid     <= '0;
      queue_committed <= '0;
    end else begin
      stage_valid     <= stage_valid_d;
      queue_valid     <= queue_valid_d;
      queue_committed <= queue_committed_d;
    end
  end

  // Payload registers are not reset, the valid bits guard them
  always_ff @(posedge clk_i) begin
    stage_q <= stage_d;
    queue_q <= queue_d;
  end

  // ==========================================================================
  // Link counters, ready and bus state
  // ==========================================================================

  seq_t request_seq_d;
  seq_t retire_count_d;
  seq_t link_used;
  logic ready_d;

  always_comb begin
    request_seq_d  = flush_i ? '0 : request_seq_q + seq_t'(take);
    retire_count_d = flush_i ? '0 : retire_count_q + seq_t'(retire_pulse);
    link_used      = request_seq_d - retire_count_d;
    ready_d        = !stage_valid_d[1] && link_used < seq_t'(LinkLimit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q         <= 1'b0;
      request_seq_q   <= '0;
      equal_count_q   <= '0;
      retire_count_q  <= '0;
      present_q       <= 1'b0;
      present_queue_q <= 1'b0;
      orphan_q        <= 1'b0;
    end else begin
      ready_q         <= ready_d;
      request_seq_q   <= request_seq_d;
      equal_count_q   <= flush_i ? '0 : equal_count_q + seq_t'(equal_pulse);
      retire_count_q  <= retire_count_d;
      present_q       <= present_d;
      present_queue_q <= source == SourceQueue;
      orphan_q        <= present_d && (orphan_q || flush_i);
    end
  end

  // ==========================================================================
  // Requests awaiting a system response
  // ==========================================================================

  issued_t issued_in;
  issued_t issued_head;

  always_comb begin
    issued_in.write = bus_payload.write;
    issued_in.drop  = orphan_q || flush_i;
    issued_in.addr  = bus_payload.addr;
  end

  assign issued_head = issued_q[0];

  // A response with nothing outstanding (a system that was not reset with
  // the checker) is dropped and reported, so the count cannot wrap.
  assign rsp_take = sys_data_rsp_valid_i && (issued_count_q != '0);
  assign stray_o = sys_data_rsp_valid_i && (issued_count_q == '0);

  issued_t                    issued_d    [MAX_OUTSTANDING];
  logic    [OutstandingW-1:0] issued_slot;

  always_comb begin
    issued_slot = rsp_take ? issued_count_q - 1'b1 : issued_count_q;
    for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
      issued_d[i] = issued_q[i];
      if (rsp_take) begin
        issued_d[i] = (i + 1 < MAX_OUTSTANDING) ? issued_q[(i+1)%MAX_OUTSTANDING] : issued_q[i];
      end
      if (accept && issued_slot == OutstandingW'(i)) begin
        issued_d[i] = issued_in;
      end
      if (flush_i) begin
        issued_d[i].drop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_count_q <= '0;
      for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
        issued_q[i] <= '0;
      end
    end else begin
      issued_count_q <= issued_slot + OutstandingW'(accept);
      issued_q       <= issued_d;
    end
  end

  // ==========================================================================
  // Responses to the lead core
  // ==========================================================================

  logic      read_rsp;
  logic      order_head_valid;
  logic      order_head_write;
  logic      deliver_write;
  logic      deliver_bypass;
  logic      order_pop;
  logic      order_push;
  logic      order_push_write;
  response_t rbuf_in;

  assign read_rsp = rsp_take && !issued_head.write && !issued_head.drop;
  assign order_head_valid = order_count_q != '0;
  assign order_head_write = order_write_q[0];
  assign rbuf_bad = ^rbuf_q[0];

  // One answer per cycle in request order. Posted write answers wait for
  // older reads, and read data waits for older answers in the buffer.
  assign deliver_write = order_head_valid && order_head_write && !flush_i;
  assign deliver_buffer   = order_head_valid && !order_head_write && rbuf_count_q != '0
                            && !rbuf_bad && !flush_i;
  assign deliver_bypass   = order_head_valid && !order_head_write && rbuf_count_q == '0
                            && read_rsp && !flush_i;
  assign order_pop = deliver_write || deliver_buffer || deliver_bypass;
  assign rbuf_push = read_rsp && !deliver_bypass;

  always_comb begin
    lead_data_rsp_o.valid = order_pop;
    lead_data_rsp_o.error = 1'b0;
    lead_data_rsp_o.data  = '0;
    if (deliver_buffer) begin
      lead_data_rsp_o.error = rbuf_q[0].error;
      lead_data_rsp_o.data  = rbuf_q[0].data;
    end else if (deliver_bypass) begin
      lead_data_rsp_o.error = sys_data_rsp_error_i;
      lead_data_rsp_o.data  = sys_data_rsp_rdata_i;
    end
  end

  // Answers are owed from the cycle the request leaves the stage
  assign order_push       = stage_to_queue || (stage_read_pop && !orphan_q);
  assign order_push_write = stage_to_queue && stage_q[0].write;

  always_comb begin
    rbuf_in.error  = sys_data_rsp_error_i;
    rbuf_in.data   = sys_data_rsp_rdata_i;
    rbuf_in.parity = ^{sys_data_rsp_error_i, sys_data_rsp_rdata_i};
  end

  logic      [  OrderDepth-1:0] order_write_d;
  logic      [      OrderW-1:0] order_slot;
  response_t                    rbuf_d        [MAX_OUTSTANDING];
  logic      [OutstandingW-1:0] rbuf_slot;

  always_comb begin
    order_slot    = order_pop ? order_count_q - 1'b1 : order_count_q;
    order_write_d = order_pop ? order_write_q >> 1 : order_write_q;
    for (int unsigned i = 0; i < OrderDepth; i++) begin
      if (order_push && order_slot == OrderW'(i)) begin
        order_write_d[i] = order_push_write;
      end
    end

    rbuf_slot = deliver_buffer ? rbuf_count_q - 1'b1 : rbuf_count_q;
    for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
      rbuf_d[i] = rbuf_q[i];
      if (deliver_buffer) begin
        rbuf_d[i] = (i + 1 < MAX_OUTSTANDING) ? rbuf_q[(i+1)%MAX_OUTSTANDING] : rbuf_q[i];
      end
      if (rbuf_push && rbuf_slot == OutstandingW'(i)) begin
        rbuf_d[i] = rbuf_in;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_count_q <= '0;
      order_write_q <= '0;
      rbuf_count_q  <= '0;
    end else begin
      order_count_q <= flush_i ? '0 : order_slot + OrderW'(order_push);
      order_write_q <= order_write_d;
      rbuf_count_q  <= flush_i ? '0 : rbuf_slot + OutstandingW'(rbuf_push);
    end
  end

  always_ff @(posedge clk_i) begin
    rbuf_q <= rbuf_d;
  end

  always_comb begin
    for (int unsigned i = 0; i < MAX_OUTSTANDING; i++) begin
      rbuf_valid[i] = rbuf_count_q > OutstandingW'(i);
    end
  end

  // A released write cannot report its error to the instruction any more
  assign bus_error_o      = rsp_take && issued_head.write && sys_data_rsp_error_i;
  assign bus_error_addr_o = issued_head.addr;

  // ==========================================================================
  // Device read exposure
  // ==========================================================================

  // From its release until its retire compares equal, a device read cannot
  // be repeated, so a flag in that span is fatal instead of a rollback.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exposed_q     <= 1'b0;
      exposed_seq_q <= '0;
    end else if (flush_i || fatal_device_read_o) begin
      exposed_q <= 1'b0;
    end else if (release_read) begin
      exposed_q     <= 1'b1;
      exposed_seq_q <= queue_q[0].seq;
    end else if (exposed_q && passed_next(retire_count_q, retire_pulse, exposed_seq_q)) begin
      exposed_q <= 1'b0;
    end
  end

  assign fatal_device_read_o = flag_i && exposed_q;

  // ==========================================================================
  // Errors and idle
  // ==========================================================================

  logic rollback_bad;
  logic fatal_bad;

  assign rollback_bad = (stage_valid[0] && stage_bad) || (|(queue_bad & ~in_checkpoint))
                        || (rbuf_valid[0] && rbuf_bad);
  assign fatal_bad = |(queue_bad & in_checkpoint);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_bad_q <= 1'b0;
      fatal_bad_q    <= 1'b0;
    end else begin
      rollback_bad_q <= rollback_bad;
      fatal_bad_q    <= fatal_bad;
    end
  end

  // One pulse for each failing store, not one per cycle
  assign parity_error_o = rollback_bad && !rollback_bad_q;
  assign fatal_queue_o = fatal_bad && !fatal_bad_q;

  assign idle_o = !stage_valid[0] && !(|(queue_valid & queue_committed)) && !present_q
                  && issued_count_q == '0;

  logic unused_inputs;
  assign unused_inputs = ^{retire_i.valid, retire_i.we, retire_i.index, retire_i.next_pc,
                           retire_i.data, rbuf_valid, bus_entry.parity, bus_entry.seq,
                           bus_entry.memory};

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_ready_known, clk_i, rst_ni, lead_data_ready_o)
  `TKS_ASSERT_KNOWN(a_sys_valid_known, clk_i, rst_ni, sys_data_req_valid_o)
  `TKS_ASSERT_KNOWN(a_rsp_valid_known, clk_i, rst_ni, lead_data_rsp_o.valid)
  `TKS_ASSERT_KNOWN(a_idle_known, clk_i, rst_ni, idle_o)
  `TKS_ASSERT_KNOWN(a_errors_known, clk_i, rst_ni, {parity_error_o, fatal_queue_o,
                                                    fatal_device_read_o, bus_error_o, stray_o})

  // Bus rules on the system side

  `TKS_ASSERT(a_sys_never_withdrawn, clk_i, rst_ni,
              sys_data_req_valid_o && !sys_data_req_ready_i |=> sys_data_req_valid_o)
  `TKS_ASSERT(a_sys_payload_stable, clk_i, rst_ni,
              sys_data_req_valid_o && !sys_data_req_ready_i |=> $stable(bus_payload))
  `TKS_ASSERT(a_sys_bound, clk_i, rst_ni, accept |-> bus_room)
  `TKS_ASSERT(a_stray_not_delivered, clk_i, rst_ni,
              stray_o |-> !deliver_bypass && !rbuf_push && !bus_error_o)

  // Ordering
  `TKS_ASSERT(
      a_write_committed, clk_i, rst_ni,
      sys_data_req_valid_o && sys_data_req_write_o |-> source == SourceQueue && queue_committed[0])
  `TKS_ASSERT(a_device_read_compared, clk_i, rst_ni, release_read |-> passed(
                                                     equal_count_q, queue_q[0].seq) && !flag_i)
  `TKS_ASSERT(a_memory_read_no_hazard, clk_i, rst_ni,
              source == SourceStage && !present_q |-> !(|hazard) && !flag_i)
  `TKS_ASSERT(a_retire_after_request, clk_i, rst_ni,
              retire_pulse |-> equal_count_q != retire_count_q || equal_pulse)
  `TKS_ASSERT(a_no_commit_under_flag, clk_i, rst_ni, flag_i |-> committed_now == '0)

  // Queue and buffer invariants
  `TKS_ASSERT(a_queue_no_overflow, clk_i, rst_ni,
              stage_to_queue |-> !queue_valid[QUEUE_DEPTH-1] || queue_pop)
  `TKS_ASSERT(a_queue_filled_in_order, clk_i, rst_ni, ((queue_valid >> 1) & ~queue_valid) == '0)
  `TKS_ASSERT(a_committed_occupied, clk_i, rst_ni, (queue_committed & ~queue_valid) == '0)
  `TKS_ASSERT(a_stage_in_order, clk_i, rst_ni, stage_valid[1] |-> stage_valid[0])
  `TKS_ASSERT(a_stage_no_overflow, clk_i, rst_ni, take |-> !stage_valid[1] || stage_pop)
  `TKS_ASSERT(a_rbuf_no_overflow, clk_i, rst_ni,
              rbuf_push |-> rbuf_count_q != OutstandingW'(MAX_OUTSTANDING) || deliver_buffer)
  `TKS_ASSERT(a_order_no_overflow, clk_i, rst_ni, order_push |-> order_room || order_pop)
  `TKS_ASSERT(a_read_owed, clk_i, rst_ni, read_rsp |-> order_head_valid || flush_i)

`ifndef SYNTHESIS
  // A failing entry ahead of a committed one is fatal, and the prefix rule
  // no longer holds after it
  logic fatal_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_seen_q <= 1'b0;
    end else if (fatal_queue_o) begin
      fatal_seen_q <= 1'b1;
    end
  end
  `TKS_ASSERT(a_committed_prefix, clk_i, rst_ni,
              fatal_seen_q || ((queue_committed >> 1) & ~queue_committed) == '0)

  // Set by a flush until the flag falls, so it covers the drain
  logic drained_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else if (flush_i) begin
      drained_q <= 1'b1;
    end else if (!flag_i) begin
      drained_q <= 1'b0;
    end
  end

  // The drain never stalls on its own. A failing entry is left out for the
  // one cycle before its fatal QUEUE takes effect.
  `TKS_ASSERT(
      a_drain_progress, clk_i, rst_ni,
      drained_q && !flush_i && !idle_o && queue_bad == '0 |-> sys_data_req_valid_o || issued_count_q != '0)
`endif

  // Flush
  `TKS_ASSERT(a_flush_nothing_new, clk_i, rst_ni, flush_i && !present_q |-> !sys_data_req_valid_o)
  `TKS_ASSERT(a_flush_keeps_committed, clk_i, rst_ni,
              flush_i |-> $countones(queue_valid_d & queue_committed_d) == $countones
              (queue_valid & (queue_committed | committed_now))
              - 32'(queue_pop && queue_committed[0]))

  // Core side
  `TKS_ASSERT(a_hold_blocks_ready, clk_i, rst_ni, hold_i |-> !lead_data_ready_o)
  `TKS_ASSERT(a_flush_no_answer, clk_i, rst_ni, flush_i |-> !lead_data_rsp_o.valid)

  `TKS_COVER(c_hazard_wait, clk_i, rst_ni,
             stage_valid[0] && stage_q[0].memory && !stage_q[0].write && (|hazard))
  `TKS_COVER(c_bypass, clk_i, rst_ni, deliver_bypass)
  `TKS_COVER(c_buffer, clk_i, rst_ni, deliver_buffer)
  `TKS_COVER(c_orphan_taken, clk_i, rst_ni, orphan_q && accept)
  `TKS_COVER(c_release, clk_i, rst_ni, release_read)
  `TKS_COVER(c_fatal_device_read, clk_i, rst_ni, fatal_device_read_o)
  `TKS_COVER(c_queue_full, clk_i, rst_ni, queue_valid[QUEUE_DEPTH-1])
  `TKS_COVER(c_bus_error, clk_i, rst_ni, bus_error_o)
  `TKS_COVER(c_stray, clk_i, rst_ni, stray_o)
  `TKS_COVER(c_flush_keeps_committed, clk_i, rst_ni, flush_i && (|queue_committed))

endmodule
