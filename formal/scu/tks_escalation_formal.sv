// ============================================================================
// tks_escalation_formal.sv : escalation ordering proof harness
// ============================================================================

module tks_escalation_formal
  import tks_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input esc_cfg_t                    cfg_i,
    input logic        [PrescaleW-1:0] prescale_i,
    input logic        [RefCauseW-1:0] cause_cond_i,
    input logic        [RefCauseW-1:0] cause_clear_i,
    input logic                        sys_fault_i,
    input logic                        sys_ready_i,
    input logic                        ref_locked_i,
    input logic                        ref_crc_good_i,
    input sys_bundle_t                 bundle_i,
    input logic                        arm_i,
    input logic                        recover_i
);

  // Small delays keep the state space of the proof small
  localparam int unsigned MaxPrescale = 2;
  localparam int unsigned MaxDelay = 3;
  localparam int unsigned MaxPulse = 2;
  localparam int unsigned CyclesW = 8;

  // NOT_READY is generated inside the unit, so its input bit is ignored
  localparam logic [RefCauseW-1:0] CauseInputs = RefCauseW'(16'h017F);

  logic                       arm_ok;
  logic                       recover_ok;
  esc_state_e                 state;
  logic       [RefCauseW-1:0] record;
  logic                       ref_en;
  logic                       rst_req;
  logic                       armed;
  logic                       stage;
  logic       [    DataW-1:0] timer;

  tks_escalation u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .prescale_i    (prescale_i),
      .cause_cond_i  (cause_cond_i),
      .cause_clear_i (cause_clear_i),
      .sys_fault_i   (sys_fault_i),
      .sys_ready_i   (sys_ready_i),
      .ref_locked_i  (ref_locked_i),
      .ref_crc_good_i(ref_crc_good_i),
      .bundle_i      (bundle_i),
      .arm_i         (arm_i),
      .arm_ok_o      (arm_ok),
      .recover_i     (recover_i),
      .recover_ok_o  (recover_ok),
      .state_o       (state),
      .record_o      (record),
      .ref_en_o      (ref_en),
      .rst_req_o     (rst_req),
      .armed_o       (armed),
      .stage_o       (stage),
      .timer_o       (timer)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic                     init_q = 1'b1;
  esc_cfg_t                 cfg_q;
  logic     [PrescaleW-1:0] prescale_q;

  always_ff @(posedge clk_i) begin
    init_q     <= 1'b0;
    cfg_q      <= cfg_i;
    prescale_q <= prescale_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (prescale_i <= PrescaleW'(MaxPrescale));
    assume (cfg_i.esc_delay >= EscDelayW'(1) && cfg_i.esc_delay <= EscDelayW'(MaxDelay));
    assume (cfg_i.rst_pulse >= RstPulseW'(1) && cfg_i.rst_pulse <= RstPulseW'(MaxPulse));
    if (!init_q) begin
      assume (cfg_i == cfg_q);
      assume (prescale_i == prescale_q);
    end
  end

  // ==========================================================================
  // Reference timing
  // ==========================================================================

  // Cycles spent in the current state, this one included, and the values
  // of the last cycle
  esc_state_e                 state_q;
  logic       [  CyclesW-1:0] in_state;
  logic       [  CyclesW-1:0] in_state_q;
  logic       [  CyclesW-1:0] past_in_state_q;
  logic                       past_valid_q = 1'b0;
  logic                       past_trip_q;
  logic                       past_recover_ok_q;
  logic                       past_recover_q;
  logic                       past_arm_ok_q;
  logic                       past_stage_two_edge_q;
  logic       [RefCauseW-1:0] past_record_q;
  logic       [  CyclesW-1:0] period;
  logic       [  CyclesW-1:0] stage_one_cycles;
  logic       [  CyclesW-1:0] stage_two_cycles;

  assign period           = CyclesW'(prescale_i) + CyclesW'(1);
  assign stage_one_cycles = CyclesW'(cfg_i.esc_delay) * period;
  assign stage_two_cycles = CyclesW'(cfg_i.rst_pulse) * period;
  assign in_state         = (state != state_q || !past_valid_q) ? CyclesW'(1) : in_state_q;

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
    state_q <= state;
    in_state_q <= (in_state == '1) ? in_state : in_state + CyclesW'(1);
    past_in_state_q <= in_state;
    past_trip_q           <= (state == EscArmed) &&
                             ((cause_cond_i & CauseInputs) != '0 || record != '0 ||
                              sys_fault_i || !sys_ready_i);
    past_recover_ok_q <= recover_ok;
    past_recover_q <= recover_i && (state == EscStage1);
    past_arm_ok_q <= arm_ok;
    past_stage_two_edge_q <= (state == EscStage1) && (in_state == stage_one_cycles);
    past_record_q <= record;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic checked;

  assign checked = rst_ni && past_valid_q;

  always_comb begin
    if (rst_ni) begin
      // Levels follow the state
      assert (ref_en == (state == EscArmed));
      assert (armed == (state == EscArmed));
      assert (rst_req == (state == EscStage2));
      assert (stage == (state == EscStage1 || state == EscStage2 || state == EscHalted));
      assert (state == EscSafe || state == EscArmed || state == EscStage1 ||
              state == EscStage2 || state == EscHalted);
    end

    if (checked) begin
      // SAFE, ARMED, STAGE1, STAGE2, HALTED in that order, recovery back to SAFE
      assert (state_q != EscSafe || state == EscSafe || state == EscArmed);
      assert (state_q != EscArmed || state == EscArmed || state == EscStage1);
      assert (state_q != EscStage1 || state == EscStage1 || state == EscStage2 || state == EscSafe);
      assert (state_q != EscStage2 || state == EscStage2 || state == EscHalted);
      assert (state_q != EscHalted || state == EscHalted || state == EscSafe);

      // ARM only when accepted, recovery only when accepted
      assert (!(state_q == EscSafe && state == EscArmed) || past_arm_ok_q);
      assert (!((state_q == EscStage1 || state_q == EscHalted) && state == EscSafe) ||
              past_recover_ok_q);

      // A cause in ARMED always reaches STAGE1 at the next edge
      assert (!past_trip_q || state == EscStage1);

      // Nothing is cleared from the record while ARMED
      assert (state_q != EscArmed || (record & past_record_q) == past_record_q);

      // STAGE2 exactly ESC_DELAY ticks after entry, and a recovery at that
      // edge is refused
      assert (!(state_q == EscStage1 && state == EscStage2) || past_stage_two_edge_q);
      assert (!past_stage_two_edge_q || state == EscStage2);
      assert (!past_stage_two_edge_q || !past_recover_ok_q);

      // STAGE1 and STAGE2 last no longer than their delays
      assert (state != EscStage1 || in_state <= stage_one_cycles);
      assert (state != EscStage2 || in_state <= stage_two_cycles);

      // Recovery against the stage-two tick, and a full escalation
      cover (past_stage_two_edge_q && past_recover_q && prescale_i != '0);
      cover (state_q == EscHalted && state == EscSafe && cfg_i.esc_delay > EscDelayW'(1));

      // The reset request lasts exactly RST_PULSE ticks
      assert (!(state_q == EscStage2 && state == EscHalted) || past_in_state_q == stage_two_cycles);
    end
  end

endmodule
