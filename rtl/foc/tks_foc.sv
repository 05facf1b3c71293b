// ============================================================================
// tks_foc.sv : field-oriented current controller with dead-time-safe PWM
// ============================================================================

`include "tks_assert.svh"

module tks_foc
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // APB4
    input  logic        [ApbAddrW-1:0] paddr_i,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic        [ApbDataW-1:0] pwdata_i,
    input  logic        [ApbStrbW-1:0] pstrb_i,
    input  logic        [         2:0] pprot_i,
    output logic                       pready_o,
    output logic        [ApbDataW-1:0] prdata_o,
    output logic                       pslverr_o,
    // ADC
    output logic                       adc_trig_o,
    input  logic                       adc_valid_i,
    input  logic signed [   ADC_W-1:0] adc_ia_i,
    input  logic signed [   ADC_W-1:0] adc_ib_i,
    input  logic signed [   ADC_W-1:0] adc_ic_i,
    input  logic        [   ADC_W-1:0] adc_vdc_i,
    // Rotor position
    input  logic        [  AngleW-1:0] pos_theta_i,
    input  logic signed [  SpeedW-1:0] pos_omega_i,
    input  logic                       pos_valid_i,
    // Gates
    output logic        [ NumLegs-1:0] pwm_high_o,
    output logic        [ NumLegs-1:0] pwm_low_o,
    input  logic                       trip_ni,
    // System
    output logic                       irq_o,
    output run_state_e                 state_o
);

  // ==========================================================================
  // Build checks
  // ==========================================================================

  `TKS_STATIC_ASSERT(g_adc_w_range, ADC_W >= AdcWMin && ADC_W <= AdcWMax,
                     "ADC_W must lie in 10 to 16")

  // ==========================================================================
  // Internal connections
  // ==========================================================================

  cfg_t                        cfg;
  run_state_e                  state;
  mode_e                       mode;
  logic                        running;
  logic                        tripped;

  token_t                      token;
  logic                        token_valid;
  causes_t                     sense_causes;
  causes_t                     all_causes;
  logic                        stray;
  logic                        overrun;
  logic                        late;
  logic                        sense_busy;
  logic                        loop_busy;
  logic                        update_busy;

  logic                        rot_ready;
  logic                        rot_in_valid;
  logic signed [    DataW-1:0] rot_in_x;
  logic signed [    DataW-1:0] rot_in_y;
  logic        [AdvAngleW-1:0] rot_in_angle;
  logic                        rot_out_valid;
  logic signed [    DataW-1:0] rot_out_x;
  logic signed [    DataW-1:0] rot_out_y;

  logic                        mod_start;
  mod_job_t                    mod_job;
  logic                        mod_vec_valid;
  logic signed [    DataW-1:0] mod_alpha;
  logic signed [    DataW-1:0] mod_beta;
  logic                        set_done;
  logic                        pending_valid;
  cmp_set_t                    pending;
  logic                        pending_take;
  cmp_set_t                    active;
  logic                        active_valid;

  result_t                     result;
  logic                        result_valid;

  leg_req_e    [  NumLegs-1:0] leg_req;
  logic                        safe;
  leg_req_e                    safe_req;
  logic        [  NumLegs-1:0] gate_high;
  logic        [  NumLegs-1:0] gate_low;

  causes_t                     trip_causes;
  cause_e                      trip_first;
  logic                        clear_ok;
  logic                        trip_level;
  logic                        software_trip;
  logic                        trip_clear;

  assign update_busy = sense_busy | loop_busy;

  always_comb begin
    all_causes          = sense_causes;
    all_causes.software = software_trip;
  end

  // ==========================================================================
  // Sample capture and checks
  // ==========================================================================

  tks_foc_sense #(
      .ADC_W(ADC_W)
  ) u_sense (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .running_i    (running),
      .trig_i       (adc_trig_o),
      .loop_busy_i  (loop_busy),
      .adc_valid_i  (adc_valid_i),
      .adc_ia_i     (adc_ia_i),
      .adc_ib_i     (adc_ib_i),
      .adc_ic_i     (adc_ic_i),
      .adc_vdc_i    (adc_vdc_i),
      .pos_theta_i  (pos_theta_i),
      .pos_omega_i  (pos_omega_i),
      .pos_valid_i  (pos_valid_i),
      .token_valid_o(token_valid),
      .token_o      (token),
      .busy_o       (sense_busy),
      .causes_o     (sense_causes),
      .stray_o      (stray),
      .overrun_o    (overrun)
  );

  // ==========================================================================
  // Control loop and shared rotator
  // ==========================================================================

  tks_foc_loop #(
      .ADC_W(ADC_W)
  ) u_loop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .running_i      (running),
      .mode_i         (mode),
      .token_valid_i  (token_valid),
      .token_i        (token),
      .rot_valid_o    (rot_in_valid),
      .rot_x_o        (rot_in_x),
      .rot_y_o        (rot_in_y),
      .rot_angle_o    (rot_in_angle),
      .rot_ready_i    (rot_ready),
      .rot_valid_i    (rot_out_valid),
      .rot_x_i        (rot_out_x),
      .rot_y_i        (rot_out_y),
      .mod_start_o    (mod_start),
      .mod_job_o      (mod_job),
      .mod_vec_valid_o(mod_vec_valid),
      .mod_alpha_o    (mod_alpha),
      .mod_beta_o     (mod_beta),
      .set_done_i     (set_done),
      .busy_o         (loop_busy),
      .result_valid_o (result_valid),
      .result_o       (result)
  );

  tks_foc_rotate u_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(!running),
      .ready_o(rot_ready),
      .valid_i(rot_in_valid),
      .x_i    (rot_in_x),
      .y_i    (rot_in_y),
      .angle_i(rot_in_angle),
      .valid_o(rot_out_valid),
      .x_o    (rot_out_x),
      .y_o    (rot_out_y)
  );

  // ==========================================================================
  // Modulation
  // ==========================================================================

  tks_foc_modulator #(
      .ADC_W(ADC_W)
  ) u_modulator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .running_i      (running),
      .start_i        (mod_start),
      .job_i          (mod_job),
      .vec_valid_i    (mod_vec_valid),
      .alpha_i        (mod_alpha),
      .beta_i         (mod_beta),
      .set_done_o     (set_done),
      .pending_valid_o(pending_valid),
      .pending_o      (pending),
      .take_i         (pending_take)
  );

  // ==========================================================================
  // Carrier, update points and run state
  // ==========================================================================

  tks_foc_pwm u_pwm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .tripped_i      (tripped),
      .busy_i         (update_busy),
      .pending_valid_i(pending_valid),
      .pending_i      (pending),
      .take_o         (pending_take),
      .active_valid_o (active_valid),
      .active_o       (active),
      .leg_req_o      (leg_req),
      .adc_trig_o     (adc_trig_o),
      .late_o         (late),
      .state_o        (state),
      .running_o      (running),
      .mode_o         (mode)
  );

  // ==========================================================================
  // Dead time, one unit per leg
  // ==========================================================================

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_leg
    tks_foc_deadband u_deadband (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .deadtime_i (cfg.deadtime),
        .req_i      (leg_req[leg]),
        .safe_i     (safe),
        .safe_req_i (safe_req),
        .gate_high_o(gate_high[leg]),
        .gate_low_o (gate_low[leg])
    );
  end

  // ==========================================================================
  // Protection
  // ==========================================================================

  tks_foc_trip u_trip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trip_ni     (trip_ni),
      .cfg_i       (cfg),
      .causes_i    (all_causes),
      .clear_i     (trip_clear),
      .gate_high_i (gate_high),
      .gate_low_i  (gate_low),
      .pwm_high_o  (pwm_high_o),
      .pwm_low_o   (pwm_low_o),
      .tripped_o   (tripped),
      .causes_o    (trip_causes),
      .first_o     (trip_first),
      .safe_o      (safe),
      .safe_req_o  (safe_req),
      .clear_ok_o  (clear_ok),
      .trip_level_o(trip_level)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  tks_foc_regs #(
      .ADC_W(ADC_W)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .paddr_i        (paddr_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .cfg_o          (cfg),
      .state_i        (state),
      .mode_i         (mode),
      .busy_i         (update_busy),
      .tripped_i      (tripped),
      .trip_causes_i  (trip_causes),
      .trip_first_i   (trip_first),
      .trip_level_i   (trip_level),
      .clear_ok_i     (clear_ok),
      .pending_valid_i(pending_valid),
      .active_valid_i (active_valid),
      .active_i       (active),
      .result_valid_i (result_valid),
      .result_i       (result),
      .stray_i        (stray),
      .overrun_i      (overrun),
      .late_i         (late),
      .software_trip_o(software_trip),
      .trip_clear_o   (trip_clear),
      .irq_o          (irq_o)
  );

  assign state_o = state;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar leg = 0; leg < NumLegs; leg++) begin : g_leg_check
    `TKS_ASSERT(a_never_both_on, clk_i, rst_ni, !(pwm_high_o[leg] && pwm_low_o[leg]))
  end

  `TKS_ASSERT_KNOWN(a_state_known, clk_i, rst_ni, state_o)
  `TKS_ASSERT_KNOWN(a_trig_known, clk_i, rst_ni, adc_trig_o)
  `TKS_ASSERT_KNOWN(a_irq_known, clk_i, rst_ni, irq_o)

endmodule
