// ============================================================================
// tks_regfile.sv : APB4 slave and system register bank
// ============================================================================

`include "tks_assert.svh"

module tks_regfile
  import tks_pkg::*;
#(
    parameter int unsigned SAMPLE_W      = 18,
    parameter bit          HAS_DIVERSE   = 1'b1,
    parameter bit          HAS_CHAL_RESP = 1'b1,
    parameter bit          HAS_ENC1      = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // APB4
    input  logic           [    AddrW-1:0] paddr_i,
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic           [    DataW-1:0] pwdata_i,
    input  logic           [          3:0] pstrb_i,
    input  logic           [          2:0] pprot_i,
    output logic                           pready_o,
    output logic           [    DataW-1:0] prdata_o,
    output logic                           pslverr_o,
    // Bridge
    output logic                           bridge_sel_o,
    output ref_req_t                       bridge_req_o,
    input  logic                           bridge_ready_i,
    input  ref_rsp_t                       bridge_rsp_i,
    input  logic                           bridge_late_i,
    input  logic           [    AddrW-1:0] bridge_late_addr_i,
    input  logic                           bridge_timeout_i,
    input  logic                           bridge_in_step_i,
    input  logic                           ref_in_reset_i,
    input  logic                           refclk_ok_i,
    // Configuration and commands
    output enc_cfg_t                       enc_cfg_o         [2],
    output motion_cfg_t                    motion_cfg_o,
    output mon_cfg_t                       mon_cfg_o,
    output logic           [         31:0] zone_center_o,
    output motion_cmd_t                    motion_cmd_o,
    input  motion_status_t                 motion_status_i,
    output logic           [          1:0] drive_cmd_o,
    output logic                           sw_trip_o,
    output logic           [SysCauseW-1:0] cause_clear_o,
    output logic                           nmi_clear_o,
    // Status
    input  logic           [SysCauseW-1:0] record_i,
    input  logic                           record_empty_i,
    input  logic                           nmi_i,
    input  logic                           armed_i,
    input  logic                           stage_i,
    input  logic                           door_open_i,
    input  logic           [          1:0] pin_brake_i,
    input  logic           [          1:0] pin_chain_i,
    input  logic           [          1:0] fb_brake_i,
    input  logic           [          1:0] fb_chain_i,
    output logic                           crc_fault_o,
    output logic                           zone_fault_o,
    output logic                           sys_ready_o,
    output logic                           mon_locked_o
);

  // ==========================================================================
  // Build options
  // ==========================================================================

  localparam bit HasChannelB = HAS_DIVERSE || HAS_ENC1;

  // ==========================================================================
  // Configuration words in CRC order
  // ==========================================================================

  localparam int unsigned CfgWords = 30;
  localparam int unsigned CfgIndexW = 5;
  localparam int unsigned EncWords = 7;
  localparam int unsigned CfgEncCtrl = 0;
  localparam int unsigned CfgEnc0 = 1;
  localparam int unsigned CfgEnc1 = CfgEnc0 + EncWords;
  localparam int unsigned CfgMotion = CfgEnc1 + EncWords;
  localparam int unsigned CfgMon = CfgMotion + 8;

  // Word positions inside a group
  localparam int unsigned EncWordSinOfs = 0;
  localparam int unsigned EncWordCosOfs = 1;
  localparam int unsigned EncWordGain = 2;
  localparam int unsigned EncWordAmpMin = 3;
  localparam int unsigned EncWordAmpMax = 4;
  localparam int unsigned EncWordInvLimit = 5;
  localparam int unsigned EncWordStaleLimit = 6;

  localparam int unsigned MotionWordSpeedK = 0;
  localparam int unsigned MotionWordOverspeed = 1;
  localparam int unsigned MotionWordStandstill = 2;
  localparam int unsigned MotionWordRatio = 3;
  localparam int unsigned MotionWordXcOffset = 4;
  localparam int unsigned MotionWordXcTol = 5;
  localparam int unsigned MotionWordXcDebounce = 6;
  localparam int unsigned MotionWordZoneHalf = 7;

  localparam int unsigned MonWordSettle = 0;
  localparam int unsigned MonWordInterval = 1;
  localparam int unsigned MonWordMin = 2;
  localparam int unsigned MonWordMax = 3;
  localparam int unsigned MonWordMiss = 4;
  localparam int unsigned MonWordBackupDelay = 5;
  localparam int unsigned MonWordBackupPulse = 6;

  function automatic logic [AddrW-1:0] cfg_addr(int unsigned index);
    logic [AddrW-1:0] addr;
    if (index == CfgEncCtrl) begin
      addr = RegEncCtrl;
    end else if (index < CfgEnc1) begin
      addr = RegEnc0Base + AddrW'(4 * (index - CfgEnc0));
    end else if (index < CfgMotion) begin
      addr = RegEnc1Base + AddrW'(4 * (index - CfgEnc1));
    end else if (index < CfgMon) begin
      addr = RegSpeedK + AddrW'(4 * (index - CfgMotion));
    end else begin
      addr = RegSettle + AddrW'(4 * (index - CfgMon));
    end
    return addr;
  endfunction

  function automatic sys_lock_e cfg_group(int unsigned index);
    sys_lock_e group;
    if (index < CfgMotion) begin
      group = SysLockEnc;
    end else if (index < CfgMon) begin
      group = SysLockMotion;
    end else begin
      group = SysLockMon;
    end
    return group;
  endfunction

  // Writable bits, zero for the words of an absent unit
  function automatic int unsigned enc_word(int unsigned index);
    return (index < CfgEnc1) ? index - CfgEnc0 : index - CfgEnc1;
  endfunction

  function automatic logic [DataW-1:0] cfg_mask(int unsigned index);
    logic [DataW-1:0] mask;
    if (index == CfgEncCtrl) begin
      mask = HAS_ENC1 ? 32'h0000_0003 : 32'h0000_0001;
    end else if (index < CfgMotion) begin
      unique case (enc_word(
          index
      ))
        EncWordSinOfs:   mask = 32'h00FF_FFFF;
        EncWordCosOfs:   mask = 32'h00FF_FFFF;
        EncWordGain:     mask = 32'hFFFF_FFFF;
        EncWordAmpMin:   mask = 32'h0003_FFFF;
        EncWordAmpMax:   mask = 32'h0003_FFFF;
        EncWordInvLimit: mask = 32'h0000_FFFF;
        default:         mask = 32'h00FF_FFFF;
      endcase
      if ((index >= CfgEnc1) && !HAS_ENC1) begin
        mask = '0;
      end
    end else if (index < CfgMon) begin
      unique case (index - CfgMotion)
        MotionWordSpeedK:     mask = 32'h0000_000F;
        MotionWordXcTol:      mask = HasChannelB ? 32'h0000_FFFF : '0;
        MotionWordXcDebounce: mask = HasChannelB ? 32'h0000_FFFF : '0;
        MotionWordRatio:      mask = HasChannelB ? 32'hFFFF_FFFF : '0;
        MotionWordXcOffset:   mask = HasChannelB ? 32'hFFFF_FFFF : '0;
        default:              mask = 32'hFFFF_FFFF;
      endcase
    end else begin
      unique case (index - CfgMon)
        MonWordMiss:        mask = 32'h0000_00FF;
        MonWordBackupDelay: mask = 32'hFFFF_FFFF;
        default:            mask = 32'h0000_FFFF;
      endcase
    end
    return mask;
  endfunction

  function automatic logic [DataW-1:0] cfg_reset(int unsigned index);
    logic [DataW-1:0] value;
    if (index == CfgEncCtrl) begin
      value = '0;
    end else if (index < CfgMotion) begin
      unique case (enc_word(
          index
      ))
        EncWordGain:       value = 32'h8000_8000;
        EncWordAmpMin:     value = 32'h0000_4000;
        EncWordAmpMax:     value = 32'h0001_8000;
        EncWordInvLimit:   value = 32'd4;
        EncWordStaleLimit: value = 32'h00FF_FFFF;
        default:           value = '0;
      endcase
    end else if (index < CfgMon) begin
      unique case (index - CfgMotion)
        MotionWordSpeedK:     value = 32'd4;
        MotionWordOverspeed:  value = 32'hFFFF_FFFF;
        MotionWordStandstill: value = 32'h0001_0000;
        MotionWordRatio:      value = 32'h0100_0000;
        MotionWordXcDebounce: value = 32'd4;
        default:              value = '0;
      endcase
    end else begin
      unique case (index - CfgMon)
        MonWordSettle:      value = 32'(MonCfgReset.settle);
        MonWordInterval:    value = 32'(MonCfgReset.refclk_interval);
        MonWordMin:         value = 32'(MonCfgReset.refclk_min);
        MonWordMax:         value = 32'(MonCfgReset.refclk_max);
        MonWordMiss:        value = 32'(MonCfgReset.refclk_miss);
        MonWordBackupDelay: value = MonCfgReset.backup_delay;
        MonWordBackupPulse: value = 32'(MonCfgReset.backup_pulse);
        default:            value = '0;
      endcase
    end
    return value & cfg_mask(index);
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelHwcfg,
    SelKey,
    SelLock,
    SelErr,
    SelLateAddr,
    SelCmd,
    SelSwTrip,
    SelCause,
    SelNmi,
    SelStatus,
    SelPinStatus,
    SelCrcRef,
    SelCrcValue,
    SelCrcStatus,
    SelZoneCenter,
    SelMotionCmd,
    SelPresetA,
    SelPresetB,
    SelPosA,
    SelPosB,
    SelSpeedA,
    SelSpeedB,
    SelXcDiff,
    SelAlignAdj,
    SelAngleA,
    SelAngleB,
    SelCfg,
    SelRef
  } reg_sel_e;

  typedef struct packed {
    reg_sel_e             sel;
    logic [CfgIndexW-1:0] cfg_index;
    logic                 write;
    logic                 strobe_ok;
    logic                 key_needed;
    logic [2:0]           motion_bits;
  } apb_setup_t;

  function automatic reg_sel_e decode_sel(logic [AddrW-1:0] addr);
    reg_sel_e sel;
    unique case (addr)
      RegId:         sel = SelId;
      RegHwcfg:      sel = SelHwcfg;
      RegKey:        sel = SelKey;
      RegLock:       sel = SelLock;
      RegErr:        sel = SelErr;
      RegLateAddr:   sel = SelLateAddr;
      RegCmd:        sel = SelCmd;
      RegSwTrip:     sel = SelSwTrip;
      RegCause:      sel = SelCause;
      RegNmi:        sel = SelNmi;
      RegStatus:     sel = SelStatus;
      RegPinStatus:  sel = SelPinStatus;
      RegCrcRef:     sel = SelCrcRef;
      RegCrcValue:   sel = SelCrcValue;
      RegCrcStatus:  sel = SelCrcStatus;
      RegZoneCenter: sel = SelZoneCenter;
      RegMotionCmd:  sel = SelMotionCmd;
      RegPresetA:    sel = SelPresetA;
      RegPresetB:    sel = SelPresetB;
      RegPosA:       sel = SelPosA;
      RegPosB:       sel = SelPosB;
      RegSpeedA:     sel = SelSpeedA;
      RegSpeedB:     sel = SelSpeedB;
      RegXcDiff:     sel = SelXcDiff;
      RegAlignAdj:   sel = SelAlignAdj;
      RegAngleA:     sel = SelAngleA;
      RegAngleB:     sel = SelAngleB;
      default:       sel = SelNone;
    endcase
    for (int index = 0; index < CfgWords; index++) begin
      if (addr == cfg_addr(index)) begin
        sel = SelCfg;
      end
    end
    if (addr[AddrW-1]) begin
      sel = SelRef;
    end
    return sel;
  endfunction

  function automatic logic [CfgIndexW-1:0] decode_cfg_index(logic [AddrW-1:0] addr);
    logic [CfgIndexW-1:0] result;
    result = '0;
    for (int index = 0; index < CfgWords; index++) begin
      if (addr == cfg_addr(index)) begin
        result = CfgIndexW'(index);
      end
    end
    return result;
  endfunction

  // Protected registers of both banks, the key being shared
  function automatic logic decode_key_needed(logic [AddrW-1:0] addr, reg_sel_e sel);
    logic needed;
    unique case (sel)
      SelLock, SelCmd, SelCrcRef, SelZoneCenter, SelMotionCmd, SelPresetA, SelPresetB, SelCfg:
      needed = 1'b1;
      SelRef:
      needed = (addr == RegRefLock) || (addr == RegRefCrcRef) || (addr == RegArm) ||
               ((addr >= RegPrescale) && (addr <= RegChalSeed) && (addr[1:0] == 2'b00));
      default: needed = 1'b0;
    endcase
    return needed;
  endfunction

  // APB holds the request stable from the setup phase to the end of the
  // access, so the decode is registered at the setup edge. This keeps the
  // address and strobe decode off the paddr_i to prdata_o/pslverr_o path.
  apb_setup_t setup_q;
  apb_setup_t setup_d;

  always_comb begin
    setup_d.sel         = decode_sel(paddr_i);
    setup_d.cfg_index   = decode_cfg_index(paddr_i);
    setup_d.write       = pwrite_i;
    setup_d.strobe_ok   = (pstrb_i == 4'hF);
    setup_d.key_needed  = decode_key_needed(paddr_i, setup_d.sel);
    setup_d.motion_bits = pwdata_i[2:0];
  end

  always_ff @(posedge clk_i) begin
    if (!penable_i) begin
      setup_q <= setup_d;
    end
  end

  // ==========================================================================
  // Access phase
  // ==========================================================================

  logic access;
  logic hold_q;
  logic sys_access;
  logic ref_access;
  logic first_cycle;
  logic bridge_wait_q;
  logic key_pending_q;
  logic key_use;
  logic write_ok;
  logic sys_error;
  logic accept;
  logic ref_local_error;
  logic [DataW-1:0] read_data;

  // A requester that keeps the access phase up after PREADY (one being reset
  // mid-transfer, for example) must not start a second transfer without a
  // setup phase, so those cycles are held off until PENABLE falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= psel_i && penable_i && (pready_o || hold_q);
    end
  end

  // An access while the domain is still in reset is refused, so that no
  // command pulse can reach the fault record, which keeps running.
  assign access      = psel_i && penable_i && !hold_q;
  assign sys_access  = access && rst_ni && (setup_q.sel != SelRef);
  assign ref_access  = access && rst_ni && (setup_q.sel == SelRef);
  assign first_cycle = !bridge_wait_q;

  // Unlock consumed by every protected write, accepted or not
  assign key_use     = access && rst_ni && first_cycle && setup_q.write && setup_q.key_needed;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [DataW-1:0] cfg_q             [CfgWords];
  logic [LockW-1:0] lock_q;
  logic [      2:0] err_q;
  logic [AddrW-1:0] late_addr_q;
  logic [      1:0] cmd_q;
  logic [DataW-1:0] crc_ref_q;
  logic [     31:0] zone_center_q;
  logic [     31:0] zone_center_inv_q;
  logic [     31:0] preset_a_q;
  logic [     31:0] preset_b_q;
  logic             sw_trip_q;
  logic             preset_a_strobe_q;
  logic             preset_b_strobe_q;
  logic             align_strobe_q;
  logic             sys_ready_q;

  logic             bank_locked;
  logic [DataW-1:0] crc_value;
  logic             crc_valid;
  logic             crc_match;
  logic             crc_good;
  logic             crc_restart;
  logic             group_locked;
  logic             read_only;
  logic             motion_refused;
  logic             preset_request;
  logic             align_allowed;
  logic             align_in_range_d;
  logic             align_in_range_q;
  logic [  DataW:0] align_sum;
  logic             lock_sets_bit;

  assign bank_locked = &lock_q;

  // ==========================================================================
  // Write checks
  // ==========================================================================

  always_comb begin
    unique case (setup_q.sel)
      SelId, SelHwcfg, SelLateAddr, SelStatus, SelPinStatus, SelCrcValue, SelCrcStatus,
      SelPosA, SelPosB, SelSpeedA, SelSpeedB, SelXcDiff, SelAlignAdj, SelAngleA, SelAngleB:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  always_comb begin
    unique case (setup_q.sel)
      SelCfg:    group_locked = lock_q[cfg_group(32'(setup_q.cfg_index))];
      SelCrcRef: group_locked = lock_q[SysLockCrc];
      default:   group_locked = 1'b0;
    endcase
  end

  assign preset_request = setup_q.motion_bits[0] || (setup_q.motion_bits[1] && HasChannelB);

  // A saturated XC_DIFF or a wrapping ALIGN_ADJ sum would leave the next
  // difference nonzero, so either refuses the command. The check is
  // registered to keep the 33-bit add off the motion_status_i to pslverr_o
  // path, so the access cycle sees the values of the setup cycle.
  assign align_sum = {motion_status_i.align_adj[DataW-1], motion_status_i.align_adj} +
                     {motion_status_i.xc_diff[DataW-1], motion_status_i.xc_diff};
  assign align_in_range_d = (motion_status_i.xc_diff != 32'h7FFF_FFFF) &&
                            (motion_status_i.xc_diff != 32'h8000_0000) &&
                            (align_sum[DataW] == align_sum[DataW-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_in_range_q <= 1'b0;
    end else begin
      align_in_range_q <= align_in_range_d;
    end
  end

  assign align_allowed = HasChannelB && motion_status_i.referenced_a &&
                         motion_status_i.referenced_b && motion_status_i.standstill &&
                         align_in_range_q;
  assign motion_refused = (preset_request && armed_i) || (setup_q.motion_bits[2] && !align_allowed);

  always_comb begin
    write_ok = setup_q.strobe_ok && !read_only && !group_locked;
    if (setup_q.key_needed && !key_pending_q) begin
      write_ok = 1'b0;
    end
    if ((setup_q.sel == SelZoneCenter) && door_open_i) begin
      write_ok = 1'b0;
    end
    if ((setup_q.sel == SelMotionCmd) && motion_refused) begin
      write_ok = 1'b0;
    end
  end

  assign sys_error = (setup_q.sel == SelNone) || (setup_q.write && !write_ok);
  assign accept    = sys_access && setup_q.write && !sys_error;

  // ==========================================================================
  // Key and lock
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_pending_q <= 1'b0;
    end else if (key_use) begin
      key_pending_q <= 1'b0;
    end else if (accept && (setup_q.sel == SelKey)) begin
      key_pending_q <= (pwdata_i == UnlockKey);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= '0;
    end else if (accept && (setup_q.sel == SelLock) && lock_sets_bit) begin
      lock_q <= lock_q | pwdata_i[LockW-1:0];
    end
  end

  // ==========================================================================
  // Configuration words
  // ==========================================================================

  for (genvar index = 0; index < CfgWords; index++) begin : g_cfg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q[index] <= cfg_reset(index);
      end else if (accept && (setup_q.sel == SelCfg) &&
                   (setup_q.cfg_index == CfgIndexW'(index))) begin
        cfg_q[index] <= pwdata_i & cfg_mask(index);
      end
    end
  end

  // ==========================================================================
  // Control and runtime registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q             <= '0;
      crc_ref_q         <= '0;
      zone_center_q     <= '0;
      zone_center_inv_q <= '1;
      preset_a_q        <= '0;
      preset_b_q        <= '0;
    end else if (accept) begin
      unique case (setup_q.sel)
        SelCmd:     cmd_q <= pwdata_i[1:0];
        SelCrcRef:  crc_ref_q <= pwdata_i;
        SelZoneCenter: begin
          zone_center_q     <= pwdata_i;
          zone_center_inv_q <= ~pwdata_i;
        end
        SelPresetA: preset_a_q <= pwdata_i;
        SelPresetB: preset_b_q <= HasChannelB ? pwdata_i : '0;
        default:    ;
      endcase
    end
  end

  // Strobes leave one cycle after the accepting edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_trip_q         <= 1'b0;
      preset_a_strobe_q <= 1'b0;
      preset_b_strobe_q <= 1'b0;
      align_strobe_q    <= 1'b0;
    end else begin
      sw_trip_q         <= accept && (setup_q.sel == SelSwTrip) && pwdata_i[0];
      preset_a_strobe_q <= accept && (setup_q.sel == SelMotionCmd) && pwdata_i[0];
      preset_b_strobe_q <= accept && (setup_q.sel == SelMotionCmd) && pwdata_i[1] && HasChannelB;
      align_strobe_q    <= accept && (setup_q.sel == SelMotionCmd) && pwdata_i[2];
    end
  end

  // ==========================================================================
  // Error status
  // ==========================================================================

  logic [2:0] err_clear;

  assign err_clear = (accept && (setup_q.sel == SelErr)) ? pwdata_i[2:0] : 3'b000;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q       <= '0;
      late_addr_q <= '0;
    end else begin
      err_q[0] <= (err_q[0] && !err_clear[0]) || (key_use && !key_pending_q);
      err_q[1] <= (err_q[1] && !err_clear[1]) || bridge_late_i;
      err_q[2] <= (err_q[2] && !err_clear[2]) || bridge_timeout_i;
      if (bridge_late_i) begin
        late_addr_q <= bridge_late_addr_i;
      end
    end
  end

  // ==========================================================================
  // Configuration CRC
  // ==========================================================================

  // A LOCK rewrite that sets no new bit must not restart the pass, because
  // GOOD would drop for a pass and take the system-ready level with it.
  assign lock_sets_bit = |(pwdata_i[LockW-1:0] & ~lock_q);
  assign crc_restart = accept && ((setup_q.sel == SelCfg) || (setup_q.sel == SelCrcRef) ||
                                  ((setup_q.sel == SelLock) && lock_sets_bit));

  tks_crc_scan #(
      .WORDS          (CfgWords),
      .WORDS_PER_CYCLE(4)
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
  assign crc_fault_o = bank_locked && crc_valid && !crc_match;

  // ==========================================================================
  // System ready
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_ready_q <= 1'b0;
    end else begin
      sys_ready_q <= bank_locked && crc_good && motion_status_i.referenced_a &&
                     (motion_status_i.referenced_b || !HasChannelB);
    end
  end

  assign sys_ready_o  = sys_ready_q;
  assign mon_locked_o = lock_q[SysLockMon];

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [DataW-1:0] status_word;
  logic [DataW-1:0] pin_word;
  logic [DataW-1:0] hwcfg_word;

  assign status_word = {
    20'h0,
    bridge_in_step_i,
    motion_status_i.standstill,
    door_open_i,
    motion_status_i.referenced_b && HasChannelB,
    motion_status_i.referenced_a,
    crc_good,
    bank_locked,
    refclk_ok_i,
    ref_in_reset_i,
    sys_ready_q,
    stage_i,
    armed_i
  };

  assign pin_word = {24'h0, fb_chain_i, fb_brake_i, pin_chain_i, pin_brake_i};

  assign hwcfg_word = {21'h0, HAS_ENC1, HAS_CHAL_RESP, HAS_DIVERSE, 3'b000, 5'(SAMPLE_W)};

  always_comb begin
    unique case (setup_q.sel)
      SelId:         read_data = BlockId;
      SelHwcfg:      read_data = hwcfg_word;
      SelKey:        read_data = {31'h0, key_pending_q};
      SelLock:       read_data = {28'h0, lock_q};
      SelErr:        read_data = {29'h0, err_q};
      SelLateAddr:   read_data = {20'h0, late_addr_q};
      SelCmd:        read_data = {30'h0, cmd_q};
      SelCause:      read_data = DataW'(record_i);
      SelNmi:        read_data = {31'h0, nmi_i};
      SelStatus:     read_data = status_word;
      SelPinStatus:  read_data = pin_word;
      SelCrcRef:     read_data = crc_ref_q;
      SelCrcValue:   read_data = crc_value;
      SelCrcStatus:  read_data = {30'h0, crc_valid, crc_good};
      SelZoneCenter: read_data = zone_center_q;
      SelPresetA:    read_data = preset_a_q;
      SelPresetB:    read_data = preset_b_q;
      SelPosA:       read_data = motion_status_i.pos_a;
      SelPosB:       read_data = HasChannelB ? motion_status_i.pos_b : '0;
      SelSpeedA:     read_data = motion_status_i.speed_a;
      SelSpeedB:     read_data = HasChannelB ? motion_status_i.speed_b : '0;
      SelXcDiff:     read_data = HasChannelB ? motion_status_i.xc_diff : '0;
      SelAlignAdj:   read_data = HasChannelB ? motion_status_i.align_adj : '0;
      SelAngleA:     read_data = motion_status_i.angle_a;
      SelAngleB:     read_data = HasChannelB ? motion_status_i.angle_b : '0;
      SelCfg:        read_data = cfg_q[setup_q.cfg_index];
      default:       read_data = '0;
    endcase
  end

  // ==========================================================================
  // Reference bank access
  // ==========================================================================

  // The request carries no strobes, so a partial write is refused here
  assign ref_local_error = setup_q.write && !setup_q.strobe_ok;
  assign bridge_sel_o    = ref_access && !ref_local_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bridge_wait_q <= 1'b0;
    end else begin
      bridge_wait_q <= bridge_sel_o && !bridge_ready_i;
    end
  end

  always_comb begin
    bridge_req_o                     = '0;
    bridge_req_o.addr                = paddr_i;
    bridge_req_o.write               = setup_q.write;
    bridge_req_o.wdata               = pwdata_i;
    bridge_req_o.bundle.record_empty = record_empty_i;
    bridge_req_o.bundle.bank_locked  = bank_locked;
    bridge_req_o.bundle.crc_good     = crc_good;
    bridge_req_o.bundle.key_ok       = setup_q.write && setup_q.key_needed && key_pending_q;
  end

  // ==========================================================================
  // APB response
  // ==========================================================================

  always_comb begin
    pready_o  = 1'b1;
    pslverr_o = 1'b0;
    prdata_o  = '0;
    if (!rst_ni || hold_q) begin
      pslverr_o = 1'b1;
    end else if (setup_q.sel == SelRef) begin
      pready_o  = ref_local_error || bridge_ready_i;
      pslverr_o = ref_local_error || bridge_rsp_i.error;
      if (!pslverr_o && !setup_q.write) begin
        prdata_o = bridge_rsp_i.rdata;
      end
    end else begin
      // The setup decode is reloaded in every cycle with PENABLE low, so the
      // read mux follows PADDR while idle. The access is gated at the final
      // AND and not at the mux, which is on the worst setup path after layout.
      pslverr_o = sys_error;
      if (psel_i && penable_i && !sys_error && !setup_q.write) begin
        prdata_o = read_data;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  for (genvar encoder = 0; encoder < 2; encoder++) begin : g_enc_cfg
    localparam int unsigned Base = (encoder == 0) ? CfgEnc0 : CfgEnc1;
    if ((encoder == 0) || HAS_ENC1) begin : g_present
      assign enc_cfg_o[encoder] = '{
              enable: cfg_q[CfgEncCtrl][encoder],
              sin_offset: cfg_q[Base+EncWordSinOfs][OffsetW-1:0],
              cos_offset: cfg_q[Base+EncWordCosOfs][OffsetW-1:0],
              sin_gain: cfg_q[Base+EncWordGain][GainW-1:0],
              cos_gain: cfg_q[Base+EncWordGain][2*GainW-1:GainW],
              amp_min: cfg_q[Base+EncWordAmpMin][AmpW-1:0],
              amp_max: cfg_q[Base+EncWordAmpMax][AmpW-1:0],
              invalid_limit: cfg_q[Base+EncWordInvLimit][15:0],
              stale_limit: cfg_q[Base+EncWordStaleLimit][StaleW-1:0]
          };
    end else begin : g_absent
      assign enc_cfg_o[encoder] = '0;
    end
  end

  assign motion_cfg_o = '{
          speed_k: cfg_q[CfgMotion+MotionWordSpeedK][SpeedKW-1:0],
          overspeed: cfg_q[CfgMotion+MotionWordOverspeed],
          standstill: cfg_q[CfgMotion+MotionWordStandstill],
          ratio: cfg_q[CfgMotion+MotionWordRatio],
          xc_offset: cfg_q[CfgMotion+MotionWordXcOffset],
          xc_tol: cfg_q[CfgMotion+MotionWordXcTol][15:0],
          xc_debounce: cfg_q[CfgMotion+MotionWordXcDebounce][15:0],
          zone_half: cfg_q[CfgMotion+MotionWordZoneHalf]
      };

  assign mon_cfg_o = '{
          settle: cfg_q[CfgMon+MonWordSettle][15:0],
          refclk_interval: cfg_q[CfgMon+MonWordInterval][15:0],
          refclk_min: cfg_q[CfgMon+MonWordMin][15:0],
          refclk_max: cfg_q[CfgMon+MonWordMax][15:0],
          refclk_miss: cfg_q[CfgMon+MonWordMiss][7:0],
          backup_delay: cfg_q[CfgMon+MonWordBackupDelay],
          backup_pulse: cfg_q[CfgMon+MonWordBackupPulse][15:0]
      };

  assign motion_cmd_o = '{
          preset_a: preset_a_strobe_q,
          preset_b: preset_b_strobe_q,
          align: align_strobe_q,
          preset_a_value: preset_a_q,
          preset_b_value: preset_b_q
      };

  assign zone_center_o = zone_center_q;
  assign zone_fault_o = (zone_center_q != ~zone_center_inv_q);
  assign drive_cmd_o = cmd_q;
  assign sw_trip_o = sw_trip_q;
  assign cause_clear_o = (accept && (setup_q.sel == SelCause)) ? pwdata_i[SysCauseW-1:0] : '0;
  assign nmi_clear_o = accept && (setup_q.sel == SelNmi) && pwdata_i[0];

  logic any_strobe;
  assign any_strobe = sw_trip_q || preset_a_strobe_q || preset_b_strobe_q || align_strobe_q;

  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // APB4 requester
  // PSEL falling without PREADY is not flagged. The requester shares
  // rst_sys_ni and leaves the access at once, two cycles before rst_ni here
  // asserts, so only the setup and stability rules are checked.
  `TKS_ASSERT(a_apb_enable_needs_sel, clk_i, rst_ni, penable_i |-> psel_i)
  `TKS_ASSERT(a_apb_single_setup, clk_i, rst_ni, (psel_i && !penable_i) |=> (!psel_i || penable_i))
  `TKS_ASSERT(a_apb_request_stable, clk_i, rst_ni,
              (psel_i && !(penable_i && pready_o)) |=> (!psel_i || $stable
              ({paddr_i, pwrite_i, pwdata_i, pstrb_i})))
  `TKS_ASSERT_KNOWN(a_apb_response_known, clk_i, rst_ni,
                    psel_i && penable_i ? {pready_o, pslverr_o} : 2'b00)
  `TKS_ASSERT(a_read_data_quiet, clk_i, rst_ni,
              !(psel_i && penable_i && !pwrite_i) |-> (prdata_o == '0))

  // System bank answers at once
  `TKS_ASSERT(a_sys_no_wait, clk_i, rst_ni, sys_access |-> pready_o)
  `TKS_ASSERT(a_bridge_sel_ref_only, clk_i, rst_ni, bridge_sel_o |-> (setup_q.sel == SelRef))
  `TKS_ASSERT(a_bridge_wait_in_access, clk_i, rst_ni, (bridge_wait_q && psel_i) |-> ref_access)

  // Key and lock
  `TKS_ASSERT(a_key_consumed, clk_i, rst_ni, key_use |=> !key_pending_q)
  `TKS_ASSERT(a_key_needed_for_protected, clk_i, rst_ni,
              (accept && setup_q.key_needed) |-> key_pending_q)
  `TKS_ASSERT(a_lock_monotonic, clk_i, rst_ni, (lock_q & $past(lock_q)) == $past(lock_q))
  `TKS_ASSERT(a_locked_group_unchanged, clk_i, rst_ni, accept |-> !group_locked)

  // Side effects only from accepted writes
  `TKS_ASSERT(a_cause_clear_accepted, clk_i, rst_ni,
              (|cause_clear_o) |-> (accept && (setup_q.sel == SelCause)))
  `TKS_ASSERT(a_strobes_one_cycle, clk_i, rst_ni, any_strobe |=> !any_strobe)

endmodule
