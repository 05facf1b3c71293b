// ============================================================================
// tks_foc_pkg.sv : current controller formats, types and register map
// ============================================================================

package tks_foc_pkg;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned AdcWMin = 10;
  localparam int unsigned AdcWMax = 16;

  // Trimmed currents hold a reconstructed third phase of up to 2^(ADC_W+1)
  localparam int unsigned CurrentW = AdcWMax + 3;

  localparam int unsigned DataW = 24;
  localparam int unsigned DataFracW = 20;
  localparam int unsigned ValueW = 18;
  localparam int unsigned ValueShift = DataW - ValueW;
  localparam int unsigned IntegW = 40;
  localparam int unsigned IntegFracW = 36;

  localparam int unsigned AngleW = 16;
  localparam int unsigned AdvAngleW = 20;
  localparam int unsigned SpeedW = 16;
  localparam int unsigned PeriodW = 16;
  localparam int unsigned TimeW = 12;
  localparam int unsigned GainW = 16;
  localparam int unsigned LimitW = 16;
  localparam int unsigned RefW = 16;
  localparam int unsigned CountW = 32;

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;

  // ==========================================================================
  // Rotator dimensions
  // ==========================================================================

  localparam int unsigned RotIterations = 20;
  localparam int unsigned RotXyW = 27;
  localparam int unsigned RotXyShift = RotXyW - DataW;
  localparam int unsigned RotAngleW = 26;
  localparam int unsigned RotAngleShift = RotAngleW - AdvAngleW;

  // ==========================================================================
  // Timing limits
  // ==========================================================================

  localparam int unsigned PeriodMin = 256;

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [1:0] {
    StateStopped = 2'd0,
    StateRunning = 2'd1,
    StateTripped = 2'd2
  } run_state_e;

  typedef enum logic [1:0] {
    ModeCurrent = 2'd0,
    ModeVoltage = 2'd1,
    ModeDuty    = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    SafeOff     = 2'd0,
    SafeAscLow  = 2'd1,
    SafeAscHigh = 2'd2
  } safe_state_e;

  // Request of one leg to its dead-band unit
  typedef enum logic [1:0] {
    LegOff  = 2'd0,
    LegHigh = 2'd1,
    LegLow  = 2'd2
  } leg_req_e;

  typedef enum logic [2:0] {
    CauseHardware      = 3'd0,
    CauseOvercurrent   = 3'd1,
    CausePhaseSum      = 3'd2,
    CauseVdcHigh       = 3'd3,
    CauseVdcLow        = 3'd4,
    CauseSampleTimeout = 3'd5,
    CausePosition      = 3'd6,
    CauseSoftware      = 3'd7
  } cause_e;

  localparam int unsigned NumCauses = 8;
  localparam int unsigned NumLegs = 3;

  // ==========================================================================
  // Trip causes and events
  // ==========================================================================

  // Bit i of the packed vector is cause i of cause_e
  typedef struct packed {
    logic software;
    logic position;
    logic sample_timeout;
    logic vdc_low;
    logic vdc_high;
    logic phase_sum;
    logic overcurrent;
    logic hardware;
  } causes_t;

  typedef struct packed {
    logic update;
    logic late;
    logic overrun;
    logic stray;
  } events_t;

  localparam int unsigned NumEvents = 4;

  // ==========================================================================
  // Configuration from the register file
  // ==========================================================================

  typedef struct packed {
    // CTRL
    logic                     enable;
    mode_e                    mode;
    logic                     double_update;
    logic                     three_phase;
    logic                     decouple;
    safe_state_e              safe_state;
    logic                     irq_trip_en;
    events_t                  irq_event_en;
    // Timing
    logic [PeriodW-1:0]       period;
    logic [TimeW-1:0]         deadtime;
    logic [TimeW-1:0]         min_pulse;
    logic [PeriodW-1:0]       trig_delay;
    logic [PeriodW-1:0]       sample_timeout;
    logic [TimeW-1:0]         trip_filter;
    // Sensing and protection
    logic signed [LimitW-1:0] offset_a;
    logic signed [LimitW-1:0] offset_b;
    logic signed [LimitW-1:0] offset_c;
    logic [LimitW-1:0]        oc_limit;
    logic [LimitW-1:0]        sum_limit;
    logic [LimitW-1:0]        vdc_min;
    logic [LimitW-1:0]        vdc_max;
    // Controller
    logic [GainW-1:0]         kp_d;
    logic [GainW-1:0]         ki_d;
    logic [GainW-1:0]         kp_q;
    logic [GainW-1:0]         ki_q;
    logic signed [RefW-1:0]   id_ref;
    logic signed [RefW-1:0]   iq_ref;
    logic signed [RefW-1:0]   vd_ref;
    logic signed [RefW-1:0]   vq_ref;
    logic [PeriodW-1:0]       duty_a;
    logic [PeriodW-1:0]       duty_b;
    logic [PeriodW-1:0]       duty_c;
    logic [GainW-1:0]         ld;
    logic [GainW-1:0]         lq;
    logic [GainW-1:0]         psi;
    logic [GainW-1:0]         advance;
    logic [GainW-1:0]         mod_limit;
  } cfg_t;

  // ==========================================================================
  // Interfaces between the units
  // ==========================================================================

  // Update token from the sense unit to the loop
  typedef struct packed {
    logic signed [CurrentW-1:0] current_a;
    logic signed [CurrentW-1:0] current_b;
    logic signed [CurrentW-1:0] current_c;
    logic [AdcWMax-1:0]         vdc;
    logic [AngleW-1:0]          theta;
    logic signed [SpeedW-1:0]   omega;
  } token_t;

  // Compare set, pending in the modulator or active in the PWM unit
  typedef struct packed {
    logic [PeriodW-1:0] cmp_a;
    logic [PeriodW-1:0] cmp_b;
    logic [PeriodW-1:0] cmp_c;
    logic [PeriodW-1:0] period;
    logic               double_update;
    logic [PeriodW-1:0] trig_delay;
  } cmp_set_t;

  // Modulator job, given at the start of an update
  typedef struct packed {
    logic [AdcWMax-1:0] vdc;
    logic [PeriodW-1:0] period;
    logic               double_update;
    logic [PeriodW-1:0] trig_delay;
    logic               duty_mode;
    logic [PeriodW-1:0] duty_a;
    logic [PeriodW-1:0] duty_b;
    logic [PeriodW-1:0] duty_c;
    logic [TimeW-1:0]   min_pulse;
  } mod_job_t;

  // Values of the last update shown in the registers
  typedef struct packed {
    logic signed [ValueW-1:0] id;
    logic signed [ValueW-1:0] iq;
    logic signed [ValueW-1:0] vd;
    logic signed [ValueW-1:0] vq;
    logic [AdcWMax-1:0]       vdc;
    logic [AdvAngleW-1:0]     theta_adv;
  } result_t;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegHwcfg = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegLock = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegTrip = 12'h014;
  localparam logic [ApbAddrW-1:0] RegTripClear = 12'h018;
  localparam logic [ApbAddrW-1:0] RegEvents = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegPeriod = 12'h020;
  localparam logic [ApbAddrW-1:0] RegDeadtime = 12'h024;
  localparam logic [ApbAddrW-1:0] RegMinPulse = 12'h028;
  localparam logic [ApbAddrW-1:0] RegTrigDelay = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegSampleTimeout = 12'h030;
  localparam logic [ApbAddrW-1:0] RegTripFilter = 12'h034;
  localparam logic [ApbAddrW-1:0] RegOffsetA = 12'h040;
  localparam logic [ApbAddrW-1:0] RegOffsetB = 12'h044;
  localparam logic [ApbAddrW-1:0] RegOffsetC = 12'h048;
  localparam logic [ApbAddrW-1:0] RegOcLimit = 12'h050;
  localparam logic [ApbAddrW-1:0] RegSumLimit = 12'h054;
  localparam logic [ApbAddrW-1:0] RegVdcMin = 12'h058;
  localparam logic [ApbAddrW-1:0] RegVdcMax = 12'h05C;
  localparam logic [ApbAddrW-1:0] RegKpD = 12'h060;
  localparam logic [ApbAddrW-1:0] RegKiD = 12'h064;
  localparam logic [ApbAddrW-1:0] RegKpQ = 12'h068;
  localparam logic [ApbAddrW-1:0] RegKiQ = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegIref = 12'h070;
  localparam logic [ApbAddrW-1:0] RegVref = 12'h074;
  localparam logic [ApbAddrW-1:0] RegDutyA = 12'h078;
  localparam logic [ApbAddrW-1:0] RegDutyB = 12'h07C;
  localparam logic [ApbAddrW-1:0] RegDutyC = 12'h080;
  localparam logic [ApbAddrW-1:0] RegLd = 12'h084;
  localparam logic [ApbAddrW-1:0] RegLq = 12'h088;
  localparam logic [ApbAddrW-1:0] RegPsi = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegAdvance = 12'h090;
  localparam logic [ApbAddrW-1:0] RegModLimit = 12'h094;
  localparam logic [ApbAddrW-1:0] RegIdMeas = 12'h0A0;
  localparam logic [ApbAddrW-1:0] RegIqMeas = 12'h0A4;
  localparam logic [ApbAddrW-1:0] RegVdCmd = 12'h0A8;
  localparam logic [ApbAddrW-1:0] RegVqCmd = 12'h0AC;
  localparam logic [ApbAddrW-1:0] RegVdc = 12'h0B0;
  localparam logic [ApbAddrW-1:0] RegTheta = 12'h0B4;
  localparam logic [ApbAddrW-1:0] RegCmpA = 12'h0B8;
  localparam logic [ApbAddrW-1:0] RegCmpB = 12'h0BC;
  localparam logic [ApbAddrW-1:0] RegCmpC = 12'h0C0;
  localparam logic [ApbAddrW-1:0] RegCmpPeriod = 12'h0C4;
  localparam logic [ApbAddrW-1:0] RegCmpTrigDelay = 12'h0C8;
  localparam logic [ApbAddrW-1:0] RegCountUpdates = 12'h0D0;
  localparam logic [ApbAddrW-1:0] RegCountLate = 12'h0D4;
  localparam logic [ApbAddrW-1:0] RegCountDropped = 12'h0D8;

  localparam logic [ApbDataW-1:0] BlockId = 32'h464F_4301;
  localparam logic [ApbDataW-1:0] TripClearKey = 32'h5AFE_C1EA;
  localparam logic [ApbDataW-1:0] SoftwareTripKey = 32'hA5A5_0FF0;

  // CTRL fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlModeLsb = 1;
  localparam int unsigned CtrlDoubleBit = 3;
  localparam int unsigned CtrlThreePhaseBit = 4;
  localparam int unsigned CtrlDecoupleBit = 5;
  localparam int unsigned CtrlSafeStateLsb = 6;
  localparam int unsigned CtrlIrqTripBit = 8;
  localparam int unsigned CtrlIrqEventLsb = 9;

  // ==========================================================================
  // Reset values
  // ==========================================================================

  localparam logic [PeriodW-1:0] PeriodReset = 16'd16650;
  localparam logic [TimeW-1:0] DeadtimeReset = 12'd100;
  localparam logic [TimeW-1:0] MinPulseReset = 12'd200;
  localparam logic [PeriodW-1:0] TrigDelayReset = 16'd0;
  localparam logic [PeriodW-1:0] SampleTimeoutReset = 16'd1000;
  localparam logic [TimeW-1:0] TripFilterReset = 12'd4;
  localparam logic [LimitW-1:0] LimitMaxReset = 16'hFFFF;
  localparam logic [GainW-1:0] AdvanceReset = 16'h1800;
  localparam logic [GainW-1:0] ModLimitReset = 16'd37837;

  // ==========================================================================
  // Elaboration-time constants
  // ==========================================================================

  localparam real Pi = 3.141592653589793;

  function automatic real pow2(int exponent);
    real value;
    value = 1.0;
    for (int i = 0; i < exponent; i++) value = value * 2.0;
    for (int i = 0; i > exponent; i--) value = value / 2.0;
    return value;
  endfunction

  // Round half up, the datasheet's rule for every constant
  function automatic longint round_real(real value);
    longint whole;
    whole = longint'($floor(value + 0.5));
    return whole;
  endfunction

  function automatic real rot_gain();
    real gain;
    gain = 1.0;
    for (int i = 0; i < RotIterations; i++) gain = gain * $sqrt(1.0 + pow2(-2 * i));
    return gain;
  endfunction

  // Micro-rotation angle i in turns of 2^RotAngleW
  function automatic logic [RotAngleW-1:0] rot_atan(int unsigned index);
    return RotAngleW'(round_real($atan(pow2(-int'(index))) / (2.0 * Pi) * pow2(RotAngleW)));
  endfunction

  // Clarke and modulation constants with 1/K of the rotator folded in
  localparam int unsigned ConstFracW = 24;
  localparam logic [ConstFracW-1:0] ClarkeAlpha = ConstFracW'(round_real(
      pow2(ConstFracW) / (3.0 * rot_gain())
  ));
  localparam logic [ConstFracW-1:0] ClarkeBeta = ConstFracW'(round_real(
      pow2(ConstFracW) / ($sqrt(3.0) * rot_gain())
  ));
  localparam logic [ConstFracW-1:0] HalfSqrt3 = ConstFracW'(round_real(
      pow2(ConstFracW) * $sqrt(3.0) / 2.0
  ));
  localparam logic [ConstFracW-1:0] InvGain = ConstFracW'(round_real(
      pow2(ConstFracW) / rot_gain()
  ));

  // Reciprocal seed of the DC-link sample, at the middle of each of 32 intervals
  localparam int unsigned SeedIndexW = 5;
  localparam int unsigned RecipW = 25;

  function automatic logic [RecipW-1:0] recip_seed(int unsigned index);
    return RecipW'(round_real(pow2(24) * 64.0 / real'(65 + 2 * index)));
  endfunction


endpackage
