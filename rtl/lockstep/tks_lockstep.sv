// ============================================================================
// tks_lockstep.sv : dual-core lockstep checker with rollback
// ============================================================================

`include "tks_assert.svh"

module tks_lockstep
  import tks_ls_pkg::*;
#(
    parameter int unsigned                    SKEW            = 2,
    parameter int unsigned                    NSTATE          = 64,
    parameter int unsigned                    QUEUE_DEPTH     = 12,
    parameter int unsigned                    MAX_BEATS       = 4,
    parameter int unsigned                    MEM_WINDOWS     = 4,
    parameter int unsigned                    MAX_OUTSTANDING = 4,
    parameter int unsigned                    IRQ_W           = 16,
    parameter int unsigned                    AUX_IN_W        = 8,
    parameter int unsigned                    AUX_OUT_W       = 8,
    parameter logic        [NSTATE*DataW-1:0] STATE_RESET     = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [   DataW-1:0] pwdata_i,
    input  logic [     BeW-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [   DataW-1:0] prdata_o,
    output logic                pslverr_o,

    input logic [AddrW-1:0] boot_addr_i,

    // Lead core
    input  logic                      lead_fetch_req_valid_i,
    output logic                      lead_fetch_req_ready_o,
    input  logic [         AddrW-1:0] lead_fetch_req_addr_i,
    output logic                      lead_fetch_rsp_valid_o,
    output logic [         DataW-1:0] lead_fetch_rsp_data_o,
    output logic                      lead_fetch_rsp_error_o,
    input  logic                      lead_data_req_valid_i,
    output logic                      lead_data_req_ready_o,
    input  logic [         AddrW-1:0] lead_data_req_addr_i,
    input  logic                      lead_data_req_write_i,
    input  logic [           BeW-1:0] lead_data_req_be_i,
    input  logic [         DataW-1:0] lead_data_req_wdata_i,
    output logic                      lead_data_rsp_valid_o,
    output logic [         DataW-1:0] lead_data_rsp_rdata_o,
    output logic                      lead_data_rsp_error_o,
    input  logic                      lead_retire_valid_i,
    input  logic                      lead_retire_we_i,
    input  logic [$clog2(NSTATE)-1:0] lead_retire_index_i,
    input  logic [         DataW-1:0] lead_retire_data_i,
    input  logic                      lead_retire_last_i,
    input  logic [         AddrW-1:0] lead_retire_next_pc_i,
    input  logic                      lead_retire_access_i,
    input  logic [     AUX_OUT_W-1:0] lead_aux_out_i,
    output logic [         IRQ_W-1:0] lead_irq_o,
    output logic [      AUX_IN_W-1:0] lead_aux_in_o,
    output logic                      lead_flush_o,
    output logic                      lead_restore_valid_o,
    output logic [$clog2(NSTATE)-1:0] lead_restore_index_o,
    output logic [         DataW-1:0] lead_restore_data_o,
    output logic                      lead_restart_o,
    output logic [         AddrW-1:0] lead_restart_pc_o,

    // Trail core
    input  logic                      trail_fetch_req_valid_i,
    output logic                      trail_fetch_req_ready_o,
    input  logic [         AddrW-1:0] trail_fetch_req_addr_i,
    output logic                      trail_fetch_rsp_valid_o,
    output logic [         DataW-1:0] trail_fetch_rsp_data_o,
    output logic                      trail_fetch_rsp_error_o,
    input  logic                      trail_data_req_valid_i,
    output logic                      trail_data_req_ready_o,
    input  logic [         AddrW-1:0] trail_data_req_addr_i,
    input  logic                      trail_data_req_write_i,
    input  logic [           BeW-1:0] trail_data_req_be_i,
    input  logic [         DataW-1:0] trail_data_req_wdata_i,
    output logic                      trail_data_rsp_valid_o,
    output logic [         DataW-1:0] trail_data_rsp_rdata_o,
    output logic                      trail_data_rsp_error_o,
    input  logic                      trail_retire_valid_i,
    input  logic                      trail_retire_we_i,
    input  logic [$clog2(NSTATE)-1:0] trail_retire_index_i,
    input  logic [         DataW-1:0] trail_retire_data_i,
    input  logic                      trail_retire_last_i,
    input  logic [         AddrW-1:0] trail_retire_next_pc_i,
    input  logic                      trail_retire_access_i,
    input  logic [     AUX_OUT_W-1:0] trail_aux_out_i,
    output logic [         IRQ_W-1:0] trail_irq_o,
    output logic [      AUX_IN_W-1:0] trail_aux_in_o,
    output logic                      trail_flush_o,
    output logic                      trail_restore_valid_o,
    output logic [$clog2(NSTATE)-1:0] trail_restore_index_o,
    output logic [         DataW-1:0] trail_restore_data_o,
    output logic                      trail_restart_o,
    output logic [         AddrW-1:0] trail_restart_pc_o,

    // System fetch master
    output logic             sys_fetch_req_valid_o,
    input  logic             sys_fetch_req_ready_i,
    output logic [AddrW-1:0] sys_fetch_req_addr_o,
    input  logic             sys_fetch_rsp_valid_i,
    input  logic [DataW-1:0] sys_fetch_rsp_data_i,
    input  logic             sys_fetch_rsp_error_i,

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

    // System interrupts and side inputs
    input  logic [   IRQ_W-1:0] irq_i,
    input  logic [AUX_IN_W-1:0] aux_i,
    output logic                irq_o,
    output logic                fatal_o
);

  // ==========================================================================
  // Parameter checks
  // ==========================================================================

  `TKS_STATIC_ASSERT(g_skew_range, SKEW >= 1 && SKEW <= SkewMax, "SKEW out of range")
  `TKS_STATIC_ASSERT(g_nstate_range, NSTATE == 32 || NSTATE == 64, "NSTATE must be 32 or 64")
  `TKS_STATIC_ASSERT(g_queue_range, QUEUE_DEPTH >= 4 && QUEUE_DEPTH <= QueueDepthMax,
                     "QUEUE_DEPTH out of range")
  `TKS_STATIC_ASSERT(g_beats_range, MAX_BEATS >= 1 && MAX_BEATS <= MaxBeatsMax,
                     "MAX_BEATS out of range")
  `TKS_STATIC_ASSERT(g_windows_range, MEM_WINDOWS >= 1 && MEM_WINDOWS <= MemWindowsMax,
                     "MEM_WINDOWS out of range")
  `TKS_STATIC_ASSERT(g_outstanding_range,
                     MAX_OUTSTANDING >= 1 && MAX_OUTSTANDING <= MaxOutstandingMax,
                     "MAX_OUTSTANDING out of range")
  `TKS_STATIC_ASSERT(g_irq_range, IRQ_W >= 1 && IRQ_W <= SideWMax, "IRQ_W out of range")
  `TKS_STATIC_ASSERT(g_aux_in_range, AUX_IN_W >= 1 && AUX_IN_W <= SideWMax, "AUX_IN_W out of range")
  `TKS_STATIC_ASSERT(g_aux_out_range, AUX_OUT_W >= 1 && AUX_OUT_W <= SideWMax,
                     "AUX_OUT_W out of range")

  localparam int unsigned CoreIndexW = $clog2(NSTATE);

  // ==========================================================================
  // Core outputs as compared groups
  // ==========================================================================

  fetch_req_t lead_fetch_raw;
  data_req_t  lead_data_raw;
  retire_t    lead_retire_raw;
  fetch_req_t trail_fetch_raw;
  data_req_t  trail_data_raw;
  retire_t    trail_retire_raw;

  always_comb begin
    lead_fetch_raw.valid     = lead_fetch_req_valid_i;
    lead_fetch_raw.addr      = lead_fetch_req_addr_i;

    lead_data_raw.valid      = lead_data_req_valid_i;
    lead_data_raw.write      = lead_data_req_write_i;
    lead_data_raw.be         = lead_data_req_be_i;
    lead_data_raw.wdata      = lead_data_req_wdata_i;
    lead_data_raw.addr       = lead_data_req_addr_i;

    lead_retire_raw.valid    = lead_retire_valid_i;
    lead_retire_raw.access   = lead_retire_access_i;
    lead_retire_raw.last     = lead_retire_last_i;
    lead_retire_raw.we       = lead_retire_we_i;
    lead_retire_raw.index    = IndexW'(lead_retire_index_i);
    lead_retire_raw.next_pc  = lead_retire_next_pc_i;
    lead_retire_raw.data     = lead_retire_data_i;

    trail_fetch_raw.valid    = trail_fetch_req_valid_i;
    trail_fetch_raw.addr     = trail_fetch_req_addr_i;

    trail_data_raw.valid     = trail_data_req_valid_i;
    trail_data_raw.write     = trail_data_req_write_i;
    trail_data_raw.be        = trail_data_req_be_i;
    trail_data_raw.wdata     = trail_data_req_wdata_i;
    trail_data_raw.addr      = trail_data_req_addr_i;

    trail_retire_raw.valid   = trail_retire_valid_i;
    trail_retire_raw.access  = trail_retire_access_i;
    trail_retire_raw.last    = trail_retire_last_i;
    trail_retire_raw.we      = trail_retire_we_i;
    trail_retire_raw.index   = IndexW'(trail_retire_index_i);
    trail_retire_raw.next_pc = trail_retire_next_pc_i;
    trail_retire_raw.data    = trail_retire_data_i;
  end

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  // Injected core outputs
  fetch_req_t                      lead_fetch;
  data_req_t                       lead_data;
  retire_t                         lead_retire;
  logic          [  AUX_OUT_W-1:0] lead_aux_out;
  fetch_req_t                      trail_fetch;
  data_req_t                       trail_data;
  retire_t                         trail_retire;
  logic          [  AUX_OUT_W-1:0] trail_aux_out;

  // Lead outputs delayed for the comparators
  fetch_req_t                      lead_fetch_delayed;
  data_req_t                       lead_data_delayed;
  retire_t                         lead_retire_delayed;
  logic          [  AUX_OUT_W-1:0] lead_aux_out_delayed;

  // Lead inputs and their trail copies
  logic                            lead_fetch_ready;
  rsp_t                            lead_fetch_rsp;
  logic                            lead_data_ready;
  rsp_t                            lead_data_rsp;
  logic                            trail_fetch_ready;
  rsp_t                            trail_fetch_rsp;
  logic                            trail_data_ready;
  rsp_t                            trail_data_rsp;

  // Compare results
  logic                            mismatch;
  logic          [  NumGroups-1:0] mismatch_group;
  logic                            data_equal;
  logic                            retire_equal;
  retire_t                         retire_compared;
  selftest_e                       selftest_state;

  // Recovery control
  step_e                           step;
  logic                            flag;
  logic                            hold;
  logic                            flush;
  logic                            compare_enable;
  logic                            shadow_load;
  logic                            shadow_load_done;
  logic                            restore_read;
  logic          [ CoreIndexW-1:0] restore_read_index;
  restore_t                        restore;
  logic                            restore_corrected;
  logic                            restore_double;
  logic                            restart;
  logic          [      AddrW-1:0] restart_pc;
  logic          [      AddrW-1:0] checkpoint_pc;
  logic                            checkpoint_pc_single;
  logic                            checkpoint_pc_double;
  logic                            event_corrected;
  logic                            instruction_done;
  logic                            fetch_idle;
  logic                            data_idle;
  logic                            checkpoint_idle;
  fatal_e                          fatal_cause;
  counters_t                       counters;
  logic          [      AddrW-1:0] mismatch_pc;
  logic          [  NumGroups-1:0] mismatch_pc_group;

  // Errors and events
  logic                            fetch_parity_error;
  logic                            data_parity_error;
  logic                            fetch_stray;
  logic                            data_stray;
  logic                            bus_error;
  logic          [      AddrW-1:0] bus_error_addr;
  fatal_req_t                      fatal_req;
  logic                            compare_parity_error;
  logic                            fatal_compare;
  logic                            fatal_selftest;
  logic                            fatal_queue;
  logic                            fatal_device_read;
  logic                            fatal_checkpoint;
  event_t                          events;
  logic                            event_rollback;

  // Register outputs
  recovery_cfg_t                   recovery_cfg;
  mem_window_t   [MEM_WINDOWS-1:0] mem_windows;
  logic                            selftest_start;
  logic                            inject_write;
  logic                            inject_cancel;
  inject_t                         inject_cfg;
  logic                            inject_pending;

  // ==========================================================================
  // Fault injection at the checker input
  // ==========================================================================

  tks_ls_inject #(
      .AUX_OUT_W(AUX_OUT_W)
  ) u_inject (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flag_i             (flag),
      .inject_write_i     (inject_write),
      .inject_cancel_i    (inject_cancel),
      .inject_cfg_i       (inject_cfg),
      .inject_pending_o   (inject_pending),
      .lead_fetch_i       (lead_fetch_raw),
      .lead_fetch_ready_i (lead_fetch_ready),
      .lead_data_i        (lead_data_raw),
      .lead_data_ready_i  (lead_data_ready),
      .lead_retire_i      (lead_retire_raw),
      .lead_aux_out_i     (lead_aux_out_i),
      .trail_fetch_i      (trail_fetch_raw),
      .trail_fetch_ready_i(trail_fetch_ready),
      .trail_data_i       (trail_data_raw),
      .trail_data_ready_i (trail_data_ready),
      .trail_retire_i     (trail_retire_raw),
      .trail_aux_out_i    (trail_aux_out_i),
      .lead_fetch_o       (lead_fetch),
      .lead_data_o        (lead_data),
      .lead_retire_o      (lead_retire),
      .lead_aux_out_o     (lead_aux_out),
      .trail_fetch_o      (trail_fetch),
      .trail_data_o       (trail_data),
      .trail_retire_o     (trail_retire),
      .trail_aux_out_o    (trail_aux_out)
  );

  // ==========================================================================
  // Skew lines
  // ==========================================================================

  tks_ls_skew #(
      .SKEW     (SKEW),
      .IRQ_W    (IRQ_W),
      .AUX_IN_W (AUX_IN_W),
      .AUX_OUT_W(AUX_OUT_W)
  ) u_skew (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (flush),
      .hold_i                (hold),
      .lead_fetch_ready_i    (lead_fetch_ready),
      .lead_fetch_rsp_i      (lead_fetch_rsp),
      .lead_data_ready_i     (lead_data_ready),
      .lead_data_rsp_i       (lead_data_rsp),
      .irq_i                 (irq_i),
      .aux_i                 (aux_i),
      .restart_i             (restart),
      .lead_fetch_i          (lead_fetch),
      .lead_data_i           (lead_data),
      .lead_retire_i         (lead_retire),
      .lead_aux_out_i        (lead_aux_out),
      .trail_fetch_ready_o   (trail_fetch_ready),
      .trail_fetch_rsp_o     (trail_fetch_rsp),
      .trail_data_ready_o    (trail_data_ready),
      .trail_data_rsp_o      (trail_data_rsp),
      .trail_irq_o           (trail_irq_o),
      .trail_aux_in_o        (trail_aux_in_o),
      .trail_restart_o       (trail_restart_o),
      .lead_fetch_delayed_o  (lead_fetch_delayed),
      .lead_data_delayed_o   (lead_data_delayed),
      .lead_retire_delayed_o (lead_retire_delayed),
      .lead_aux_out_delayed_o(lead_aux_out_delayed)
  );

  // ==========================================================================
  // Comparators and self-test
  // ==========================================================================

  tks_ls_compare #(
      .AUX_OUT_W(AUX_OUT_W)
  ) u_compare (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (compare_enable),
      .flag_i            (flag),
      .lead_fetch_i      (lead_fetch_delayed),
      .lead_data_i       (lead_data_delayed),
      .lead_retire_i     (lead_retire_delayed),
      .lead_aux_out_i    (lead_aux_out_delayed),
      .trail_fetch_i     (trail_fetch),
      .trail_data_i      (trail_data),
      .trail_data_ready_i(trail_data_ready),
      .trail_retire_i    (trail_retire),
      .trail_aux_out_i   (trail_aux_out),
      .selftest_start_i  (selftest_start),
      .mismatch_o        (mismatch),
      .mismatch_group_o  (mismatch_group),
      .data_equal_o      (data_equal),
      .retire_equal_o    (retire_equal),
      .retire_o          (retire_compared),
      .selftest_state_o  (selftest_state),
      .parity_error_o    (compare_parity_error),
      .fatal_compare_o   (fatal_compare),
      .fatal_selftest_o  (fatal_selftest)
  );

  // ==========================================================================
  // Fetch port
  // ==========================================================================

  tks_ls_fetch #(
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_fetch (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .hold_i               (hold),
      .flush_i              (flush),
      .lead_fetch_i         (lead_fetch),
      .lead_fetch_ready_o   (lead_fetch_ready),
      .lead_fetch_rsp_o     (lead_fetch_rsp),
      .sys_fetch_req_valid_o(sys_fetch_req_valid_o),
      .sys_fetch_req_ready_i(sys_fetch_req_ready_i),
      .sys_fetch_req_addr_o (sys_fetch_req_addr_o),
      .sys_fetch_rsp_valid_i(sys_fetch_rsp_valid_i),
      .sys_fetch_rsp_data_i (sys_fetch_rsp_data_i),
      .sys_fetch_rsp_error_i(sys_fetch_rsp_error_i),
      .idle_o               (fetch_idle),
      .stray_o              (fetch_stray),
      .parity_error_o       (fetch_parity_error)
  );

  // ==========================================================================
  // Data port
  // ==========================================================================

  tks_ls_dport #(
      .QUEUE_DEPTH    (QUEUE_DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .MEM_WINDOWS    (MEM_WINDOWS)
  ) u_dport (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .hold_i              (hold),
      .flag_i              (flag),
      .flush_i             (flush),
      .mem_windows_i       (mem_windows),
      .lead_data_i         (lead_data),
      .lead_data_ready_o   (lead_data_ready),
      .lead_data_rsp_o     (lead_data_rsp),
      .data_equal_i        (data_equal),
      .retire_equal_i      (retire_equal),
      .retire_i            (retire_compared),
      .sys_data_req_valid_o(sys_data_req_valid_o),
      .sys_data_req_ready_i(sys_data_req_ready_i),
      .sys_data_req_addr_o (sys_data_req_addr_o),
      .sys_data_req_write_o(sys_data_req_write_o),
      .sys_data_req_be_o   (sys_data_req_be_o),
      .sys_data_req_wdata_o(sys_data_req_wdata_o),
      .sys_data_rsp_valid_i(sys_data_rsp_valid_i),
      .sys_data_rsp_rdata_i(sys_data_rsp_rdata_i),
      .sys_data_rsp_error_i(sys_data_rsp_error_i),
      .idle_o              (data_idle),
      .stray_o             (data_stray),
      .parity_error_o      (data_parity_error),
      .fatal_queue_o       (fatal_queue),
      .fatal_device_read_o (fatal_device_read),
      .bus_error_o         (bus_error),
      .bus_error_addr_o    (bus_error_addr)
  );

  // ==========================================================================
  // Checkpoint
  // ==========================================================================

  tks_ls_checkpoint #(
      .NSTATE     (NSTATE),
      .MAX_BEATS  (MAX_BEATS),
      .STATE_RESET(STATE_RESET)
  ) u_checkpoint (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .boot_addr_i           (boot_addr_i),
      .flush_i               (flush),
      .retire_equal_i        (retire_equal),
      .retire_i              (retire_compared),
      .load_i                (shadow_load),
      .load_done_o           (shadow_load_done),
      .read_i                (restore_read),
      .read_index_i          (restore_read_index),
      .restore_o             (restore),
      .restore_corrected_o   (restore_corrected),
      .restore_double_o      (restore_double),
      .checkpoint_pc_o       (checkpoint_pc),
      .checkpoint_pc_single_o(checkpoint_pc_single),
      .checkpoint_pc_double_o(checkpoint_pc_double),
      .instruction_done_o    (instruction_done),
      .idle_o                (checkpoint_idle),
      .fatal_checkpoint_o    (fatal_checkpoint)
  );

  // ==========================================================================
  // Recovery sequence
  // ==========================================================================

  always_comb begin
    fatal_req              = '0;
    fatal_req.compare      = fatal_compare;
    fatal_req.selftest     = fatal_selftest;
    fatal_req.queue_parity = fatal_queue;
    fatal_req.device_read  = fatal_device_read;
    fatal_req.checkpoint   = fatal_checkpoint;
  end

  tks_ls_recovery #(
      .NSTATE   (NSTATE),
      .SKEW     (SKEW),
      .MAX_BEATS(MAX_BEATS)
  ) u_recovery (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(recovery_cfg),
      .mismatch_i(mismatch),
      .mismatch_group_i(mismatch_group),
      .rollback_error_i(fetch_parity_error || data_parity_error || compare_parity_error),
      .fatal_req_i(fatal_req),
      .fetch_idle_i(fetch_idle),
      .data_idle_i(data_idle),
      .checkpoint_idle_i(checkpoint_idle),
      .load_done_i(shadow_load_done),
      .restore_valid_i(restore.valid),
      .restore_corrected_i(restore_corrected),
      .restore_double_i(restore_double),
      .checkpoint_pc_i(checkpoint_pc),
      .checkpoint_pc_single_i(checkpoint_pc_single),
      .checkpoint_pc_double_i(checkpoint_pc_double),
      .instruction_done_i(instruction_done),
      .step_o(step),
      .flag_o(flag),
      .hold_o(hold),
      .flush_o(flush),
      .compare_enable_o(compare_enable),
      .load_o(shadow_load),
      .read_o(restore_read),
      .read_index_o(restore_read_index),
      .restart_o(restart),
      .restart_pc_o(restart_pc),
      .rollback_o(event_rollback),
      .corrected_o(event_corrected),
      .fatal_o(fatal_o),
      .fatal_cause_o(fatal_cause),
      .mismatch_pc_o(mismatch_pc),
      .mismatch_group_o(mismatch_pc_group),
      .counters_o(counters)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_comb begin
    events = '0;
    events.mismatch = mismatch && step == StepRun ? mismatch_group : '0;
    events.rollback = event_rollback;
    events.corrected = event_corrected;
    events.parity = fetch_parity_error || data_parity_error || compare_parity_error;
    events.bus_error = bus_error;
  end

  tks_ls_regs #(
      .SKEW           (SKEW),
      .NSTATE         (NSTATE),
      .QUEUE_DEPTH    (QUEUE_DEPTH),
      .MAX_BEATS      (MAX_BEATS),
      .MEM_WINDOWS    (MEM_WINDOWS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .IRQ_W          (IRQ_W),
      .AUX_IN_W       (AUX_IN_W),
      .AUX_OUT_W      (AUX_OUT_W)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .recovery_cfg_o  (recovery_cfg),
      .mem_windows_o   (mem_windows),
      .selftest_start_o(selftest_start),
      .inject_write_o  (inject_write),
      .inject_cancel_o (inject_cancel),
      .inject_cfg_o    (inject_cfg),
      .step_i          (step),
      .selftest_state_i(selftest_state),
      .inject_pending_i(inject_pending),
      .events_i        (events),
      .bus_error_addr_i(bus_error_addr),
      .stray_i         ({data_stray, fetch_stray}),
      .fatal_i         (fatal_o),
      .fatal_cause_i   (fatal_cause),
      .checkpoint_pc_i (checkpoint_pc),
      .mismatch_pc_i   (mismatch_pc),
      .mismatch_group_i(mismatch_pc_group),
      .counters_i      (counters),
      .irq_o           (irq_o)
  );

  // ==========================================================================
  // Core ports
  // ==========================================================================

  assign lead_fetch_req_ready_o  = lead_fetch_ready;
  assign lead_fetch_rsp_valid_o  = lead_fetch_rsp.valid;
  assign lead_fetch_rsp_data_o   = lead_fetch_rsp.data;
  assign lead_fetch_rsp_error_o  = lead_fetch_rsp.error;
  assign lead_data_req_ready_o   = lead_data_ready;
  assign lead_data_rsp_valid_o   = lead_data_rsp.valid;
  assign lead_data_rsp_rdata_o   = lead_data_rsp.data;
  assign lead_data_rsp_error_o   = lead_data_rsp.error;
  assign lead_irq_o              = irq_i;
  assign lead_aux_in_o           = aux_i;

  assign trail_fetch_req_ready_o = trail_fetch_ready;
  assign trail_fetch_rsp_valid_o = trail_fetch_rsp.valid;
  assign trail_fetch_rsp_data_o  = trail_fetch_rsp.data;
  assign trail_fetch_rsp_error_o = trail_fetch_rsp.error;
  assign trail_data_req_ready_o  = trail_data_ready;
  assign trail_data_rsp_valid_o  = trail_data_rsp.valid;
  assign trail_data_rsp_rdata_o  = trail_data_rsp.data;
  assign trail_data_rsp_error_o  = trail_data_rsp.error;

  // Flush, restore and the restart PC reach both cores in the same cycle
  assign lead_flush_o            = flush;
  assign trail_flush_o           = flush;
  assign lead_restore_valid_o    = restore.valid;
  assign lead_restore_index_o    = CoreIndexW'(restore.index);
  assign lead_restore_data_o     = restore.data;
  assign trail_restore_valid_o   = restore.valid;
  assign trail_restore_index_o   = CoreIndexW'(restore.index);
  assign trail_restore_data_o    = restore.data;
  assign lead_restart_o          = restart;
  assign lead_restart_pc_o       = restart_pc;
  assign trail_restart_pc_o      = restart_pc;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_flush_known, clk_i, rst_ni, flush)
  `TKS_ASSERT_KNOWN(a_fatal_known, clk_i, rst_ni, fatal_o)
  `TKS_ASSERT(a_hold_blocks_lead_fetch, clk_i, rst_ni, hold |-> !lead_fetch_req_ready_o)
  `TKS_ASSERT(a_hold_blocks_lead_data, clk_i, rst_ni, hold |-> !lead_data_req_ready_o)
  `TKS_ASSERT(a_hold_blocks_trail_fetch, clk_i, rst_ni, hold |-> !trail_fetch_req_ready_o)
  `TKS_ASSERT(a_hold_blocks_trail_data, clk_i, rst_ni, hold |-> !trail_data_req_ready_o)

  // Assertions start at the first clock edge seen with the reset low. Until
  // then every flop holds a random power-up value, and the reset input itself
  // may read high, so no disable condition can hold them off.
`ifndef SYNTHESIS
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ
  bit assertions_enabled = 1'b0;

  initial $assertoff;

  always @(posedge clk_i) begin
    if (!assertions_enabled && !rst_ni) begin
      assertions_enabled = 1'b1;
      $asserton;
    end
  end
  // verilator lint_on BLKSEQ
  // verilator lint_on PROCASSINIT
`endif
endmodule
