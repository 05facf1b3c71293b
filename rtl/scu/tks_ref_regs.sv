// ============================================================================
// tks_ref_regs.sv : reference register bank
// ============================================================================

`include "tks_assert.svh"

module tks_ref_regs
  import tks_pkg::*;
#(
    parameter bit HAS_CHAL_RESP = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Bridged access
    input  logic                        req_valid_i,
    input  ref_req_t                    req_i,
    output ref_rsp_t                    rsp_o,
    // Configuration
    output wdg_cfg_t                    wdg_cfg_o,
    output esc_cfg_t                    esc_cfg_o,
    output sysclk_cfg_t                 sysclk_cfg_o,
    output logic                        wdg_enable_o,
    output logic                        seed_valid_o,
    output logic        [         31:0] seed_o,
    // Watchdog and escalation requests
    output logic                        kick_o,
    output logic        [         31:0] kick_data_o,
    input  logic                        kick_refused_i,
    output logic                        arm_o,
    input  logic                        arm_ok_i,
    output logic                        recover_o,
    input  logic                        recover_ok_i,
    output sys_bundle_t                 bundle_o,
    output logic        [RefCauseW-1:0] cause_clear_o,
    // Status
    input  logic        [RefCauseW-1:0] record_i,
    input  esc_state_e                  esc_state_i,
    input  logic                        ref_en_i,
    input  logic                        rst_req_i,
    input  logic                        sys_ready_i,
    input  logic                        sys_fault_i,
    input  logic        [         31:0] esc_timer_i,
    input  logic        [    TickW-1:0] wdg_count_i,
    input  logic        [         31:0] challenge_i,
    input  logic        [         31:0] sequence_i,
    input  logic        [         31:0] snapshot_i,
    output logic                        locked_o,
    output logic                        crc_good_o,
    output logic                        crc_fault_o
);

  // ==========================================================================
  // Configuration words in CRC order
  // ==========================================================================

  localparam int unsigned CfgWords = 9;
  localparam int unsigned CfgIndexW = 4;
  localparam int unsigned CfgPrescale = 0;
  localparam int unsigned CfgWdgOpen = 1;
  localparam int unsigned CfgWdgClose = 2;
  localparam int unsigned CfgEscDelay = 3;
  localparam int unsigned CfgRstPulse = 4;
  localparam int unsigned CfgSysclkInterval = 5;
  localparam int unsigned CfgSysclkMin = 6;
  localparam int unsigned CfgSysclkMax = 7;
  localparam int unsigned CfgChalSeed = 8;

  localparam logic [TickW-1:0] CloseMin = TickW'(16);
  localparam logic [TickW-1:0] CloseMax = TickW'(1 << 20);

  function automatic logic [DataW-1:0] cfg_mask(int unsigned index);
    logic [DataW-1:0] mask;
    unique case (index)
      CfgPrescale:       mask = 32'h0000_00FF;
      CfgWdgOpen:        mask = 32'h001F_FFFF;
      CfgWdgClose:       mask = 32'h001F_FFFF;
      CfgEscDelay:       mask = 32'h0000_FFFF;
      CfgRstPulse:       mask = 32'h0000_00FF;
      CfgSysclkInterval: mask = 32'h0000_FFFF;
      CfgSysclkMin:      mask = 32'h000F_FFFF;
      CfgSysclkMax:      mask = 32'h000F_FFFF;
      default:           mask = HAS_CHAL_RESP ? 32'hFFFF_FFFF : 32'h0000_0000;
    endcase
    return mask;
  endfunction

  function automatic logic [DataW-1:0] cfg_reset(int unsigned index);
    logic [DataW-1:0] value;
    unique case (index)
      CfgWdgClose:       value = 32'd16;
      CfgEscDelay:       value = 32'd1;
      CfgRstPulse:       value = 32'd1;
      CfgSysclkInterval: value = 32'd64;
      CfgSysclkMax:      value = 32'h000F_FFFF;
      CfgChalSeed:       value = LfsrReset;
      default:           value = '0;
    endcase
    return value & cfg_mask(index);
  endfunction

  function automatic ref_lock_e cfg_group(logic [CfgIndexW-1:0] index);
    ref_lock_e group;
    if (index <= CfgIndexW'(CfgRstPulse)) begin
      group = RefLockWdg;
    end else if (index <= CfgIndexW'(CfgSysclkMax)) begin
      group = RefLockMon;
    end else begin
      group = RefLockChal;
    end
    return group;
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [4:0] {
    SelNone,
    SelRefId,
    SelRefLock,
    SelCfg,
    SelCrcRef,
    SelCrcValue,
    SelCrcStatus,
    SelKick,
    SelArm,
    SelRecover,
    SelCause,
    SelEscStatus,
    SelWdgCount,
    SelChallenge,
    SelSequence,
    SelSnapshot,
    SelEscTimer
  } ref_sel_e;

  ref_sel_e                 sel;
  logic     [CfgIndexW-1:0] cfg_index;

  always_comb begin
    cfg_index = '0;
    unique case (req_i.addr)
      RegRefId:        sel = SelRefId;
      RegRefLock:      sel = SelRefLock;
      RegRefCrcRef:    sel = SelCrcRef;
      RegRefCrcValue:  sel = SelCrcValue;
      RegRefCrcStatus: sel = SelCrcStatus;
      RegKick:         sel = SelKick;
      RegArm:          sel = SelArm;
      RegRecover:      sel = SelRecover;
      RegRefCause:     sel = SelCause;
      RegEscStatus:    sel = SelEscStatus;
      RegWdgCount:     sel = SelWdgCount;
      RegChallenge:    sel = SelChallenge;
      RegSequence:     sel = SelSequence;
      RegSnapshot:     sel = SelSnapshot;
      RegEscTimer:     sel = SelEscTimer;
      default:         sel = SelNone;
    endcase
    for (int index = 0; index < CfgWords; index++) begin
      if (req_i.addr == RegPrescale + AddrW'(4 * index)) begin
        sel       = SelCfg;
        cfg_index = CfgIndexW'(index);
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [DataW-1:0] cfg_q           [CfgWords];
  logic [LockW-1:0] lock_q;
  logic [DataW-1:0] crc_ref_q;
  logic             recover_first_q;

  logic             write;
  logic             read_only;
  logic             key_needed;
  logic             group_locked;
  logic             value_ok;
  logic             write_ok;
  logic             accept;
  logic             recover_key1;
  logic             recover_key2;
  logic [TickW-1:0] new_ticks;

  assign write = req_valid_i && req_i.write;

  // ==========================================================================
  // Write checks
  // ==========================================================================

  always_comb begin
    unique case (sel)
      SelRefId, SelCrcValue, SelCrcStatus, SelEscStatus, SelWdgCount, SelChallenge,
      SelSequence, SelSnapshot, SelEscTimer:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  assign key_needed = (sel == SelRefLock) || (sel == SelCfg) || (sel == SelCrcRef) ||
                      (sel == SelArm);

  always_comb begin
    unique case (sel)
      SelCfg:    group_locked = lock_q[cfg_group(cfg_index)];
      SelCrcRef: group_locked = lock_q[RefLockCrc];
      default:   group_locked = 1'b0;
    endcase
  end

  assign new_ticks = req_i.wdata[TickW-1:0];

  always_comb begin
    value_ok = 1'b1;
    if (sel == SelCfg) begin
      unique case (32'(cfg_index))
        CfgWdgOpen: value_ok = (new_ticks <= cfg_q[CfgWdgClose][TickW-1:0]);
        CfgWdgClose:
        value_ok = (new_ticks >= CloseMin) && (new_ticks <= CloseMax) &&
                   (cfg_q[CfgWdgOpen][TickW-1:0] <= new_ticks);
        CfgEscDelay: value_ok = (req_i.wdata[EscDelayW-1:0] != '0);
        CfgRstPulse: value_ok = (req_i.wdata[RstPulseW-1:0] != '0);
        CfgChalSeed: value_ok = !HAS_CHAL_RESP || (req_i.wdata != '0);
        default: value_ok = 1'b1;
      endcase
    end
  end

  assign write_ok = (sel != SelNone) && !read_only && !group_locked && value_ok &&
                    !(key_needed && !req_i.bundle.key_ok);
  assign accept = write && write_ok;

  assign recover_key1 = (req_i.wdata == RecoverKey1);
  assign recover_key2 = (req_i.wdata == RecoverKey2) && recover_first_q;

  // ==========================================================================
  // Lock, configuration and CRC reference
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q    <= '0;
      crc_ref_q <= '0;
    end else if (accept) begin
      if (sel == SelRefLock) begin
        lock_q <= lock_q | req_i.wdata[LockW-1:0];
      end
      if (sel == SelCrcRef) begin
        crc_ref_q <= req_i.wdata;
      end
    end
  end

  for (genvar index = 0; index < CfgWords; index++) begin : g_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[index] <= cfg_reset(index);
      end else if (accept && (sel == SelCfg) && (cfg_index == CfgIndexW'(index))) begin
        cfg_q[index] <= req_i.wdata & cfg_mask(index);
      end
    end
  end

  // ==========================================================================
  // Recovery sequence
  // ==========================================================================

  // Any other reference write between the two keys restarts the sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recover_first_q <= 1'b0;
    end else if (write) begin
      recover_first_q <= (sel == SelRecover) && recover_key1;
    end
  end

  // ==========================================================================
  // Requests to the watchdog and escalation
  // ==========================================================================

  assign kick_o = write && (sel == SelKick);
  assign kick_data_o = req_i.wdata;
  assign arm_o = accept && (sel == SelArm) && (req_i.wdata == ArmKey);
  assign recover_o = write && (sel == SelRecover) && recover_key2;
  assign seed_valid_o  = accept && (sel == SelCfg) && (cfg_index == CfgIndexW'(CfgChalSeed)) &&
                         HAS_CHAL_RESP;
  assign seed_o = req_i.wdata;
  assign bundle_o = req_i.bundle;
  assign cause_clear_o = (write && (sel == SelCause)) ? req_i.wdata[RefCauseW-1:0] : '0;

  // ==========================================================================
  // Configuration CRC
  // ==========================================================================

  logic             crc_restart;
  logic             lock_sets_bit;
  logic [DataW-1:0] crc_value;
  logic             crc_valid;
  logic             crc_match;
  logic             crc_good;

  // A REF_LOCK rewrite that sets no new bit leaves the pass running
  assign lock_sets_bit = |(req_i.wdata[LockW-1:0] & ~lock_q);
  assign crc_restart = accept && ((sel == SelCfg) || (sel == SelCrcRef) ||
                                  ((sel == SelRefLock) && lock_sets_bit));

  tks_crc_scan #(
      .WORDS          (CfgWords),
      .WORDS_PER_CYCLE(CfgWords)
  ) u_crc_scan (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .words_i  (cfg_q),
      .restart_i(crc_restart),
      .value_o  (crc_value),
      .valid_o  (crc_valid)
  );

  assign crc_match   = (crc_value == crc_ref_q);
  assign crc_good    = crc_valid && crc_match;
  assign locked_o    = &lock_q;
  assign crc_good_o  = crc_good;
  assign crc_fault_o = locked_o && crc_valid && !crc_match;

  // ==========================================================================
  // Response
  // ==========================================================================

  logic [DataW-1:0] read_data;
  logic [DataW-1:0] esc_status_word;
  logic             error;

  assign esc_status_word = {
    24'h0, lock_q[RefLockWdg], sys_fault_i, sys_ready_i, rst_req_i, ref_en_i, esc_state_i
  };

  always_comb begin
    unique case (sel)
      SelRefId:     read_data = RefBlockId;
      SelRefLock:   read_data = {28'h0, lock_q};
      SelCfg:       read_data = cfg_q[cfg_index];
      SelCrcRef:    read_data = crc_ref_q;
      SelCrcValue:  read_data = crc_value;
      SelCrcStatus: read_data = {30'h0, crc_valid, crc_good};
      SelCause:     read_data = DataW'(record_i);
      SelEscStatus: read_data = esc_status_word;
      SelWdgCount:  read_data = DataW'(wdg_count_i);
      SelChallenge: read_data = HAS_CHAL_RESP ? challenge_i : '0;
      SelSequence:  read_data = HAS_CHAL_RESP ? sequence_i : '0;
      SelSnapshot:  read_data = HAS_CHAL_RESP ? snapshot_i : '0;
      SelEscTimer:  read_data = esc_timer_i;
      default:      read_data = '0;
    endcase
  end

  always_comb begin
    if (!req_i.write) begin
      error = (sel == SelNone);
    end else begin
      unique case (sel)
        SelKick:    error = kick_refused_i;
        SelArm:     error = !(arm_o && arm_ok_i);
        SelRecover: error = !(recover_key1 || (recover_key2 && recover_ok_i));
        default:    error = !write_ok;
      endcase
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.error = error;
    if (!req_i.write && !error) begin
      rsp_o.rdata = read_data;
    end
  end

  assign wdg_enable_o = lock_q[RefLockWdg];

  assign wdg_cfg_o = '{
          prescale: cfg_q[CfgPrescale][PrescaleW-1:0],
          open_ticks: cfg_q[CfgWdgOpen][TickW-1:0],
          close_ticks: cfg_q[CfgWdgClose][TickW-1:0]
      };

  assign esc_cfg_o = '{
          esc_delay: cfg_q[CfgEscDelay][EscDelayW-1:0],
          rst_pulse: cfg_q[CfgRstPulse][RstPulseW-1:0]
      };

  assign sysclk_cfg_o = '{
          interval: cfg_q[CfgSysclkInterval][15:0],
          min_count: cfg_q[CfgSysclkMin][19:0],
          max_count: cfg_q[CfgSysclkMax][19:0]
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_lock_monotonic, clk_i, rst_ni, (lock_q & $past(lock_q)) == $past(lock_q))
  `TKS_ASSERT(a_protected_needs_key, clk_i, rst_ni, (accept && key_needed) |-> req_i.bundle.key_ok)
  `TKS_ASSERT(a_locked_group_refused, clk_i, rst_ni, accept |-> !group_locked)
  `TKS_ASSERT(a_one_request, clk_i, rst_ni, $onehot0({kick_o, arm_o, recover_o, seed_valid_o,
                                                      |cause_clear_o}))
  `TKS_ASSERT(a_recover_after_first, clk_i, rst_ni, recover_o |-> recover_first_q)
  `TKS_ASSERT_KNOWN(a_response_known, clk_i, rst_ni, req_valid_i ? rsp_o.error : 1'b0)

endmodule
