// ============================================================================
// tks_ls_dport_formal.sv : data port commit and ordering proof harness
// ============================================================================

module tks_ls_dport_formal
  import tks_ls_pkg::*;
#(
    parameter int unsigned QueueDepth     = 4,
    parameter int unsigned MaxOutstanding = 2,
    parameter int unsigned MemWindows     = 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         mismatch_i,
    input logic                         advance_i,
    input logic                         fatal_i,
    input mem_window_t [MemWindows-1:0] mem_windows_i,
    input data_req_t                    lead_data_i,
    input logic                         data_equal_i,
    input logic                         retire_equal_i,
    input retire_t                      retire_i,
    input logic                         sys_data_req_ready_i,
    input logic                         sys_data_rsp_valid_i,
    input logic        [     DataW-1:0] sys_data_rsp_rdata_i,
    input logic                         sys_data_rsp_error_i
);

  // Addresses are limited to four words and the write data to two tag bits,
  // because the port moves data without looking at it.
  localparam int unsigned AddrLowW = 4;
  localparam int unsigned NumTags = 2;
  localparam int unsigned StageDepth = 2;
  localparam int unsigned OrderDepth = QueueDepth + MaxOutstanding;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);

  // Request numbers as the port counts them
  localparam int unsigned SeqW = $clog2(QueueDepth + MaxOutstanding + SkewMax + 8) + 1;
  localparam int unsigned LinkLimit = 2 ** (SeqW - 1) - 2;

  typedef logic [SeqW-1:0] seq_t;

  logic             flag;
  logic             flush;
  logic             ready;
  rsp_t             answer;
  logic             sys_valid;
  logic [AddrW-1:0] sys_addr;
  logic             sys_write;
  logic [  BeW-1:0] sys_be;
  logic [DataW-1:0] sys_wdata;
  logic             idle;
  logic             stray;
  logic             parity_error;
  logic             fatal_queue;
  logic             fatal_device_read;
  logic             bus_error;
  logic [AddrW-1:0] bus_error_addr;

  tks_ls_dport #(
      .QUEUE_DEPTH    (QueueDepth),
      .MAX_OUTSTANDING(MaxOutstanding),
      .MEM_WINDOWS    (MemWindows)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .hold_i              (flag),
      .flag_i              (flag),
      .flush_i             (flush),
      .mem_windows_i       (mem_windows_i),
      .lead_data_i         (lead_data_i),
      .lead_data_ready_o   (ready),
      .lead_data_rsp_o     (answer),
      .data_equal_i        (data_equal_i),
      .retire_equal_i      (retire_equal_i),
      .retire_i            (retire_i),
      .sys_data_req_valid_o(sys_valid),
      .sys_data_req_ready_i(sys_data_req_ready_i),
      .sys_data_req_addr_o (sys_addr),
      .sys_data_req_write_o(sys_write),
      .sys_data_req_be_o   (sys_be),
      .sys_data_req_wdata_o(sys_wdata),
      .sys_data_rsp_valid_i(sys_data_rsp_valid_i),
      .sys_data_rsp_rdata_i(sys_data_rsp_rdata_i),
      .sys_data_rsp_error_i(sys_data_rsp_error_i),
      .idle_o              (idle),
      .stray_o             (stray),
      .parity_error_o      (parity_error),
      .fatal_queue_o       (fatal_queue),
      .fatal_device_read_o (fatal_device_read),
      .bus_error_o         (bus_error),
      .bus_error_addr_o    (bus_error_addr)
  );

  // ==========================================================================
  // Recovery steps
  // ==========================================================================

  // RESTORE and RESTART are one step here, and every step may last any
  // number of cycles. DRAIN is left only in a cycle with the port idle.
  typedef enum logic [2:0] {
    EnvStart,
    EnvRun,
    EnvFlush,
    EnvDrain,
    EnvRestart,
    EnvFatal
  } env_step_e;

  logic      init_q = 1'b1;
  env_step_e step_q;
  env_step_e step_d;
  logic      live_q;

  assign flag  = step_q != EnvRun || mismatch_i;
  assign flush = step_q inside {EnvStart, EnvFlush, EnvFatal};

  always_comb begin
    step_d = step_q;
    unique case (step_q)
      EnvStart:   if (advance_i) step_d = EnvRestart;
      EnvRun:     if (flag) step_d = EnvFlush;
      EnvFlush:   step_d = EnvDrain;
      EnvDrain:   if (idle && advance_i) step_d = EnvRestart;
      EnvRestart: if (advance_i) step_d = EnvRun;
      default:    step_d = EnvFatal;
    endcase
    if (fatal_i || fatal_device_read) begin
      step_d = EnvFatal;
    end
  end

  // The link is live from the restart to the next flush
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      step_q <= EnvStart;
      live_q <= 1'b0;
    end else begin
      step_q <= step_d;
      live_q <= (live_q || (step_q == EnvRestart && step_d == EnvRun)) && !flush;
    end
  end

  // ==========================================================================
  // Link counts since the last flush
  // ==========================================================================

  logic                    take;
  logic                    accept;
  logic                    retire_pulse;
  seq_t                    takes_q;
  seq_t                    equals_q;
  seq_t                    retires_q;
  seq_t                    answers_q;
  seq_t                    uncompared;
  seq_t                    unretired;
  seq_t                    unanswered;
  logic [OutstandingW-1:0] outstanding_q;

  assign take         = lead_data_i.valid && ready;
  assign accept       = sys_valid && sys_data_req_ready_i;
  assign retire_pulse = retire_equal_i && retire_i.last && retire_i.access;
  assign uncompared   = takes_q - equals_q;
  assign unretired    = takes_q - retires_q;
  assign unanswered   = takes_q - answers_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      takes_q   <= '0;
      equals_q  <= '0;
      retires_q <= '0;
      answers_q <= '0;
    end else begin
      takes_q   <= takes_q + seq_t'(take);
      equals_q  <= equals_q + seq_t'(data_equal_i);
      retires_q <= retires_q + seq_t'(retire_pulse);
      answers_q <= answers_q + seq_t'(answer.valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(accept) - OutstandingW'(sys_data_rsp_valid_i);
    end
  end

  // ==========================================================================
  // Tagged requests
  // ==========================================================================

  // Write data bit t marks tag t, taken at most once, the second tag after
  // the first. Read data bit 0 marks the system response to the first tag.
  typedef struct packed {
    logic                taken;
    logic                live;
    logic                write;
    logic                memory;
    logic [AddrLowW-1:0] addr;
    logic [BeW-1:0]      be;
    seq_t                seq;
    logic                equal;
    logic                retired;
    logic                answered;
    logic                presented;
    logic                issued;
    logic                dropped;
  } track_t;

  logic                 memory_hit;
  logic                 device_take;
  track_t               take_record;
  track_t               tag_q       [NumTags];
  track_t               tag_d       [NumTags];
  logic   [NumTags-1:0] tag_take;
  logic   [NumTags-1:0] tag_present;
  logic   [NumTags-1:0] tag_accept;
  logic   [NumTags-1:0] tag_equal;
  logic   [NumTags-1:0] tag_retired;
  logic   [NumTags-1:0] tag_device;
  seq_t                 tag_age     [NumTags];

  always_comb begin
    memory_hit = 1'b0;
    for (int unsigned w = 0; w < MemWindows; w++) begin
      if (mem_windows_i[w].enable &&
          ((lead_data_i.addr[AddrW-1:2] ^ mem_windows_i[w].base) & mem_windows_i[w].mask) == '0)
      begin
        memory_hit = 1'b1;
      end
    end
  end

  assign device_take = take && !lead_data_i.write && !memory_hit;

  always_comb begin
    take_record        = '0;
    take_record.taken  = 1'b1;
    take_record.live   = 1'b1;
    take_record.write  = lead_data_i.write;
    take_record.memory = memory_hit;
    take_record.addr   = lead_data_i.addr[AddrLowW-1:0];
    take_record.be     = lead_data_i.be;
    take_record.seq    = takes_q;
  end

  // Compares, answers and bus events of each tag. A flush ends the link,
  // and a request that is neither on the bus nor a committed write is
  // dropped with it.
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_take[t] = take && lead_data_i.wdata[t];
      tag_present[t] = sys_valid && sys_wdata[t];
      tag_accept[t] = accept && sys_wdata[t];
      tag_equal[t] = tag_q[t].equal || (tag_q[t].live && data_equal_i && equals_q == tag_q[t].seq);
      tag_retired[t] = tag_q[t].retired ||
          (tag_q[t].live && retire_pulse && retires_q == tag_q[t].seq);
      tag_device[t] = !tag_q[t].write && !tag_q[t].memory;
      tag_age[t] = takes_q - tag_q[t].seq;

      tag_d[t] = tag_q[t];
      if (tag_take[t]) begin
        tag_d[t] = take_record;
      end else if (tag_q[t].live) begin
        tag_d[t].equal    = tag_equal[t];
        tag_d[t].retired  = tag_retired[t];
        tag_d[t].answered = tag_q[t].answered || (answer.valid && answers_q == tag_q[t].seq);
      end
      if (tag_present[t]) tag_d[t].presented = 1'b1;
      if (tag_accept[t]) tag_d[t].issued = 1'b1;
      if (flush && tag_q[t].live) begin
        tag_d[t].live = 1'b0;
        if (!tag_q[t].issued && !tag_present[t] &&
            !(tag_q[t].write && tag_q[t].equal && tag_q[t].retired)) begin
          tag_d[t].dropped = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (!rst_ni) begin
        tag_q[t] <= '0;
      end else begin
        tag_q[t] <= tag_d[t];
      end
    end
  end

  logic first_commit;
  logic first_answer;

  assign first_commit = tag_q[0].write && tag_equal[0] && tag_retired[0];
  assign first_answer = answer.valid && tag_q[0].live && !tag_q[0].answered && answers_q == tag_q[0].seq;

  // System response to the first tag, counted from its acceptance
  logic [OutstandingW-1:0] first_ahead_q;
  logic                    first_waiting_q;
  logic                    first_error_q;
  logic                    first_responded_q;
  logic                    first_response;

  assign first_response = sys_data_rsp_valid_i && first_waiting_q && first_ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_ahead_q     <= '0;
      first_waiting_q   <= 1'b0;
      first_error_q     <= 1'b0;
      first_responded_q <= 1'b0;
    end else if (tag_accept[0]) begin
      first_ahead_q   <= outstanding_q - OutstandingW'(sys_data_rsp_valid_i);
      first_waiting_q <= 1'b1;
    end else if (first_response) begin
      first_waiting_q   <= 1'b0;
      first_error_q     <= sys_data_rsp_error_i;
      first_responded_q <= 1'b1;
    end else if (sys_data_rsp_valid_i && first_waiting_q) begin
      first_ahead_q <= first_ahead_q - OutstandingW'(1);
    end
  end

  // Device reads of the live link, for the DEVICE_READ span
  logic device_seen_q;
  logic device_before_first_q;
  logic device_after_first_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      device_seen_q         <= 1'b0;
      device_before_first_q <= 1'b0;
      device_after_first_q  <= 1'b0;
    end else begin
      if (device_take) device_seen_q <= 1'b1;
      if (tag_take[0]) device_before_first_q <= device_seen_q;
      if (device_take && !tag_take[0] && tag_q[0].live) device_after_first_q <= 1'b1;
    end
  end

  // Presented request, for the bus hold rule
  logic             held_q;
  logic [AddrW-1:0] held_addr_q;
  logic             held_write_q;
  logic [  BeW-1:0] held_be_q;
  logic [DataW-1:0] held_wdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= sys_valid && !sys_data_req_ready_i;
    end
    held_addr_q  <= sys_addr;
    held_write_q <= sys_write;
    held_be_q    <= sys_be;
    held_wdata_q <= sys_wdata;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    assume (rst_ni == !init_q);

    // Tags and the reduced address and data space
    assume (lead_data_i.addr[AddrW-1:AddrLowW] == '0);
    assume (lead_data_i.wdata[DataW-1:NumTags] == '0);
    if (tag_take[0]) assume (!tag_q[0].taken && !tag_take[1]);
    if (tag_take[1]) assume (tag_q[0].taken && !tag_q[1].taken);

    // Compares count only outside a flag. A request compares after its
    // take, and its instruction retires after the compare and the answer.
    if (data_equal_i) assume (!flag && uncompared != '0);
    if (retire_equal_i) assume (!flag);
    if (retire_pulse) assume (unretired > uncompared && unretired > unanswered);

    // One response per accepted request, at least one cycle later
    if (sys_data_rsp_valid_i) assume (outstanding_q != '0);
    assume (sys_data_rsp_rdata_i == DataW'(first_response));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // A write leaves only after both of its compares, within its link
      if (tag_present[0] && sys_write) assert (first_commit);

      // Once only, never after being dropped, and only for a taken request
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (tag_present[t]) assert (tag_q[t].taken && !tag_q[t].dropped);
        if (tag_accept[t]) assert (!tag_q[t].issued);
      end

      // A committed write is kept until issued
      if (tag_q[0].write && tag_q[0].equal && tag_q[0].retired && !tag_q[0].issued) begin
        assert (!idle);
      end

      // The drain stalls only on the system bus
      if (step_q == EnvDrain && !idle) assert (sys_valid || outstanding_q != '0);

      // Program order, except a memory read passing writes to other words
      if (tag_accept[1] && !tag_q[0].issued && !tag_q[0].dropped) begin
        assert (tag_q[0].write && tag_q[1].memory && !tag_q[1].write &&
                tag_q[0].addr[AddrLowW-1:2] != tag_q[1].addr[AddrLowW-1:2]);
      end

      // Payload as taken
      if (tag_present[0]) begin
        assert (sys_addr == AddrW'(tag_q[0].addr));
        assert (sys_write == tag_q[0].write);
        assert (sys_be == tag_q[0].be);
        assert (sys_wdata == DataW'(1));
      end

      // Device read released after its compare, never under a flag
      if (tag_present[0] && !tag_q[0].presented && tag_device[0]) begin
        assert (tag_q[0].live && tag_equal[0] && !flag);
      end

      // Nothing new on the bus in a flush cycle, and at most
      // MAX_OUTSTANDING requests awaiting a response
      if (sys_valid && !held_q) assert (!flush);
      assert (outstanding_q <= OutstandingW'(MaxOutstanding));
      if (accept) begin
        assert (outstanding_q - OutstandingW'(sys_data_rsp_valid_i) <
                OutstandingW'(MaxOutstanding));
      end

      // A presented request is held with its payload
      if (held_q) begin
        assert (sys_valid);
        assert (sys_addr == held_addr_q && sys_write == held_write_q && sys_be == held_be_q &&
                sys_wdata == held_wdata_q);
      end

      // Answers in request order, none from the flush cycle on
      if (answer.valid) begin
        assert (!flush);
        assert (answers_q != takes_q);
        assert (answer.data == DataW'(first_answer && !tag_q[0].write));
      end
      if (first_answer && tag_q[0].write) assert (!answer.error);
      if (first_answer && !tag_q[0].write) begin
        assert (first_responded_q || first_response);
        assert (answer.error == (first_responded_q ? first_error_q : sys_data_rsp_error_i));
      end

      // Bus errors only for a write's response
      if (first_response) begin
        assert (bus_error == (tag_q[0].write && sys_data_rsp_error_i));
        if (tag_q[0].write) assert (bus_error_addr == AddrW'(tag_q[0].addr));
      end

      // DEVICE_READ span, from the release to the compare of the last beat
      if (step_q == EnvRun && flag && tag_q[0].live && tag_q[0].presented && tag_device[0] &&
          !tag_q[0].retired) begin
        assert (fatal_device_read);
      end
      if (!device_seen_q) assert (!fatal_device_read);
      if (tag_q[0].live && tag_device[0] && !device_before_first_q && !tag_q[0].presented) begin
        assert (!fatal_device_read);
      end
      if (tag_q[0].live && tag_device[0] && !device_after_first_q && tag_q[0].retired) begin
        assert (!fatal_device_read);
      end

      // A commit, a committed write issued in the drain, a memory read
      // passing a queued write, buffered read data, a request held across
      // the flush, a DEVICE_READ end and a new request after a rollback
      cover (tag_accept[0] && sys_write && step_q == EnvRun);
      cover (tag_accept[0] && sys_write && step_q == EnvDrain);
      cover (tag_accept[1] && tag_q[1].memory && !tag_q[1].write && tag_q[0].write &&
             !tag_q[0].issued);
      cover (first_answer && !tag_q[0].write && first_responded_q);
      cover (tag_accept[0] && !tag_q[0].live && !tag_q[0].write);
      cover (fatal_device_read);
      cover (step_q == EnvRun && take && tag_q[0].write && tag_q[0].issued && !tag_q[0].live);
    end
  end

  // ==========================================================================
  // Stored words
  // ==========================================================================

  // Every stored request and response keeps its parity and stays in the
  // reduced address and data space. These checks hold on their own and are
  // proven by tks_ls_dport_store.sby. The other runs turn them into
  // assumptions, which spares their solver the parity trees.
  always_comb begin
    if (rst_ni) begin
      `include "tks_ls_dport_store.svh"
    end
  end

  // ==========================================================================
  // Invariants of the port state
  // ==========================================================================

  // Helper assertions that make the properties above inductive. They name
  // the port's storage and counters, so they follow its structure. The link
  // checks hold given the stored words and are proven by
  // tks_ls_dport_link.sby, and the main run assumes both layers.
  typedef logic [OrderDepth-1:0] order_mask_t;
  typedef logic [3:0] count_t;

  function automatic count_t reads_before(order_mask_t writes, seq_t position);
    count_t count;
    count = '0;
    for (int unsigned k = 0; k < OrderDepth; k++) begin
      if (seq_t'(k) < position && !writes[k]) count = count + count_t'(1);
    end
    return count;
  endfunction

  function automatic count_t ones(order_mask_t bits);
    count_t count;
    count = '0;
    for (int unsigned k = 0; k < OrderDepth; k++) begin
      count = count + count_t'(bits[k]);
    end
    return count;
  endfunction

  logic   [StageDepth-1:0] stage_valid;
  logic   [QueueDepth-1:0] queue_valid;
  logic   [QueueDepth-1:0] queue_committed;
  logic   [QueueDepth-1:0] queue_device;
  seq_t                    stage_count;
  count_t                  queue_devices;
  count_t                  issued_reads;
  count_t                  order_reads;
  logic                    stage_has          [NumTags] [StageDepth];
  logic                    queue_has          [NumTags] [QueueDepth];
  count_t                  tag_slots          [NumTags];
  count_t                  first_reads_ahead;
  count_t                  first_issued_ahead;
  logic                    first_buffered;
  logic                    write_here;

  assign stage_valid     = u_dut.stage_valid;
  assign queue_valid     = u_dut.queue_valid;
  assign queue_committed = u_dut.queue_committed;
  assign stage_count     = seq_t'(stage_valid[0]) + seq_t'(stage_valid[1]);

  always_comb begin
    queue_devices = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      queue_device[i] = queue_valid[i] && !u_dut.queue_q[i].write;
      if (queue_device[i]) queue_devices = queue_devices + count_t'(1);
    end
    issued_reads = '0;
    for (int unsigned i = 0; i < MaxOutstanding; i++) begin
      if (OutstandingW'(i) < u_dut.issued_count_q && !u_dut.issued_q[i].write &&
          !u_dut.issued_q[i].drop) begin
        issued_reads = issued_reads + count_t'(1);
      end
    end
    order_reads = reads_before(u_dut.order_write_q, seq_t'(u_dut.order_count_q));
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_slots[t] = '0;
      for (int unsigned k = 0; k < StageDepth; k++) begin
        stage_has[t][k] = stage_valid[k] && u_dut.stage_q[k].wdata[t];
        if (stage_has[t][k]) tag_slots[t] = tag_slots[t] + count_t'(1);
      end
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        queue_has[t][i] = queue_valid[i] && u_dut.queue_q[i].wdata[t];
        if (queue_has[t][i]) tag_slots[t] = tag_slots[t] + count_t'(1);
      end
    end
    first_reads_ahead  = reads_before(u_dut.order_write_q, tag_q[0].seq - answers_q);
    first_issued_ahead = '0;
    for (int unsigned i = 0; i < MaxOutstanding; i++) begin
      if (OutstandingW'(i) < first_ahead_q && !u_dut.issued_q[i].write && !u_dut.issued_q[i].drop) begin
        first_issued_ahead = first_issued_ahead + count_t'(1);
      end
    end
    first_buffered = tag_q[0].live && !tag_q[0].write && first_responded_q && !tag_q[0].answered;
  end

  always_comb begin
    if (rst_ni) begin
      `include "tks_ls_dport_link.svh"
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Response buffer
      for (int unsigned j = 0; j < MaxOutstanding; j++) begin
        if (j < u_dut.rbuf_count_q) begin
          assert (u_dut.rbuf_q[j].data == DataW'(first_buffered && count_t'(j) == first_reads_ahead));
          if (first_buffered && count_t'(j) == first_reads_ahead)
            assert (u_dut.rbuf_q[j].error == first_error_q);
        end
      end

      // Tags in the port
      if (step_q == EnvStart) assert (!tag_q[0].taken);
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (tag_q[t].live) assert (live_q);
        assert (tag_slots[t] == count_t'(tag_q[t].taken && !tag_q[t].issued && !tag_q[t].dropped));
        if (!tag_q[t].taken) assert (tag_q[t] == '0);
        if (tag_q[t].dropped) begin
          assert (!tag_q[t].live && !tag_q[t].issued);
          assert (!(tag_q[t].write && tag_q[t].equal && tag_q[t].retired));
        end
        if (tag_q[t].issued) assert (tag_q[t].presented);
        for (int unsigned k = 0; k < StageDepth; k++) begin
          if (stage_has[t][k]) begin
            assert (u_dut.stage_q[k].addr == AddrW'(tag_q[t].addr));
            assert (u_dut.stage_q[k].be == tag_q[t].be);
            assert (u_dut.stage_q[k].write == tag_q[t].write);
            assert (u_dut.stage_q[k].memory == tag_q[t].memory);
            assert (u_dut.stage_q[k].wdata == DataW'(1 << t));
            if (tag_q[t].live) begin
              assert (u_dut.stage_q[k].seq == tag_q[t].seq);
              assert (!tag_q[t].answered && !tag_q[t].retired);
            end
          end
        end
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (queue_has[t][i]) begin
            assert (u_dut.queue_q[i].addr == AddrW'(tag_q[t].addr));
            assert (u_dut.queue_q[i].be == tag_q[t].be);
            assert (u_dut.queue_q[i].write == tag_q[t].write);
            assert (u_dut.queue_q[i].memory == tag_q[t].memory);
            assert (u_dut.queue_q[i].wdata == DataW'(1 << t));
            assert (queue_committed[i] == (tag_q[t].write && tag_q[t].equal && tag_q[t].retired));
            if (tag_q[t].live) assert (u_dut.queue_q[i].seq == tag_q[t].seq);
          end
        end
        if (tag_q[t].live && !tag_q[t].retired) begin
          for (int unsigned i = 0; i < QueueDepth; i++) begin
            if (queue_valid[i] && !queue_committed[i] && u_dut.queue_q[i].seq == tag_q[t].seq) begin
              assert (queue_has[t][i]);
            end
          end
          for (int unsigned k = 0; k < StageDepth; k++) begin
            if (stage_valid[k] && u_dut.stage_q[k].seq == tag_q[t].seq) assert (stage_has[t][k]);
          end
          assert (tag_age[t] != '0 && tag_age[t] <= unretired);
          assert (tag_q[t].equal == (uncompared < tag_age[t]));
          assert (tag_q[t].answered == (unanswered < tag_age[t]));
        end
        if (tag_q[t].retired) assert (tag_q[t].equal && tag_q[t].answered);
        if (tag_q[t].taken && !tag_q[t].live && !tag_q[t].issued && !tag_q[t].dropped) begin
          assert ((tag_q[t].write && tag_q[t].equal && tag_q[t].retired) || tag_q[t].presented);
        end
        if ((live_q || step_q == EnvRestart) && tag_q[t].taken && !tag_q[t].live) begin
          assert (tag_q[t].issued || tag_q[t].dropped);
        end
        if (tag_q[t].live && tag_q[t].answered && !tag_q[t].write) assert (tag_q[t].issued);
        if (tag_q[t].presented && !tag_q[t].issued) begin
          assert (!tag_q[t].dropped && u_dut.present_q);
          assert (u_dut.present_queue_q ? queue_has[t][0] : stage_has[t][0]);
        end
        if (u_dut.present_q && (u_dut.present_queue_q ? queue_has[t][0] : stage_has[t][0])) begin
          assert (tag_q[t].presented);
        end
        if (tag_q[t].presented && tag_q[t].write) assert (tag_q[t].equal && tag_q[t].retired);
      end

      // Tag order
      if (tag_q[1].taken) assert (tag_q[0].taken);
      if (tag_q[1].live && tag_q[0].live && !tag_q[0].retired) assert (tag_age[0] > tag_age[1]);
      if (tag_q[1].live && !tag_q[0].live) assert (tag_q[0].issued || tag_q[0].dropped);
      if (tag_q[1].live && tag_q[0].live) begin
        if (tag_q[1].equal) assert (tag_q[0].equal);
        if (tag_q[1].retired) assert (tag_q[0].retired);
        if (tag_q[1].answered) assert (tag_q[0].answered);
      end
      if (tag_q[1].issued && !tag_q[0].issued && !tag_q[0].dropped) begin
        assert (tag_q[0].write && tag_q[1].memory && !tag_q[1].write &&
                tag_q[0].addr[AddrLowW-1:2] != tag_q[1].addr[AddrLowW-1:2]);
      end
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        for (int unsigned j = 0; j < QueueDepth; j++) begin
          if (queue_has[1][i] && queue_has[0][j]) assert (j < i);
        end
        if (queue_has[1][i]) assert (!stage_has[0][0] && !stage_has[0][1]);
      end
      if (stage_has[0][1]) assert (!stage_has[1][0]);

      // First tag on the bus and in the response buffer
      if (first_waiting_q) begin
        assert (tag_q[0].issued && !first_responded_q);
        assert (first_ahead_q < outstanding_q);
        assert (u_dut.issued_q[first_ahead_q].write == tag_q[0].write);
        assert (u_dut.issued_q[first_ahead_q].addr == AddrW'(tag_q[0].addr));
        if (!tag_q[0].write) assert (u_dut.issued_q[first_ahead_q].drop == !tag_q[0].live);
        if (tag_q[0].live && !tag_q[0].write) begin
          assert (first_reads_ahead == count_t'(u_dut.rbuf_count_q) + first_issued_ahead);
        end
      end
      if (first_responded_q) assert (tag_q[0].issued);
      if (tag_q[0].live && !tag_q[0].write && tag_q[0].answered) assert (first_responded_q);
      if (tag_q[0].live && tag_q[0].issued && !tag_q[0].write && !tag_q[0].answered) begin
        assert (first_waiting_q || first_responded_q);
      end
      if (first_buffered) assert (first_reads_ahead < count_t'(u_dut.rbuf_count_q));
      if (tag_q[0].live && !tag_q[0].answered && tag_q[0].issued) begin
        assert (tag_q[0].seq - answers_q < u_dut.order_count_q);
      end

      // Device read exposure and the first tag
      if (tag_q[0].live && tag_device[0]) begin
        assert (device_seen_q);
        if (tag_q[0].presented && !tag_q[0].retired && step_q != EnvFatal) begin
          assert (u_dut.exposed_q && takes_q - u_dut.exposed_seq_q <= tag_age[0]);
        end
        if (u_dut.exposed_q && u_dut.exposed_seq_q == tag_q[0].seq) assert (tag_q[0].presented);
      end
      if (tag_q[0].live && !tag_q[0].retired) begin
        if (u_dut.exposed_q && takes_q - u_dut.exposed_seq_q > tag_age[0]) begin
          assert (device_before_first_q);
        end
        if (u_dut.exposed_q && takes_q - u_dut.exposed_seq_q < tag_age[0]) begin
          assert (device_after_first_q);
        end
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (queue_device[i] && takes_q - u_dut.queue_q[i].seq > tag_age[0]) begin
            assert (device_before_first_q);
          end
          if (queue_device[i] && takes_q - u_dut.queue_q[i].seq < tag_age[0]) begin
            assert (device_after_first_q);
          end
        end
        for (int unsigned k = 0; k < StageDepth; k++) begin
          if (stage_valid[k] && !u_dut.stage_q[k].write && !u_dut.stage_q[k].memory) begin
            if (takes_q - u_dut.stage_q[k].seq > tag_age[0]) assert (device_before_first_q);
            if (takes_q - u_dut.stage_q[k].seq < tag_age[0]) assert (device_after_first_q);
          end
        end
      end

      // Every device read still in the port or exposed is younger than a
      // retired first tag
      if (tag_q[0].live && tag_q[0].retired) begin
        if (u_dut.exposed_q) assert (device_after_first_q);
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (queue_device[i]) assert (device_after_first_q);
        end
        for (int unsigned k = 0; k < StageDepth; k++) begin
          if (stage_valid[k] && !u_dut.stage_q[k].write && !u_dut.stage_q[k].memory) begin
            assert (device_after_first_q);
          end
        end
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{tag_q[1].answered, tag_q[1].be, stray};

endmodule
