// ============================================================================
// tks_foc_trip.sv : trip latch, hardware trip filter and gate cut
// ============================================================================

`include "tks_assert.svh"

module tks_foc_trip
  import tks_foc_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   trip_ni,
    input  cfg_t                   cfg_i,
    input  causes_t                causes_i,
    input  logic                   clear_i,
    input  logic     [NumLegs-1:0] gate_high_i,
    input  logic     [NumLegs-1:0] gate_low_i,
    output logic     [NumLegs-1:0] pwm_high_o,
    output logic     [NumLegs-1:0] pwm_low_o,
    output logic                   tripped_o,
    output causes_t                causes_o,
    output cause_e                 first_o,
    output logic                   safe_o,
    output leg_req_e               safe_req_o,
    output logic                   clear_ok_o,
    output logic                   trip_level_o
);

  // ==========================================================================
  // Hardware trip filter
  // ==========================================================================

  // The synchronizer resets to the idle level, so a small TRIP_FILTER
  // written right after reset cannot latch a trip that trip_ni never made.
  logic             trip_level;
  logic [TimeW-1:0] low_cycles_q;
  logic [TimeW-1:0] low_cycles;
  logic             filter_fire;

  tks_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_trip_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trip_ni),
      .q_o   (trip_level)
  );

  // Consecutive low cycles up to this one, saturating
  always_comb begin
    low_cycles = '0;
    if (!trip_level) begin
      low_cycles = (low_cycles_q == '1) ? low_cycles_q : low_cycles_q + TimeW'(1);
    end
  end

  assign filter_fire = !trip_level && (low_cycles >= cfg_i.trip_filter);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_cycles_q <= '0;
    end else begin
      low_cycles_q <= low_cycles;
    end
  end

  // ==========================================================================
  // Cause latch
  // ==========================================================================

  causes_t causes;
  causes_t causes_q;
  causes_t causes_d;
  cause_e  first_q;
  cause_e  first_d;
  cause_e  lowest;
  logic    clear;

  always_comb begin
    causes          = causes_i;
    causes.hardware = causes_i.hardware || filter_fire;
  end

  // Lowest-numbered cause of this cycle
  always_comb begin
    lowest = CauseHardware;
    for (int index = NumCauses - 1; index >= 0; index--) begin
      if (causes[index]) begin
        lowest = cause_e'(index);
      end
    end
  end

  assign clear_ok_o = (causes == '0) && trip_level;
  assign clear      = clear_i && clear_ok_o;

  always_comb begin
    causes_d = causes_q | causes;
    first_d  = first_q;
    if (clear) begin
      causes_d = '0;
      first_d  = CauseHardware;
    end else if (causes_q == '0 && causes != '0) begin
      first_d = lowest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      causes_q <= '0;
      first_q  <= CauseHardware;
    end else begin
      causes_q <= causes_d;
      first_q  <= first_d;
    end
  end

  assign causes_o     = causes_q;
  assign first_o      = first_q;
  assign tripped_o    = causes_q != '0;
  assign trip_level_o = trip_level;

  // ==========================================================================
  // Safe state request
  // ==========================================================================

  assign safe_o       = tripped_o;

  always_comb begin
    safe_req_o = LegOff;
    if (!causes_q.hardware) begin
      unique case (cfg_i.safe_state)
        SafeAscLow:  safe_req_o = LegLow;
        SafeAscHigh: safe_req_o = LegHigh;
        default:     safe_req_o = LegOff;
      endcase
    end
  end

  // ==========================================================================
  // Gate cut
  // ==========================================================================

  // trip_ni and rst_ni clear pins_enable_q without a clock. The release
  // waits for a reset synchronizer set by the same inputs, so the D input is
  // still low at the first edges after the set releases. The flop then holds
  // its value when the set releases, which rules out a recovery hazard even
  // for a glitch that the trip_ni synchronizer never sees.
  logic cut_n;
  logic cut_settled;
  logic gates_off;
  logic release_cut;
  logic pins_enable_q;

  assign cut_n = trip_ni && rst_ni;

  tks_rst_sync u_cut_sync (
      .clk_i(clk_i),
      .rst_ni(cut_n),
      .rst_no(cut_settled),
      .pending_o()
  );

  assign gates_off   = (gate_high_i == '0) && (gate_low_i == '0);
  assign release_cut = cut_settled && trip_level && (!causes_q.hardware || gates_off);

  always_ff @(posedge clk_i or negedge cut_n) begin
    if (!cut_n) begin
      pins_enable_q <= 1'b0;
    end else begin
      pins_enable_q <= pins_enable_q || release_cut;
    end
  end

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_pin
    tks_safe_and u_high_and (
        .a_i(gate_high_i[leg]),
        .b_i(pins_enable_q),
        .y_o(pwm_high_o[leg])
    );

    tks_safe_and u_low_and (
        .a_i(gate_low_i[leg]),
        .b_i(pins_enable_q),
        .y_o(pwm_low_o[leg])
    );
  end

  // The unit reads only the filter length and the safe state
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_clear_allowed, clk_i, rst_ni, clear_i |-> clear_ok_o)
  `TKS_ASSERT(a_held_until_clear, clk_i, rst_ni, tripped_o && !clear |=> tripped_o && safe_o)
  `TKS_ASSERT(a_cause_latched, clk_i, rst_ni, causes != '0 |=> tripped_o)
  `TKS_ASSERT(a_first_latched, clk_i, rst_ni, tripped_o |-> causes_q[first_q])
  `TKS_ASSERT(a_hardware_off, clk_i, rst_ni, causes_q.hardware |-> safe_req_o == LegOff)
  `TKS_ASSERT(a_release_safe, clk_i, rst_ni, !pins_enable_q && cut_n |=> !pins_enable_q || $past
                                             (release_cut))
  `TKS_ASSERT(a_release_gates_off, clk_i, rst_ni,
              !pins_enable_q && causes_q.hardware |=> !pins_enable_q || $past(gates_off))
  `TKS_ASSERT(a_cut_pins_off, clk_i, rst_ni, !pins_enable_q |-> pwm_high_o == '0 && pwm_low_o == '0)

  `TKS_ASSERT_KNOWN(a_pins_known, clk_i, rst_ni, {pwm_high_o, pwm_low_o})
  `TKS_ASSERT_KNOWN(a_state_known, clk_i, rst_ni, {tripped_o, safe_o, clear_ok_o, trip_level_o})
  `TKS_ASSERT_KNOWN(a_request_known, clk_i, rst_ni, safe_req_o)
  `TKS_ASSERT_KNOWN(a_causes_known, clk_i, rst_ni, {causes_o, first_o})

  `TKS_COVER(c_filter_fire, clk_i, rst_ni, filter_fire && !causes_q.hardware)
  `TKS_COVER(c_glitch_rejected, clk_i, rst_ni, !pins_enable_q && release_cut && !causes_q.hardware)
  `TKS_COVER(c_release_after_trip, clk_i, rst_ni,
             !pins_enable_q && release_cut && causes_q.hardware)
  `TKS_COVER(c_clear, clk_i, rst_ni, clear)
  `TKS_COVER(c_two_causes, clk_i, rst_ni, causes_q == '0 && $countones(causes) > 1)

endmodule
