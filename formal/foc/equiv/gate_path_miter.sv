// ============================================================================
// gate_path_miter.sv : gate path against a trip or dead-band mutant
// ============================================================================

// Modules of the mutant side
// Each proof defines one of these as its renamed mutant copy.
`ifndef TRIP_MODULE
`define TRIP_MODULE tks_foc_trip
`endif
`ifndef DEADBAND_MODULE
`define DEADBAND_MODULE tks_foc_deadband
`endif

module gate_path_miter
  import tks_foc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     trip_ni,
    input cfg_t     cfg_i,
    input causes_t  causes_i,
    input logic     clear_i,
    input logic     tripped_i,
    input logic     update_busy_i,
    input logic     pending_valid_i,
    input cmp_set_t pending_i
);

  typedef struct packed {
    logic [NumLegs-1:0] pwm_high;
    logic [NumLegs-1:0] pwm_low;
    logic               tripped;
    causes_t            causes;
    cause_e             first;
    logic               safe;
    leg_req_e           safe_req;
    logic               clear_ok;
    logic               trip_level;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  // ==========================================================================
  // Leg references
  // ==========================================================================

  // The carrier is shared and its trip input left free, so every sequence of
  // leg references that the carrier can make is covered. The low gate reset
  // mutant differs only in the first cycle after a reset, while every leg
  // asks for OFF.
  logic                     take;
  logic                     active_valid;
  cmp_set_t                 active;
  leg_req_e   [NumLegs-1:0] leg_req;
  logic                     trig;
  logic                     late;
  run_state_e               state;
  logic                     running;
  mode_e                    mode;

  tks_foc_pwm u_pwm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .tripped_i      (tripped_i),
      .busy_i         (update_busy_i),
      .pending_valid_i(pending_valid_i),
      .pending_i      (pending_i),
      .take_o         (take),
      .active_valid_o (active_valid),
      .active_o       (active),
      .leg_req_o      (leg_req),
      .adc_trig_o     (trig),
      .late_o         (late),
      .state_o        (state),
      .running_o      (running),
      .mode_o         (mode)
  );

  // ==========================================================================
  // Gold and mutant
  // ==========================================================================

  logic [NumLegs-1:0] gold_gate_high;
  logic [NumLegs-1:0] gold_gate_low;
  logic [NumLegs-1:0] gate_gate_high;
  logic [NumLegs-1:0] gate_gate_low;

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_gold_leg
    tks_foc_deadband u_deadband (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .deadtime_i (cfg_i.deadtime),
        .req_i      (leg_req[leg]),
        .safe_i     (gold.safe),
        .safe_req_i (gold.safe_req),
        .gate_high_o(gold_gate_high[leg]),
        .gate_low_o (gold_gate_low[leg])
    );
  end

  tks_foc_trip u_gold_trip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trip_ni     (trip_ni),
      .cfg_i       (cfg_i),
      .causes_i    (causes_i),
      .clear_i     (clear_i),
      .gate_high_i (gold_gate_high),
      .gate_low_i  (gold_gate_low),
      .pwm_high_o  (gold.pwm_high),
      .pwm_low_o   (gold.pwm_low),
      .tripped_o   (gold.tripped),
      .causes_o    (gold.causes),
      .first_o     (gold.first),
      .safe_o      (gold.safe),
      .safe_req_o  (gold.safe_req),
      .clear_ok_o  (gold.clear_ok),
      .trip_level_o(gold.trip_level)
  );

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_gate_leg
    `DEADBAND_MODULE u_deadband (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .deadtime_i (cfg_i.deadtime),
        .req_i      (leg_req[leg]),
        .safe_i     (gate.safe),
        .safe_req_i (gate.safe_req),
        .gate_high_o(gate_gate_high[leg]),
        .gate_low_o (gate_gate_low[leg])
    );
  end

  `TRIP_MODULE u_gate_trip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trip_ni     (trip_ni),
      .cfg_i       (cfg_i),
      .causes_i    (causes_i),
      .clear_i     (clear_i),
      .gate_high_i (gate_gate_high),
      .gate_low_i  (gate_gate_low),
      .pwm_high_o  (gate.pwm_high),
      .pwm_low_o   (gate.pwm_low),
      .tripped_o   (gate.tripped),
      .causes_o    (gate.causes),
      .first_o     (gate.first),
      .safe_o      (gate.safe),
      .safe_req_o  (gate.safe_req),
      .clear_ok_o  (gate.clear_ok),
      .trip_level_o(gate.trip_level)
  );

  // ==========================================================================
  // Reset and outputs
  // ==========================================================================

  // Reset is forced in the first cycle only and free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assert (gold == gate);
  end

endmodule
