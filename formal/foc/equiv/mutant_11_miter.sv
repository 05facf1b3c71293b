// ============================================================================
// mutant_11_miter.sv : sample path and run state against the token reset mutant
// ============================================================================

module mutant_11_miter
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input cfg_t                     cfg_i,
    input logic                     tripped_i,
    input logic                     update_busy_i,
    input logic                     pending_valid_i,
    input cmp_set_t                 pending_i,
    input logic                     loop_busy_i,
    input logic                     adc_valid_i,
    input logic signed [ ADC_W-1:0] adc_ia_i,
    input logic signed [ ADC_W-1:0] adc_ib_i,
    input logic signed [ ADC_W-1:0] adc_ic_i,
    input logic        [ ADC_W-1:0] adc_vdc_i,
    input logic        [AngleW-1:0] pos_theta_i,
    input logic signed [SpeedW-1:0] pos_omega_i,
    input logic                     pos_valid_i
);

  // ==========================================================================
  // Run state
  // ==========================================================================

  // The run state is shared, because the mutant differs only while it is
  // STOPPED after a reset.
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
  // Sample path
  // ==========================================================================

  sense_miter #(
      .ADC_W(ADC_W)
  ) u_sense (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .running_i  (running),
      .trig_i     (trig),
      .loop_busy_i(loop_busy_i),
      .adc_valid_i(adc_valid_i),
      .adc_ia_i   (adc_ia_i),
      .adc_ib_i   (adc_ib_i),
      .adc_ic_i   (adc_ic_i),
      .adc_vdc_i  (adc_vdc_i),
      .pos_theta_i(pos_theta_i),
      .pos_omega_i(pos_omega_i),
      .pos_valid_i(pos_valid_i)
  );

endmodule
