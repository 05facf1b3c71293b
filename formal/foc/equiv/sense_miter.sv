// ============================================================================
// sense_miter.sv : sample path against a sense mutant
// ============================================================================

module sense_miter
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input cfg_t                     cfg_i,
    input logic                     running_i,
    input logic                     trig_i,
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

  typedef struct packed {
    logic    token_valid;
    token_t  token;
    logic    busy;
    causes_t causes;
    logic    stray;
    logic    overrun;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  // ==========================================================================
  // Gold and mutant
  // ==========================================================================

  tks_foc_sense #(
      .ADC_W(ADC_W)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .running_i    (running_i),
      .trig_i       (trig_i),
      .loop_busy_i  (loop_busy_i),
      .adc_valid_i  (adc_valid_i),
      .adc_ia_i     (adc_ia_i),
      .adc_ib_i     (adc_ib_i),
      .adc_ic_i     (adc_ic_i),
      .adc_vdc_i    (adc_vdc_i),
      .pos_theta_i  (pos_theta_i),
      .pos_omega_i  (pos_omega_i),
      .pos_valid_i  (pos_valid_i),
      .token_valid_o(gold.token_valid),
      .token_o      (gold.token),
      .busy_o       (gold.busy),
      .causes_o     (gold.causes),
      .stray_o      (gold.stray),
      .overrun_o    (gold.overrun)
  );

  tks_foc_sense_mutant #(
      .ADC_W(ADC_W)
  ) u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .running_i    (running_i),
      .trig_i       (trig_i),
      .loop_busy_i  (loop_busy_i),
      .adc_valid_i  (adc_valid_i),
      .adc_ia_i     (adc_ia_i),
      .adc_ib_i     (adc_ib_i),
      .adc_ic_i     (adc_ic_i),
      .adc_vdc_i    (adc_vdc_i),
      .pos_theta_i  (pos_theta_i),
      .pos_omega_i  (pos_omega_i),
      .pos_valid_i  (pos_valid_i),
      .token_valid_o(gate.token_valid),
      .token_o      (gate.token),
      .busy_o       (gate.busy),
      .causes_o     (gate.causes),
      .stray_o      (gate.stray),
      .overrun_o    (gate.overrun)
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
