// ============================================================================
// tks_foc_regs.sv : APB4 register file of the current controller
// ============================================================================

`include "tks_assert.svh"

module tks_foc_regs
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [ApbStrbW-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // Configuration
    output cfg_t cfg_o,

    // Status
    input run_state_e state_i,
    input mode_e      mode_i,
    input logic       busy_i,
    input logic       tripped_i,
    input causes_t    trip_causes_i,
    input cause_e     trip_first_i,
    input logic       trip_level_i,
    input logic       clear_ok_i,
    input logic       pending_valid_i,
    input logic       active_valid_i,
    input cmp_set_t   active_i,
    input logic       result_valid_i,
    input result_t    result_i,
    input logic       stray_i,
    input logic       overrun_i,
    input logic       late_i,

    // Commands
    output logic software_trip_o,
    output logic trip_clear_o,
    output logic irq_o
);

  // ==========================================================================
  // Field layout
  // ==========================================================================

  localparam logic [ApbStrbW-1:0] StrobeAll = '1;
  localparam logic [CountW-1:0] CountMax = '1;

  localparam int unsigned HwcfgAdcWW = 5;
  localparam int unsigned ModeW = 2;
  localparam int unsigned SafeStateW = 2;
  localparam int unsigned StateW = 2;
  localparam int unsigned CauseW = 3;

  localparam int unsigned StatusStateLsb = 0;
  localparam int unsigned StatusModeLsb = 2;
  localparam int unsigned StatusBusyBit = 4;
  localparam int unsigned StatusTripNBit = 5;
  localparam int unsigned StatusActiveBit = 6;
  localparam int unsigned StatusPendingBit = 7;
  localparam int unsigned TripFirstLsb = 8;
  localparam int unsigned RefHighLsb = 16;
  localparam int unsigned CmpDoubleBit = 16;

  // Mode and safe state code 3 is refused
  localparam logic [ModeW-1:0] ModeInvalid = 2'd3;
  localparam logic [SafeStateW-1:0] SafeStateInvalid = 2'd3;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelHwcfg,
    SelCtrl,
    SelLock,
    SelStatus,
    SelTrip,
    SelTripClear,
    SelEvents,
    SelPeriod,
    SelDeadtime,
    SelMinPulse,
    SelTrigDelay,
    SelSampleTimeout,
    SelTripFilter,
    SelOffsetA,
    SelOffsetB,
    SelOffsetC,
    SelOcLimit,
    SelSumLimit,
    SelVdcMin,
    SelVdcMax,
    SelKpD,
    SelKiD,
    SelKpQ,
    SelKiQ,
    SelIref,
    SelVref,
    SelDutyA,
    SelDutyB,
    SelDutyC,
    SelLd,
    SelLq,
    SelPsi,
    SelAdvance,
    SelModLimit,
    SelIdMeas,
    SelIqMeas,
    SelVdCmd,
    SelVqCmd,
    SelVdc,
    SelTheta,
    SelCmpA,
    SelCmpB,
    SelCmpC,
    SelCmpPeriod,
    SelCmpTrigDelay,
    SelCountUpdates,
    SelCountLate,
    SelCountDropped
  } sel_e;

  function automatic sel_e decode_sel(logic [ApbAddrW-1:0] addr);
    sel_e sel;
    unique case (addr)
      RegId:            sel = SelId;
      RegHwcfg:         sel = SelHwcfg;
      RegCtrl:          sel = SelCtrl;
      RegLock:          sel = SelLock;
      RegStatus:        sel = SelStatus;
      RegTrip:          sel = SelTrip;
      RegTripClear:     sel = SelTripClear;
      RegEvents:        sel = SelEvents;
      RegPeriod:        sel = SelPeriod;
      RegDeadtime:      sel = SelDeadtime;
      RegMinPulse:      sel = SelMinPulse;
      RegTrigDelay:     sel = SelTrigDelay;
      RegSampleTimeout: sel = SelSampleTimeout;
      RegTripFilter:    sel = SelTripFilter;
      RegOffsetA:       sel = SelOffsetA;
      RegOffsetB:       sel = SelOffsetB;
      RegOffsetC:       sel = SelOffsetC;
      RegOcLimit:       sel = SelOcLimit;
      RegSumLimit:      sel = SelSumLimit;
      RegVdcMin:        sel = SelVdcMin;
      RegVdcMax:        sel = SelVdcMax;
      RegKpD:           sel = SelKpD;
      RegKiD:           sel = SelKiD;
      RegKpQ:           sel = SelKpQ;
      RegKiQ:           sel = SelKiQ;
      RegIref:          sel = SelIref;
      RegVref:          sel = SelVref;
      RegDutyA:         sel = SelDutyA;
      RegDutyB:         sel = SelDutyB;
      RegDutyC:         sel = SelDutyC;
      RegLd:            sel = SelLd;
      RegLq:            sel = SelLq;
      RegPsi:           sel = SelPsi;
      RegAdvance:       sel = SelAdvance;
      RegModLimit:      sel = SelModLimit;
      RegIdMeas:        sel = SelIdMeas;
      RegIqMeas:        sel = SelIqMeas;
      RegVdCmd:         sel = SelVdCmd;
      RegVqCmd:         sel = SelVqCmd;
      RegVdc:           sel = SelVdc;
      RegTheta:         sel = SelTheta;
      RegCmpA:          sel = SelCmpA;
      RegCmpB:          sel = SelCmpB;
      RegCmpC:          sel = SelCmpC;
      RegCmpPeriod:     sel = SelCmpPeriod;
      RegCmpTrigDelay:  sel = SelCmpTrigDelay;
      RegCountUpdates:  sel = SelCountUpdates;
      RegCountLate:     sel = SelCountLate;
      RegCountDropped:  sel = SelCountDropped;
      default:          sel = SelNone;
    endcase
    return sel;
  endfunction

  function automatic logic is_read_only(sel_e sel);
    unique case (sel)
      SelId, SelHwcfg, SelStatus, SelTrip, SelIdMeas, SelIqMeas, SelVdCmd, SelVqCmd, SelVdc,
          SelTheta, SelCmpA, SelCmpB, SelCmpC, SelCmpPeriod, SelCmpTrigDelay:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_locked(sel_e sel);
    unique case (sel)
      SelPeriod, SelDeadtime, SelMinPulse, SelSampleTimeout, SelTripFilter, SelOcLimit,
          SelSumLimit, SelVdcMin, SelVdcMax:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_stopped_only(sel_e sel);
    unique case (sel)
      SelDeadtime, SelMinPulse, SelSampleTimeout, SelTripFilter, SelOcLimit, SelSumLimit,
          SelVdcMin, SelVdcMax:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  cfg_t                 cfg_q;
  logic                 lock_q;
  events_t              events_q;
  result_t              result_q;
  logic    [CountW-1:0] count_updates_q;
  logic    [CountW-1:0] count_late_q;
  logic    [CountW-1:0] count_dropped_q;

  // ==========================================================================
  // Setup phase
  // ==========================================================================

  // The decode and the checks against the other registers are taken in the
  // setup phase, so no path runs from paddr_i or pwdata_i to the response.
  // Only the run state and the trip inputs are checked in the access phase,
  // because no register changes in between.
  typedef struct packed {
    logic valid;
    sel_e sel;
    logic write;
    logic strobe_ok;
    logic range_ok;
    logic clear_key;
    logic trip_key;
    logic enable_set;
    logic three_phase_change;
    logic safe_state_change;
  } setup_t;

  setup_t setup_q;
  setup_t setup_d;
  logic   pready_q;
  logic   setup_phase;
  logic   access;

  assign setup_phase = psel_i && !penable_i;
  assign access      = psel_i && penable_i && pready_q;

  function automatic logic [PeriodW:0] twice(logic [TimeW-1:0] value);
    return (PeriodW + 1)'({value, 1'b0});
  endfunction

  // Only the low half of the data holds a range-checked field
  function automatic logic range_ok(sel_e sel, logic [PeriodW-1:0] value,
                                    logic [PeriodW-1:0] period, logic [TimeW-1:0] min_pulse,
                                    logic [PeriodW-1:0] trig_delay);
    unique case (sel)
      SelCtrl:
      return (value[CtrlModeLsb+:ModeW] != ModeInvalid) &&
          (value[CtrlSafeStateLsb+:SafeStateW] != SafeStateInvalid);
      SelPeriod: begin
        logic above_min;
        logic fits_pulse;
        above_min  = value >= PeriodW'(PeriodMin);
        fits_pulse = {1'b0, value} >= twice(min_pulse);
        return above_min && fits_pulse && (value > trig_delay);
      end
      SelDeadtime, SelTripFilter: return value[TimeW-1:0] != '0;
      SelMinPulse: return twice(value[TimeW-1:0]) <= {1'b0, period};
      SelTrigDelay: return value < period;
      SelSampleTimeout: return value != '0;
      default: return 1'b1;
    endcase
  endfunction

  always_comb begin
    setup_d = setup_q;
    if (setup_phase) begin
      setup_d.valid = 1'b1;
      setup_d.sel = decode_sel(paddr_i);
      setup_d.write = pwrite_i;
      setup_d.strobe_ok = pstrb_i == StrobeAll;
      setup_d.range_ok = range_ok(decode_sel(paddr_i), pwdata_i[PeriodW-1:0], cfg_q.period,
                                  cfg_q.min_pulse, cfg_q.trig_delay);
      setup_d.clear_key = pwdata_i == TripClearKey;
      setup_d.trip_key = pwdata_i == SoftwareTripKey;
      setup_d.enable_set = pwdata_i[CtrlEnableBit];
      setup_d.three_phase_change = pwdata_i[CtrlThreePhaseBit] != cfg_q.three_phase;
      setup_d.safe_state_change = pwdata_i[CtrlSafeStateLsb+:SafeStateW] != cfg_q.safe_state;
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

  logic stopped;
  logic enable;
  logic ctrl_error;
  logic clear_error;
  logic write_error;
  logic access_error;
  logic accept;

  assign stopped = state_i == StateStopped;

  // ENABLE reads clear from the first tripped cycle, so a CTRL write in the
  // cycle of a trip cause never shows it set.
  assign enable = cfg_q.enable && !tripped_i;

  // A CTRL field is locked or stopped-only only when the write changes it
  assign ctrl_error = (setup_q.enable_set && (state_i == StateTripped)) ||
      (setup_q.three_phase_change && !stopped) ||
      (setup_q.safe_state_change && (lock_q || !stopped));

  assign clear_error = !setup_q.trip_key && !(setup_q.clear_key && clear_ok_i);

  always_comb begin
    write_error = !setup_q.strobe_ok || !setup_q.range_ok || is_read_only(setup_q.sel) ||
        (is_locked(setup_q.sel) && lock_q) || (is_stopped_only(setup_q.sel) && !stopped);
    unique case (setup_q.sel)
      SelCtrl:      write_error = write_error || ctrl_error;
      SelTripClear: write_error = write_error || clear_error;
      default:      ;
    endcase
  end

  assign access_error = !setup_q.valid || (setup_q.sel == SelNone) ||
      (setup_q.write && write_error);
  assign accept = access && setup_q.write && !access_error;

  function automatic logic writes(sel_e sel, logic accepted, sel_e target);
    return accepted && (sel == target);
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q                <= '0;
      cfg_q.period         <= PeriodReset;
      cfg_q.deadtime       <= DeadtimeReset;
      cfg_q.min_pulse      <= MinPulseReset;
      cfg_q.trig_delay     <= TrigDelayReset;
      cfg_q.sample_timeout <= SampleTimeoutReset;
      cfg_q.trip_filter    <= TripFilterReset;
      cfg_q.oc_limit       <= LimitMaxReset;
      cfg_q.sum_limit      <= LimitMaxReset;
      cfg_q.vdc_max        <= LimitMaxReset;
      cfg_q.advance        <= AdvanceReset;
      cfg_q.mod_limit      <= ModLimitReset;
    end else begin
      if (writes(setup_q.sel, accept, SelCtrl)) begin
        cfg_q.enable        <= pwdata_i[CtrlEnableBit];
        cfg_q.mode          <= mode_e'(pwdata_i[CtrlModeLsb+:ModeW]);
        cfg_q.double_update <= pwdata_i[CtrlDoubleBit];
        cfg_q.three_phase   <= pwdata_i[CtrlThreePhaseBit];
        cfg_q.decouple      <= pwdata_i[CtrlDecoupleBit];
        cfg_q.safe_state    <= safe_state_e'(pwdata_i[CtrlSafeStateLsb+:SafeStateW]);
        cfg_q.irq_trip_en   <= pwdata_i[CtrlIrqTripBit];
        cfg_q.irq_event_en  <= events_t'(pwdata_i[CtrlIrqEventLsb+:NumEvents]);
      end
      if (tripped_i) begin
        cfg_q.enable <= 1'b0;
      end

      // Timing
      if (writes(setup_q.sel, accept, SelPeriod)) cfg_q.period <= pwdata_i[PeriodW-1:0];
      if (writes(setup_q.sel, accept, SelDeadtime)) cfg_q.deadtime <= pwdata_i[TimeW-1:0];
      if (writes(setup_q.sel, accept, SelMinPulse)) cfg_q.min_pulse <= pwdata_i[TimeW-1:0];
      if (writes(setup_q.sel, accept, SelTrigDelay)) cfg_q.trig_delay <= pwdata_i[PeriodW-1:0];
      if (writes(setup_q.sel, accept, SelSampleTimeout)) begin
        cfg_q.sample_timeout <= pwdata_i[PeriodW-1:0];
      end
      if (writes(setup_q.sel, accept, SelTripFilter)) cfg_q.trip_filter <= pwdata_i[TimeW-1:0];

      // Sensing and protection
      if (writes(setup_q.sel, accept, SelOffsetA)) cfg_q.offset_a <= pwdata_i[LimitW-1:0];
      if (writes(setup_q.sel, accept, SelOffsetB)) cfg_q.offset_b <= pwdata_i[LimitW-1:0];
      if (writes(setup_q.sel, accept, SelOffsetC)) cfg_q.offset_c <= pwdata_i[LimitW-1:0];
      if (writes(setup_q.sel, accept, SelOcLimit)) cfg_q.oc_limit <= pwdata_i[LimitW-1:0];
      if (writes(setup_q.sel, accept, SelSumLimit)) cfg_q.sum_limit <= pwdata_i[LimitW-1:0];
      if (writes(setup_q.sel, accept, SelVdcMin)) cfg_q.vdc_min <= pwdata_i[LimitW-1:0];
      if (writes(setup_q.sel, accept, SelVdcMax)) cfg_q.vdc_max <= pwdata_i[LimitW-1:0];

      // Controller
      if (writes(setup_q.sel, accept, SelKpD)) cfg_q.kp_d <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelKiD)) cfg_q.ki_d <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelKpQ)) cfg_q.kp_q <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelKiQ)) cfg_q.ki_q <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelIref)) begin
        cfg_q.id_ref <= pwdata_i[RefW-1:0];
        cfg_q.iq_ref <= pwdata_i[RefHighLsb+:RefW];
      end
      if (writes(setup_q.sel, accept, SelVref)) begin
        cfg_q.vd_ref <= pwdata_i[RefW-1:0];
        cfg_q.vq_ref <= pwdata_i[RefHighLsb+:RefW];
      end
      if (writes(setup_q.sel, accept, SelDutyA)) cfg_q.duty_a <= pwdata_i[PeriodW-1:0];
      if (writes(setup_q.sel, accept, SelDutyB)) cfg_q.duty_b <= pwdata_i[PeriodW-1:0];
      if (writes(setup_q.sel, accept, SelDutyC)) cfg_q.duty_c <= pwdata_i[PeriodW-1:0];
      if (writes(setup_q.sel, accept, SelLd)) cfg_q.ld <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelLq)) cfg_q.lq <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelPsi)) cfg_q.psi <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelAdvance)) cfg_q.advance <= pwdata_i[GainW-1:0];
      if (writes(setup_q.sel, accept, SelModLimit)) cfg_q.mod_limit <= pwdata_i[GainW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
    end else if (writes(setup_q.sel, accept, SelLock) && pwdata_i[0]) begin
      lock_q <= 1'b1;
    end
  end

  always_comb begin
    cfg_o        = cfg_q;
    cfg_o.enable = enable;
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic key_write;

  // The software trip is decoded without clear_ok_i, which the trip unit
  // derives from every cause including this one, to avoid a combinational loop.
  assign key_write = access && setup_q.valid && setup_q.write && setup_q.strobe_ok &&
      (setup_q.sel == SelTripClear);

  assign software_trip_o = key_write && setup_q.trip_key;
  assign trip_clear_o = key_write && setup_q.clear_key && clear_ok_i;

  // ==========================================================================
  // Events and results
  // ==========================================================================

  events_t new_events;

  always_comb begin
    new_events         = '0;
    new_events.stray   = stray_i;
    new_events.overrun = overrun_i;
    new_events.late    = late_i;
    new_events.update  = result_valid_i;
  end

  // An event sets its bit in the cycle a write would clear it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else if (writes(setup_q.sel, accept, SelEvents)) begin
      events_q <= (events_q & ~events_t'(pwdata_i[NumEvents-1:0])) | new_events;
    end else begin
      events_q <= events_q | new_events;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (result_valid_i) begin
      result_q <= result_i;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // A write in the cycle of a count clears the counter and loses the count
  function automatic logic [CountW-1:0] count_next(logic [CountW-1:0] count, logic clear,
                                                   logic increment);
    if (clear) return '0;
    if (increment && (count != CountMax)) return count + CountW'(1);
    return count;
  endfunction

  logic clear_updates;
  logic clear_late;
  logic clear_dropped;

  assign clear_updates = writes(setup_q.sel, accept, SelCountUpdates);
  assign clear_late    = writes(setup_q.sel, accept, SelCountLate);
  assign clear_dropped = writes(setup_q.sel, accept, SelCountDropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_updates_q <= '0;
      count_late_q    <= '0;
      count_dropped_q <= '0;
    end else begin
      count_updates_q <= count_next(count_updates_q, clear_updates, result_valid_i);
      count_late_q    <= count_next(count_late_q, clear_late, late_i);
      count_dropped_q <= count_next(count_dropped_q, clear_dropped, stray_i || overrun_i);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [ApbDataW-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (setup_q.sel)
      SelId:            read_data = BlockId;
      SelHwcfg:         read_data[HwcfgAdcWW-1:0] = HwcfgAdcWW'(ADC_W);
      SelCtrl: begin
        read_data[CtrlEnableBit]                = enable;
        read_data[CtrlModeLsb+:ModeW]           = cfg_q.mode;
        read_data[CtrlDoubleBit]                = cfg_q.double_update;
        read_data[CtrlThreePhaseBit]            = cfg_q.three_phase;
        read_data[CtrlDecoupleBit]              = cfg_q.decouple;
        read_data[CtrlSafeStateLsb+:SafeStateW] = cfg_q.safe_state;
        read_data[CtrlIrqTripBit]               = cfg_q.irq_trip_en;
        read_data[CtrlIrqEventLsb+:NumEvents]   = cfg_q.irq_event_en;
      end
      SelLock:          read_data[0] = lock_q;
      SelStatus: begin
        read_data[StatusStateLsb+:StateW] = state_i;
        read_data[StatusModeLsb+:ModeW]   = mode_i;
        read_data[StatusBusyBit]          = busy_i;
        read_data[StatusTripNBit]         = trip_level_i;
        read_data[StatusActiveBit]        = active_valid_i;
        read_data[StatusPendingBit]       = pending_valid_i;
      end
      SelTrip: begin
        read_data[NumCauses-1:0] = trip_causes_i;
        if (trip_causes_i != '0) begin
          read_data[TripFirstLsb+:CauseW] = trip_first_i;
        end
      end
      SelEvents:        read_data[NumEvents-1:0] = events_q;
      SelPeriod:        read_data[PeriodW-1:0] = cfg_q.period;
      SelDeadtime:      read_data[TimeW-1:0] = cfg_q.deadtime;
      SelMinPulse:      read_data[TimeW-1:0] = cfg_q.min_pulse;
      SelTrigDelay:     read_data[PeriodW-1:0] = cfg_q.trig_delay;
      SelSampleTimeout: read_data[PeriodW-1:0] = cfg_q.sample_timeout;
      SelTripFilter:    read_data[TimeW-1:0] = cfg_q.trip_filter;
      SelOffsetA:       read_data[LimitW-1:0] = cfg_q.offset_a;
      SelOffsetB:       read_data[LimitW-1:0] = cfg_q.offset_b;
      SelOffsetC:       read_data[LimitW-1:0] = cfg_q.offset_c;
      SelOcLimit:       read_data[LimitW-1:0] = cfg_q.oc_limit;
      SelSumLimit:      read_data[LimitW-1:0] = cfg_q.sum_limit;
      SelVdcMin:        read_data[LimitW-1:0] = cfg_q.vdc_min;
      SelVdcMax:        read_data[LimitW-1:0] = cfg_q.vdc_max;
      SelKpD:           read_data[GainW-1:0] = cfg_q.kp_d;
      SelKiD:           read_data[GainW-1:0] = cfg_q.ki_d;
      SelKpQ:           read_data[GainW-1:0] = cfg_q.kp_q;
      SelKiQ:           read_data[GainW-1:0] = cfg_q.ki_q;
      SelIref:          read_data = {cfg_q.iq_ref, cfg_q.id_ref};
      SelVref:          read_data = {cfg_q.vq_ref, cfg_q.vd_ref};
      SelDutyA:         read_data[PeriodW-1:0] = cfg_q.duty_a;
      SelDutyB:         read_data[PeriodW-1:0] = cfg_q.duty_b;
      SelDutyC:         read_data[PeriodW-1:0] = cfg_q.duty_c;
      SelLd:            read_data[GainW-1:0] = cfg_q.ld;
      SelLq:            read_data[GainW-1:0] = cfg_q.lq;
      SelPsi:           read_data[GainW-1:0] = cfg_q.psi;
      SelAdvance:       read_data[GainW-1:0] = cfg_q.advance;
      SelModLimit:      read_data[GainW-1:0] = cfg_q.mod_limit;
      SelIdMeas:        read_data = ApbDataW'(result_q.id);
      SelIqMeas:        read_data = ApbDataW'(result_q.iq);
      SelVdCmd:         read_data = ApbDataW'(result_q.vd);
      SelVqCmd:         read_data = ApbDataW'(result_q.vq);
      SelVdc:           read_data[AdcWMax-1:0] = result_q.vdc;
      SelTheta:         read_data[AdvAngleW-1:0] = result_q.theta_adv;
      SelCmpA:          if (active_valid_i) read_data[PeriodW-1:0] = active_i.cmp_a;
      SelCmpB:          if (active_valid_i) read_data[PeriodW-1:0] = active_i.cmp_b;
      SelCmpC:          if (active_valid_i) read_data[PeriodW-1:0] = active_i.cmp_c;
      SelCmpPeriod: begin
        read_data[PeriodW-1:0]  = active_i.period;
        read_data[CmpDoubleBit] = active_i.double_update;
      end
      SelCmpTrigDelay:  read_data[PeriodW-1:0] = active_i.trig_delay;
      SelCountUpdates:  read_data = count_updates_q;
      SelCountLate:     read_data = count_late_q;
      SelCountDropped:  read_data = count_dropped_q;
      default:          read_data = '0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pready_o = pready_q;
  assign pslverr_o = access && access_error;
  assign prdata_o = (access && !setup_q.write && !access_error) ? read_data : '0;

  assign irq_o = ((events_q & cfg_q.irq_event_en) != '0) ||
      (cfg_q.irq_trip_en && (trip_causes_i != '0));

  logic unused_inputs;

  assign unused_inputs = ^pprot_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic period_ok;
  logic ctrl_write;
  logic events_write;
  logic clear_refused;

  always_comb begin
    period_ok = (cfg_q.period >= PeriodW'(PeriodMin)) && (cfg_q.period > cfg_q.trig_delay);
    period_ok = period_ok && ({1'b0, cfg_q.period} >= twice(cfg_q.min_pulse));
  end

  assign ctrl_write = writes(setup_q.sel, accept, SelCtrl);
  assign events_write = writes(setup_q.sel, accept, SelEvents);
  assign clear_refused = access && setup_q.write && (setup_q.sel == SelTripClear) &&
      setup_q.clear_key && !clear_ok_i;

  // Checked through reset on purpose, the rule holds while rst_ni is low
  `TKS_ASSERT(a_pready_low_in_reset, clk_i, 1'b1, !rst_ni |-> !pready_o)
  `TKS_ASSERT(a_enable_after_setup, clk_i, rst_ni, access |-> $past(setup_phase))
  `TKS_ASSERT(a_address_stable, clk_i, rst_ni, access |-> $stable({paddr_i, pwrite_i}))
  `TKS_ASSERT(a_data_stable, clk_i, rst_ni, access && pwrite_i |-> $stable({pwdata_i, pstrb_i}))
  `TKS_ASSERT(a_error_in_access, clk_i, rst_ni, pslverr_o |-> access)
  `TKS_ASSERT(a_read_data_quiet, clk_i, rst_ni,
              !(access && !pwrite_i && !pslverr_o) |-> prdata_o == '0)
  `TKS_ASSERT(a_enable_clear_tripped, clk_i, rst_ni, tripped_i |-> !cfg_o.enable)
  `TKS_ASSERT(a_lock_holds, clk_i, rst_ni, $past(lock_q) |-> lock_q)
  `TKS_ASSERT(a_commands_exclusive, clk_i, rst_ni, !(software_trip_o && trip_clear_o))
  `TKS_ASSERT(a_clear_allowed, clk_i, rst_ni, trip_clear_o |-> clear_ok_i)
  `TKS_ASSERT(a_mode_valid, clk_i, rst_ni, cfg_q.mode != ModeInvalid)
  `TKS_ASSERT(a_safe_state_valid, clk_i, rst_ni, cfg_q.safe_state != SafeStateInvalid)
  `TKS_ASSERT(a_period_range, clk_i, rst_ni, period_ok)
  `TKS_ASSERT_KNOWN(a_pready_known, clk_i, rst_ni, pready_o)
  `TKS_ASSERT_KNOWN(a_pslverr_known, clk_i, rst_ni, pslverr_o)
  `TKS_ASSERT_KNOWN(a_irq_known, clk_i, rst_ni, irq_o)
  `TKS_ASSERT_KNOWN(a_commands_known, clk_i, rst_ni, {software_trip_o, trip_clear_o})
  `TKS_ASSERT_KNOWN(a_cfg_known, clk_i, rst_ni, cfg_o)
  `TKS_COVER(c_w1c_meets_event, clk_i, rst_ni, events_write && (new_events != '0))
  `TKS_COVER(c_clear_refused, clk_i, rst_ni, clear_refused)
  // An ENABLE write meets a trip in the cycle of the cause, one cycle before
  // tripped_i rises
  logic enable_write;
  assign enable_write = ctrl_write && pwdata_i[CtrlEnableBit];
  `TKS_COVER(c_enable_meets_trip, clk_i, rst_ni, tripped_i && $past(!tripped_i && enable_write))

endmodule
