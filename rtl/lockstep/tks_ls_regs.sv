// ============================================================================
// tks_ls_regs.sv : APB4 register file of the lockstep checker
// ============================================================================

`include "tks_assert.svh"

module tks_ls_regs
  import tks_ls_pkg::*;
#(
    parameter int unsigned SKEW            = 2,
    parameter int unsigned NSTATE          = 64,
    parameter int unsigned QUEUE_DEPTH     = 12,
    parameter int unsigned MAX_BEATS       = 4,
    parameter int unsigned MEM_WINDOWS     = 4,
    parameter int unsigned MAX_OUTSTANDING = 4,
    parameter int unsigned IRQ_W           = 16,
    parameter int unsigned AUX_IN_W        = 8,
    parameter int unsigned AUX_OUT_W       = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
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

    // Configuration and commands
    output recovery_cfg_t                   recovery_cfg_o,
    output mem_window_t   [MEM_WINDOWS-1:0] mem_windows_o,
    output logic                            selftest_start_o,
    output logic                            inject_write_o,
    output logic                            inject_cancel_o,
    output inject_t                         inject_cfg_o,

    // Status
    input step_e                     step_i,
    input selftest_e                 selftest_state_i,
    input logic                      inject_pending_i,
    input event_t                    events_i,
    input logic      [    AddrW-1:0] bus_error_addr_i,
    input logic      [          1:0] stray_i,
    input logic                      fatal_i,
    input fatal_e                    fatal_cause_i,
    input logic      [    AddrW-1:0] checkpoint_pc_i,
    input logic      [    AddrW-1:0] mismatch_pc_i,
    input logic      [NumGroups-1:0] mismatch_group_i,
    input counters_t                 counters_i,

    output logic irq_o
);

  `TKS_STATIC_ASSERT(g_window_base, RegMemBase[5:0] == '0, "window index taken from paddr_i[5:3]")
  `TKS_STATIC_ASSERT(g_windows_range, MEM_WINDOWS >= 1 && MEM_WINDOWS <= MemWindowsMax,
                     "MEM_WINDOWS out of range")

  // ==========================================================================
  // Field layout
  // ==========================================================================

  localparam int unsigned WindowIndexW = $clog2(MemWindowsMax);
  localparam int unsigned IrqEnW = EventW - 1;
  localparam int unsigned StrobeAll = (1 << BeW) - 1;

  localparam int unsigned CtrlRollbackEn = 0;
  localparam int unsigned CtrlIrqEnLsb = 8;
  localparam int unsigned RetryLimitLsb = 0;
  localparam int unsigned RetryWindowLsb = 16;
  localparam int unsigned StatusStepLsb = 0;
  localparam int unsigned StatusSelftestLsb = 4;
  localparam int unsigned StatusLock = 8;
  localparam int unsigned StatusInject = 9;
  localparam int unsigned CauseFatal = 8;
  localparam int unsigned CauseStrayLsb = 9;
  localparam int unsigned CauseFatalCauseLsb = 12;
  localparam int unsigned SelftestStart = 0;
  localparam int unsigned SelftestStateLsb = 1;
  localparam int unsigned InjectArm = 0;
  localparam int unsigned InjectCore = 1;
  localparam int unsigned InjectGroupLsb = 2;
  localparam int unsigned InjectBitLsb = 8;
  localparam int unsigned MemEnable = 0;
  localparam int unsigned MemWordLsb = 2;

  // Compared bits by group, the payload without the valid
  function automatic logic [BitIndexW:0] payload_width(group_e group);
    logic [BitIndexW:0] width;
    unique case (group)
      GroupFetch:  width = (BitIndexW + 1)'(FetchPayloadW);
      GroupData:   width = (BitIndexW + 1)'(DataPayloadW);
      GroupRetire: width = (BitIndexW + 1)'(RetirePayloadW);
      default:     width = (BitIndexW + 1)'(AUX_OUT_W);
    endcase
    return width;
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelHwcfg0,
    SelHwcfg1,
    SelHwcfg2,
    SelCtrl,
    SelLock,
    SelStatus,
    SelCause,
    SelRetry,
    SelBusTimeout,
    SelSelftest,
    SelInject,
    SelCheckpointPc,
    SelMismatchPc,
    SelMismatchGroup,
    SelBusErrAddr,
    SelCountRollback,
    SelCountMismatch,
    SelCountCorrected,
    SelCountInstr,
    SelMemBase,
    SelMemMask
  } sel_e;

  function automatic sel_e decode_sel(logic [ApbAddrW-1:0] addr);
    sel_e sel;
    logic [ApbAddrW-1:0] window_offset;
    window_offset = addr - RegMemBase;
    unique case (addr)
      RegId:             sel = SelId;
      RegHwcfg0:         sel = SelHwcfg0;
      RegHwcfg1:         sel = SelHwcfg1;
      RegHwcfg2:         sel = SelHwcfg2;
      RegCtrl:           sel = SelCtrl;
      RegLock:           sel = SelLock;
      RegStatus:         sel = SelStatus;
      RegCause:          sel = SelCause;
      RegRetry:          sel = SelRetry;
      RegBusTimeout:     sel = SelBusTimeout;
      RegSelftest:       sel = SelSelftest;
      RegInject:         sel = SelInject;
      RegCheckpointPc:   sel = SelCheckpointPc;
      RegMismatchPc:     sel = SelMismatchPc;
      RegMismatchGroup:  sel = SelMismatchGroup;
      RegBusErrAddr:     sel = SelBusErrAddr;
      RegCountRollback:  sel = SelCountRollback;
      RegCountMismatch:  sel = SelCountMismatch;
      RegCountCorrected: sel = SelCountCorrected;
      RegCountInstr:     sel = SelCountInstr;
      default:           sel = SelNone;
    endcase
    if ((addr >= RegMemBase) && (addr[1:0] == 2'b00) &&
        (window_offset < MemWindowStride * ApbAddrW'(MEM_WINDOWS))) begin
      sel = (window_offset[2] == RegMemMask[2]) ? SelMemMask : SelMemBase;
    end
    return sel;
  endfunction

  // ==========================================================================
  // Setup phase
  // ==========================================================================

  // The decode and the value checks are registered in the setup phase, which
  // APB4 always has, so no path runs from paddr_i or pwdata_i to the response.
  typedef struct packed {
    logic                    valid;
    sel_e                    sel;
    logic [WindowIndexW-1:0] window;
    logic                    write;
    logic                    strobe_ok;
    logic                    inject_ok;
  } setup_t;

  setup_t setup_q;
  setup_t setup_d;
  logic   pready_q;
  logic   setup_phase;
  logic   access;

  assign setup_phase = psel_i && !penable_i;
  assign access      = psel_i && penable_i && pready_q;

  always_comb begin
    setup_d = setup_q;
    if (setup_phase) begin
      setup_d.valid = 1'b1;
      setup_d.sel = decode_sel(paddr_i);
      setup_d.window = paddr_i[WindowIndexW+2:3];
      setup_d.write = pwrite_i;
      setup_d.strobe_ok = pstrb_i == BeW'(StrobeAll);
      setup_d.inject_ok = {1'b0, pwdata_i[InjectBitLsb+:BitIndexW]} <
          payload_width(group_e'(pwdata_i[InjectGroupLsb+:2]));
    end else if (access) begin
      setup_d.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      setup_q  <= '0;
    end else begin
      pready_q <= 1'b1;
      setup_q  <= setup_d;
    end
  end

  // ==========================================================================
  // Access checks
  // ==========================================================================

  logic lock_q;
  logic read_only;
  logic locked;
  logic write_error;
  logic access_error;
  logic accept;

  always_comb begin
    unique case (setup_q.sel)
      SelId, SelHwcfg0, SelHwcfg1, SelHwcfg2, SelStatus, SelCheckpointPc, SelMismatchPc,
          SelMismatchGroup, SelBusErrAddr, SelCountRollback, SelCountMismatch, SelCountCorrected,
          SelCountInstr:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase

    unique case (setup_q.sel)
      SelCtrl, SelLock, SelRetry, SelBusTimeout, SelMemBase, SelMemMask: locked = lock_q;
      default: locked = 1'b0;
    endcase
  end

  assign write_error = !setup_q.strobe_ok || read_only || locked ||
      ((setup_q.sel == SelInject) && !setup_q.inject_ok);
  assign access_error = !setup_q.valid || (setup_q.sel == SelNone) ||
      (setup_q.write && write_error);
  assign accept = access && setup_q.write && !access_error;

  function automatic logic writes(sel_e sel, logic accepted, sel_e target);
    return accepted && (sel == target);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                       rollback_en_q;
  logic    [      IrqEnW-1:0] irq_en_q;
  logic    [ RetryLimitW-1:0] retry_limit_q;
  logic    [RetryWindowW-1:0] retry_window_q;
  logic    [ BusTimeoutW-1:0] bus_timeout_q;
  event_t                     cause_q;
  logic    [             1:0] stray_q;
  logic    [       AddrW-1:0] bus_error_addr_q;
  inject_t                    inject_cfg_q;
  logic                       inject_write_q;
  logic                       inject_cancel_q;
  logic                       selftest_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rollback_en_q    <= 1'b1;
      irq_en_q         <= '0;
      lock_q           <= 1'b0;
      retry_limit_q    <= RetryLimitReset;
      retry_window_q   <= RetryWindowReset;
      bus_timeout_q    <= BusTimeoutReset;
      inject_cfg_q     <= '0;
      inject_write_q   <= 1'b0;
      inject_cancel_q  <= 1'b0;
      selftest_start_q <= 1'b0;
    end else begin
      if (writes(setup_q.sel, accept, SelCtrl)) begin
        rollback_en_q <= pwdata_i[CtrlRollbackEn];
        irq_en_q      <= pwdata_i[CtrlIrqEnLsb+:IrqEnW];
      end
      if (writes(setup_q.sel, accept, SelLock)) begin
        lock_q <= pwdata_i[0];
      end
      if (writes(setup_q.sel, accept, SelRetry)) begin
        retry_limit_q  <= pwdata_i[RetryLimitLsb+:RetryLimitW];
        retry_window_q <= pwdata_i[RetryWindowLsb+:RetryWindowW];
      end
      if (writes(setup_q.sel, accept, SelBusTimeout)) begin
        bus_timeout_q <= pwdata_i[BusTimeoutW-1:0];
      end
      if (writes(setup_q.sel, accept, SelInject)) begin
        inject_cfg_q.core      <= pwdata_i[InjectCore];
        inject_cfg_q.group     <= group_e'(pwdata_i[InjectGroupLsb+:2]);
        inject_cfg_q.bit_index <= pwdata_i[InjectBitLsb+:BitIndexW];
      end
      inject_write_q   <= writes(setup_q.sel, accept, SelInject) && pwdata_i[InjectArm];
      inject_cancel_q  <= writes(setup_q.sel, accept, SelInject) && !pwdata_i[InjectArm];
      selftest_start_q <= writes(setup_q.sel, accept, SelSelftest) && pwdata_i[SelftestStart];
    end
  end

  // Events set their bit in the cycle a write would clear it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
    end else if (writes(setup_q.sel, accept, SelCause)) begin
      cause_q <= (cause_q & ~event_t'(pwdata_i[EventW-1:0])) | events_i;
    end else begin
      cause_q <= cause_q | events_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= '0;
    end else if (writes(setup_q.sel, accept, SelCause)) begin
      stray_q <= (stray_q & ~pwdata_i[CauseStrayLsb+:2]) | stray_i;
    end else begin
      stray_q <= stray_q | stray_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_error_addr_q <= '0;
    end else if (events_i.bus_error) begin
      bus_error_addr_q <= bus_error_addr_i;
    end
  end

  // ==========================================================================
  // Memory windows
  // ==========================================================================

  mem_window_t [MEM_WINDOWS-1:0] mem_windows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_windows_q <= '0;
    end else begin
      for (int unsigned window = 0; window < MEM_WINDOWS; window++) begin
        if (accept && (setup_q.window == WindowIndexW'(window))) begin
          if (setup_q.sel == SelMemBase) begin
            mem_windows_q[window].enable <= pwdata_i[MemEnable];
            mem_windows_q[window].base   <= pwdata_i[DataW-1:MemWordLsb];
          end
          if (setup_q.sel == SelMemMask) begin
            mem_windows_q[window].mask <= pwdata_i[DataW-1:MemWordLsb];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [DataW-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (setup_q.sel)
      SelId: read_data = BlockId;
      SelHwcfg0: read_data = {8'(MAX_BEATS), 8'(QUEUE_DEPTH), 8'(NSTATE), 8'(SKEW)};
      SelHwcfg1: read_data = {8'(AUX_IN_W), 8'(IRQ_W), 8'(MAX_OUTSTANDING), 8'(MEM_WINDOWS)};
      SelHwcfg2: read_data = DataW'(8'(AUX_OUT_W));
      SelCtrl: begin
        read_data[CtrlRollbackEn]       = rollback_en_q;
        read_data[CtrlIrqEnLsb+:IrqEnW] = irq_en_q;
      end
      SelLock: read_data = DataW'(lock_q);
      SelStatus: begin
        read_data[StatusStepLsb+:3]     = step_i;
        read_data[StatusSelftestLsb+:2] = selftest_state_i;
        read_data[StatusLock]           = lock_q;
        read_data[StatusInject]         = inject_pending_i;
      end
      SelCause: begin
        read_data[EventW-1:0]            = cause_q;
        read_data[CauseFatal]            = fatal_i;
        read_data[CauseStrayLsb+:2]      = stray_q;
        read_data[CauseFatalCauseLsb+:4] = fatal_cause_i;
      end
      SelRetry: begin
        read_data[RetryLimitLsb+:RetryLimitW]   = retry_limit_q;
        read_data[RetryWindowLsb+:RetryWindowW] = retry_window_q;
      end
      SelBusTimeout: read_data = DataW'(bus_timeout_q);
      SelSelftest: read_data[SelftestStateLsb+:2] = selftest_state_i;
      SelInject: begin
        read_data[InjectArm]               = inject_pending_i;
        read_data[InjectCore]              = inject_cfg_q.core;
        read_data[InjectGroupLsb+:2]       = inject_cfg_q.group;
        read_data[InjectBitLsb+:BitIndexW] = inject_cfg_q.bit_index;
      end
      SelCheckpointPc: read_data = checkpoint_pc_i;
      SelMismatchPc: read_data = mismatch_pc_i;
      SelMismatchGroup: read_data = DataW'(mismatch_group_i);
      SelBusErrAddr: read_data = bus_error_addr_q;
      SelCountRollback: read_data = counters_i.rollbacks;
      SelCountMismatch: read_data = counters_i.mismatches;
      SelCountCorrected: read_data = counters_i.corrected;
      SelCountInstr: read_data = counters_i.instructions;
      SelMemBase: begin
        for (int unsigned window = 0; window < MEM_WINDOWS; window++) begin
          if (setup_q.window == WindowIndexW'(window)) begin
            read_data = {mem_windows_q[window].base, 1'b0, mem_windows_q[window].enable};
          end
        end
      end
      SelMemMask: begin
        for (int unsigned window = 0; window < MEM_WINDOWS; window++) begin
          if (setup_q.window == WindowIndexW'(window)) begin
            read_data = {mem_windows_q[window].mask, 2'b00};
          end
        end
      end
      default: read_data = '0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pready_o  = pready_q;
  assign pslverr_o = access && access_error;
  assign prdata_o  = (setup_q.valid && !setup_q.write && !access_error) ? read_data : '0;

  always_comb begin
    recovery_cfg_o.rollback_en  = rollback_en_q;
    recovery_cfg_o.retry_limit  = retry_limit_q;
    recovery_cfg_o.retry_window = retry_window_q;
    recovery_cfg_o.bus_timeout  = bus_timeout_q;
  end

  assign mem_windows_o    = mem_windows_q;
  assign selftest_start_o = selftest_start_q;
  assign inject_write_o   = inject_write_q;
  assign inject_cancel_o  = inject_cancel_q;
  assign inject_cfg_o     = inject_cfg_q;

  logic unused_inputs;

  assign unused_inputs = ^pprot_i;

  assign irq_o = fatal_i || cause_q.bus_error || (|stray_q) || (|(cause_q[IrqEnW-1:0] & irq_en_q));

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Checked through reset on purpose, the rule holds while rst_ni is low
  `TKS_ASSERT(a_pready_low_in_reset, clk_i, 1'b1, !rst_ni |-> !pready_o)
  `TKS_ASSERT(a_no_wait_state, clk_i, rst_ni, setup_q.valid && psel_i && penable_i |-> pready_o)
  `TKS_ASSERT(a_setup_stable, clk_i, rst_ni,
              setup_q.valid && psel_i && penable_i |-> setup_q.sel == decode_sel(paddr_i))
  `TKS_ASSERT(a_inject_pulse_exclusive, clk_i, rst_ni, !(inject_write_o && inject_cancel_o))
  `TKS_ASSERT(a_lock_holds, clk_i, rst_ni, $past(lock_q) |-> lock_q)
  `TKS_ASSERT(a_locked_write_refused, clk_i, rst_ni,
              access && setup_q.write && locked |-> pslverr_o)
  `TKS_ASSERT_KNOWN(a_irq_known, clk_i, rst_ni, irq_o)
  `TKS_ASSERT_KNOWN(a_response_known, clk_i, rst_ni, {pready_o, pslverr_o})
  `TKS_COVER(c_w1c_meets_event, clk_i, rst_ni, writes(setup_q.sel, accept, SelCause
             ) && (events_i != '0))

endmodule
