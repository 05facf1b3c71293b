// ============================================================================
// tks_pkg.sv : shared types, register map and CRC step
// ============================================================================

package tks_pkg;

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned SampleWMax = 24;
  localparam int unsigned AddrW = 12;
  localparam int unsigned DataW = 32;
  localparam int unsigned AmpW = 18;
  localparam int unsigned GainW = 16;
  localparam int unsigned OffsetW = 24;
  localparam int unsigned StaleW = 24;
  localparam int unsigned PosW = 32;
  localparam int unsigned SpeedFracW = 16;
  localparam int unsigned SpeedKW = 4;
  localparam int unsigned TickW = 21;
  localparam int unsigned PrescaleW = 8;
  localparam int unsigned EscDelayW = 16;
  localparam int unsigned RstPulseW = 8;
  localparam int unsigned SysCauseW = 16;
  localparam int unsigned RefCauseW = 16;
  localparam int unsigned TagW = 2;
  localparam int unsigned BridgeTimeout = 255;
  localparam int unsigned GrayW = 8;

  localparam logic [DataW-1:0] BlockId = 32'h544B_5355;
  localparam logic [DataW-1:0] RefBlockId = 32'h544B_5352;
  localparam logic [DataW-1:0] UnlockKey = 32'h5AFE_C0DE;
  localparam logic [DataW-1:0] ArmKey = 32'h4152_4D21;
  localparam logic [DataW-1:0] RecoverKey1 = 32'h5245_4331;
  localparam logic [DataW-1:0] RecoverKey2 = 32'h5245_4332;
  localparam logic [DataW-1:0] FixedKickKey = 32'h4B49_434B;
  localparam logic [DataW-1:0] LfsrMask = 32'h8020_0003;
  localparam logic [DataW-1:0] LfsrReset = 32'h0000_0001;
  localparam logic [DataW-1:0] Crc32Poly = 32'hEDB8_8320;

  // ==========================================================================
  // System bank offsets
  // ==========================================================================

  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegHwcfg = 12'h004;
  localparam logic [AddrW-1:0] RegKey = 12'h008;
  localparam logic [AddrW-1:0] RegLock = 12'h00C;
  localparam logic [AddrW-1:0] RegErr = 12'h010;
  localparam logic [AddrW-1:0] RegLateAddr = 12'h014;
  localparam logic [AddrW-1:0] RegCmd = 12'h018;
  localparam logic [AddrW-1:0] RegSwTrip = 12'h01C;
  localparam logic [AddrW-1:0] RegCause = 12'h020;
  localparam logic [AddrW-1:0] RegNmi = 12'h024;
  localparam logic [AddrW-1:0] RegStatus = 12'h028;
  localparam logic [AddrW-1:0] RegPinStatus = 12'h02C;
  localparam logic [AddrW-1:0] RegCrcRef = 12'h030;
  localparam logic [AddrW-1:0] RegCrcValue = 12'h034;
  localparam logic [AddrW-1:0] RegCrcStatus = 12'h038;
  localparam logic [AddrW-1:0] RegZoneCenter = 12'h03C;
  localparam logic [AddrW-1:0] RegMotionCmd = 12'h040;
  localparam logic [AddrW-1:0] RegPresetA = 12'h044;
  localparam logic [AddrW-1:0] RegPresetB = 12'h048;
  localparam logic [AddrW-1:0] RegPosA = 12'h04C;
  localparam logic [AddrW-1:0] RegPosB = 12'h050;
  localparam logic [AddrW-1:0] RegSpeedA = 12'h054;
  localparam logic [AddrW-1:0] RegSpeedB = 12'h058;
  localparam logic [AddrW-1:0] RegXcDiff = 12'h05C;
  localparam logic [AddrW-1:0] RegAlignAdj = 12'h060;
  localparam logic [AddrW-1:0] RegAngleA = 12'h064;
  localparam logic [AddrW-1:0] RegAngleB = 12'h068;

  localparam logic [AddrW-1:0] RegEncCtrl = 12'h100;
  localparam logic [AddrW-1:0] RegEnc0Base = 12'h120;
  localparam logic [AddrW-1:0] RegEnc1Base = 12'h140;
  localparam logic [AddrW-1:0] EncSinOfs = 12'h000;
  localparam logic [AddrW-1:0] EncCosOfs = 12'h004;
  localparam logic [AddrW-1:0] EncGain = 12'h008;
  localparam logic [AddrW-1:0] EncAmpMin = 12'h00C;
  localparam logic [AddrW-1:0] EncAmpMax = 12'h010;
  localparam logic [AddrW-1:0] EncInvalidLimit = 12'h014;
  localparam logic [AddrW-1:0] EncStaleLimit = 12'h018;

  localparam logic [AddrW-1:0] RegSpeedK = 12'h200;
  localparam logic [AddrW-1:0] RegOverspeed = 12'h204;
  localparam logic [AddrW-1:0] RegStandstill = 12'h208;
  localparam logic [AddrW-1:0] RegRatio = 12'h20C;
  localparam logic [AddrW-1:0] RegXcOffset = 12'h210;
  localparam logic [AddrW-1:0] RegXcTol = 12'h214;
  localparam logic [AddrW-1:0] RegXcDebounce = 12'h218;
  localparam logic [AddrW-1:0] RegZoneHalf = 12'h21C;

  localparam logic [AddrW-1:0] RegSettle = 12'h300;
  localparam logic [AddrW-1:0] RegRefclkInterval = 12'h304;
  localparam logic [AddrW-1:0] RegRefclkMin = 12'h308;
  localparam logic [AddrW-1:0] RegRefclkMax = 12'h30C;
  localparam logic [AddrW-1:0] RegRefclkMiss = 12'h310;
  localparam logic [AddrW-1:0] RegBackupDelay = 12'h314;
  localparam logic [AddrW-1:0] RegBackupPulse = 12'h318;

  // ==========================================================================
  // Reference bank offsets
  // ==========================================================================

  localparam logic [AddrW-1:0] RefBankBase = 12'h800;
  localparam logic [AddrW-1:0] RegRefId = 12'h800;
  localparam logic [AddrW-1:0] RegRefLock = 12'h804;
  localparam logic [AddrW-1:0] RegPrescale = 12'h808;
  localparam logic [AddrW-1:0] RegWdgOpen = 12'h80C;
  localparam logic [AddrW-1:0] RegWdgClose = 12'h810;
  localparam logic [AddrW-1:0] RegEscDelay = 12'h814;
  localparam logic [AddrW-1:0] RegRstPulse = 12'h818;
  localparam logic [AddrW-1:0] RegSysclkInterval = 12'h81C;
  localparam logic [AddrW-1:0] RegSysclkMin = 12'h820;
  localparam logic [AddrW-1:0] RegSysclkMax = 12'h824;
  localparam logic [AddrW-1:0] RegChalSeed = 12'h828;
  localparam logic [AddrW-1:0] RegRefCrcRef = 12'h82C;
  localparam logic [AddrW-1:0] RegRefCrcValue = 12'h830;
  localparam logic [AddrW-1:0] RegRefCrcStatus = 12'h834;
  localparam logic [AddrW-1:0] RegKick = 12'h840;
  localparam logic [AddrW-1:0] RegArm = 12'h844;
  localparam logic [AddrW-1:0] RegRecover = 12'h848;
  localparam logic [AddrW-1:0] RegRefCause = 12'h84C;
  localparam logic [AddrW-1:0] RegEscStatus = 12'h850;
  localparam logic [AddrW-1:0] RegWdgCount = 12'h854;
  localparam logic [AddrW-1:0] RegChallenge = 12'h858;
  localparam logic [AddrW-1:0] RegSequence = 12'h85C;
  localparam logic [AddrW-1:0] RegSnapshot = 12'h860;
  localparam logic [AddrW-1:0] RegEscTimer = 12'h864;

  // ==========================================================================
  // Lock groups
  // ==========================================================================

  localparam int unsigned LockW = 4;

  typedef enum logic [1:0] {
    SysLockEnc    = 2'd0,
    SysLockMotion = 2'd1,
    SysLockMon    = 2'd2,
    SysLockCrc    = 2'd3
  } sys_lock_e;

  typedef enum logic [1:0] {
    RefLockWdg  = 2'd0,
    RefLockMon  = 2'd1,
    RefLockChal = 2'd2,
    RefLockCrc  = 2'd3
  } ref_lock_e;

  // ==========================================================================
  // Fault causes
  // ==========================================================================

  typedef enum logic [3:0] {
    SysCauseEnc0Amp     = 4'd0,
    SysCauseEnc1Amp     = 4'd1,
    SysCauseEnc0Stale   = 4'd2,
    SysCauseEnc1Stale   = 4'd3,
    SysCauseDisagree    = 4'd4,
    SysCauseOverspeed   = 4'd5,
    SysCauseDoorZone    = 4'd6,
    SysCauseOverflow    = 4'd7,
    SysCauseReadback    = 4'd8,
    SysCauseRefclkRange = 4'd9,
    SysCauseRefclkMiss  = 4'd10,
    SysCauseCrc         = 4'd11,
    SysCauseSwTrip      = 4'd12,
    SysCauseRuntime     = 4'd13
  } sys_cause_e;

  typedef enum logic [3:0] {
    RefCauseWdgEarly    = 4'd0,
    RefCauseWdgLate     = 4'd1,
    RefCauseTokenWrong  = 4'd2,
    RefCauseTokenRepeat = 4'd3,
    RefCauseTokenOrder  = 4'd4,
    RefCauseSysclkRange = 4'd5,
    RefCauseSysclkMiss  = 4'd6,
    RefCauseNotReady    = 4'd7,
    RefCauseCrc         = 4'd8
  } ref_cause_e;

  // ==========================================================================
  // Escalation
  // ==========================================================================

  typedef enum logic [2:0] {
    EscSafe   = 3'd0,
    EscArmed  = 3'd1,
    EscStage1 = 3'd2,
    EscStage2 = 3'd3,
    EscHalted = 3'd4
  } esc_state_e;

  typedef enum logic [1:0] {
    KickValid  = 2'd0,
    KickRepeat = 2'd1,
    KickOrder  = 2'd2,
    KickWrong  = 2'd3
  } kick_class_e;

  // ==========================================================================
  // Configuration records
  // ==========================================================================

  typedef struct packed {
    logic                      enable;
    logic signed [OffsetW-1:0] sin_offset;
    logic signed [OffsetW-1:0] cos_offset;
    logic [GainW-1:0]          sin_gain;
    logic [GainW-1:0]          cos_gain;
    logic [AmpW-1:0]           amp_min;
    logic [AmpW-1:0]           amp_max;
    logic [15:0]               invalid_limit;
    logic [StaleW-1:0]         stale_limit;
  } enc_cfg_t;

  typedef struct packed {
    logic [SpeedKW-1:0] speed_k;
    logic [31:0]        overspeed;
    logic [31:0]        standstill;
    logic [31:0]        ratio;
    logic signed [31:0] xc_offset;
    logic [15:0]        xc_tol;
    logic [15:0]        xc_debounce;
    logic [31:0]        zone_half;
  } motion_cfg_t;

  typedef struct packed {
    logic [15:0] settle;
    logic [15:0] refclk_interval;
    logic [15:0] refclk_min;
    logic [15:0] refclk_max;
    logic [7:0]  refclk_miss;
    logic [31:0] backup_delay;
    logic [15:0] backup_pulse;
  } mon_cfg_t;

  // Monitor reset values, shared by the registers and their copies
  localparam mon_cfg_t MonCfgReset = '{
      settle: 16'd16,
      refclk_interval: 16'd1024,
      refclk_min: 16'd0,
      refclk_max: 16'hFFFF,
      refclk_miss: 8'd32,
      backup_delay: 32'hFFFF_FFFF,
      backup_pulse: 16'd16
  };

  // Monitor copies read by the reference clock meter and backup timer
  typedef struct packed {
    logic [15:0] interval;
    logic [15:0] min_count;
    logic [15:0] max_count;
    logic [7:0]  miss_limit;
  } refclk_cfg_t;

  typedef struct packed {
    refclk_cfg_t refclk;
    logic [31:0] backup_delay;
    logic [15:0] backup_pulse;
  } mon_copy_t;

  typedef struct packed {
    logic [PrescaleW-1:0] prescale;
    logic [TickW-1:0]     open_ticks;
    logic [TickW-1:0]     close_ticks;
  } wdg_cfg_t;

  typedef struct packed {
    logic [EscDelayW-1:0] esc_delay;
    logic [RstPulseW-1:0] rst_pulse;
  } esc_cfg_t;

  typedef struct packed {
    logic [15:0] interval;
    logic [19:0] min_count;
    logic [19:0] max_count;
  } sysclk_cfg_t;

  // Motion commands from the register file, one-cycle strobes
  typedef struct packed {
    logic        preset_a;
    logic        preset_b;
    logic        align;
    logic [31:0] preset_a_value;
    logic [31:0] preset_b_value;
  } motion_cmd_t;

  // Motion status to the register file
  typedef struct packed {
    logic [31:0] pos_a;
    logic [31:0] pos_b;
    logic [31:0] speed_a;
    logic [31:0] speed_b;
    logic [31:0] xc_diff;
    logic [31:0] align_adj;
    logic [31:0] angle_a;
    logic [31:0] angle_b;
    logic        referenced_a;
    logic        referenced_b;
    logic        standstill;
  } motion_status_t;

  // System view bundled with every bridged access
  typedef struct packed {
    logic record_empty;
    logic bank_locked;
    logic crc_good;
    logic key_ok;
  } sys_bundle_t;

  // Bridged access, system side to reference side
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic             write;
    logic [DataW-1:0] wdata;
    sys_bundle_t      bundle;
  } ref_req_t;

  // Bridged response, reference side to system side
  typedef struct packed {
    logic [DataW-1:0] rdata;
    logic             error;
  } ref_rsp_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  // One byte of the reflected CRC-32 (zlib), register held uninverted
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'h0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ Crc32Poly) : (value >> 1);
    end
    return value;
  endfunction

  // One 32-bit word, four bytes little-endian
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [31:0] word);
    logic [31:0] value;
    value = crc;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      value = crc32_byte(value, word[8*byte_index+:8]);
    end
    return value;
  endfunction

  // Galois LFSR step of the challenge generator
  function automatic logic [31:0] lfsr_next(logic [31:0] state);
    return state[0] ? ((state >> 1) ^ LfsrMask) : (state >> 1);
  endfunction

  // Binary to Gray
  function automatic logic [GrayW-1:0] bin2gray(logic [GrayW-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // Gray to binary
  function automatic logic [GrayW-1:0] gray2bin(logic [GrayW-1:0] value);
    logic [GrayW-1:0] result;
    result[GrayW-1] = value[GrayW-1];
    for (int bit_index = GrayW - 2; bit_index >= 0; bit_index--) begin
      result[bit_index] = result[bit_index+1] ^ value[bit_index];
    end
    return result;
  endfunction

endpackage
