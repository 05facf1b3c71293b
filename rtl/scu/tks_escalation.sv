// ============================================================================
// tks_escalation.sv : stage state machine and reference cause record
// ============================================================================

`include "tks_assert.svh"

module tks_escalation
  import tks_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  esc_cfg_t                    cfg_i,
    input  logic        [PrescaleW-1:0] prescale_i,
    input  logic        [RefCauseW-1:0] cause_cond_i,
    input  logic        [RefCauseW-1:0] cause_clear_i,
    input  logic                        sys_fault_i,
    input  logic                        sys_ready_i,
    input  logic                        ref_locked_i,
    input  logic                        ref_crc_good_i,
    input  sys_bundle_t                 bundle_i,
    input  logic                        arm_i,
    output logic                        arm_ok_o,
    input  logic                        recover_i,
    output logic                        recover_ok_o,
    output esc_state_e                  state_o,
    output logic        [RefCauseW-1:0] record_o,
    output logic                        ref_en_o,
    output logic                        rst_req_o,
    output logic                        armed_o,
    output logic                        stage_o,
    output logic        [    DataW-1:0] timer_o
);

  localparam logic [RefCauseW-1:0] CauseMask = RefCauseW'(16'h01FF);

  esc_state_e                 state_q;
  esc_state_e                 state_d;

  // ==========================================================================
  // Cause record
  // ==========================================================================

  logic       [RefCauseW-1:0] record_q;
  logic       [RefCauseW-1:0] record_d;
  logic       [RefCauseW-1:0] cond;
  logic       [RefCauseW-1:0] clear;
  logic                       armed;

  assign armed = state_q == EscArmed;

  always_comb begin
    cond                   = cause_cond_i & CauseMask;
    cond[RefCauseNotReady] = armed && !sys_ready_i;
  end

  assign clear    = armed ? '0 : (cause_clear_i & ~cond);
  assign record_d = (record_q & ~clear) | cond;

  // ==========================================================================
  // Stage prescaler
  // ==========================================================================

  logic                 escalated;
  logic                 stage_entry;
  logic [PrescaleW-1:0] prescale_q;
  logic [EscDelayW-1:0] phase_ticks_q;
  logic [    DataW-1:0] timer_q;
  logic                 tick;
  logic                 stage_two_tick;
  logic                 halt_tick;

  assign escalated = (state_q == EscStage1) || (state_q == EscStage2) || (state_q == EscHalted);
  assign stage_entry = armed && (state_d == EscStage1);
  assign tick = escalated && (prescale_q >= prescale_i);

  assign stage_two_tick = (state_q == EscStage1) && tick &&
                          ({1'b0, phase_ticks_q} + 17'd1 >= {1'b0, cfg_i.esc_delay});
  assign halt_tick = (state_q == EscStage2) && tick &&
                     ({1'b0, phase_ticks_q} + 17'd1 >= {9'd0, cfg_i.rst_pulse});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q    <= '0;
      phase_ticks_q <= '0;
      timer_q       <= '0;
    end else if (stage_entry) begin
      prescale_q    <= '0;
      phase_ticks_q <= '0;
      timer_q       <= '0;
    end else if (tick) begin
      prescale_q    <= '0;
      phase_ticks_q <= (stage_two_tick || halt_tick) ? '0 : phase_ticks_q + EscDelayW'(1);
      timer_q       <= (timer_q == '1) ? timer_q : timer_q + DataW'(1);
    end else if (escalated) begin
      prescale_q <= prescale_q + PrescaleW'(1);
    end
  end

  // ==========================================================================
  // ARM and recovery
  // ==========================================================================

  logic arm_allowed;
  logic recover_allowed;

  assign arm_allowed = (state_q == EscSafe) && bundle_i.record_empty && bundle_i.bank_locked &&
                       bundle_i.crc_good && bundle_i.key_ok && sys_ready_i && !sys_fault_i &&
                       ref_locked_i && ref_crc_good_i && (record_q == '0) && (cond == '0);

  // Recovery loses against the stage-two tick
  assign recover_allowed = ((state_q == EscStage1) || (state_q == EscHalted)) &&
                           bundle_i.record_empty && (record_q == '0) && !stage_two_tick;

  assign arm_ok_o = arm_i && arm_allowed;
  assign recover_ok_o = recover_i && recover_allowed;

  // ==========================================================================
  // State machine
  // ==========================================================================

  logic trip;

  assign trip = (cond != '0) || (record_q != '0) || sys_fault_i || !sys_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      EscSafe: begin
        if (arm_ok_o) begin
          state_d = EscArmed;
        end
      end
      EscArmed: begin
        if (trip) begin
          state_d = EscStage1;
        end
      end
      EscStage1: begin
        if (recover_ok_o) begin
          state_d = EscSafe;
        end else if (stage_two_tick) begin
          state_d = EscStage2;
        end
      end
      EscStage2: begin
        if (halt_tick) begin
          state_d = EscHalted;
        end
      end
      EscHalted: begin
        if (recover_ok_o) begin
          state_d = EscSafe;
        end
      end
      default: state_d = EscStage1;
    endcase
  end

  // The levels for the system domain are flops of their own, because a
  // decode of the state could glitch into the synchronizers.
  logic ref_en_q;
  logic rst_req_q;
  logic armed_q;
  logic stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= EscSafe;
      record_q  <= '0;
      ref_en_q  <= 1'b0;
      rst_req_q <= 1'b0;
      armed_q   <= 1'b0;
      stage_q   <= 1'b0;
    end else begin
      state_q   <= state_d;
      record_q  <= record_d;
      ref_en_q  <= state_d == EscArmed;
      rst_req_q <= state_d == EscStage2;
      armed_q   <= state_d == EscArmed;
      stage_q   <= (state_d == EscStage1) || (state_d == EscStage2) || (state_d == EscHalted);
    end
  end

  assign state_o   = state_q;
  assign record_o  = record_q;
  assign ref_en_o  = ref_en_q;
  assign rst_req_o = rst_req_q;
  assign armed_o   = armed_q;
  assign stage_o   = stage_q;
  assign timer_o   = timer_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_state_legal, clk_i, rst_ni,
              state_q inside {EscSafe, EscArmed, EscStage1, EscStage2, EscHalted})
  `TKS_ASSERT(a_ref_en_only_armed, clk_i, rst_ni, ref_en_q == (state_q == EscArmed))
  `TKS_ASSERT(a_rst_req_only_stage2, clk_i, rst_ni, rst_req_q == (state_q == EscStage2))
  `TKS_ASSERT(a_levels_match_state, clk_i, rst_ni, (armed_q == armed) && (stage_q == escalated))
  `TKS_ASSERT(a_safe_successors, clk_i, rst_ni,
              (state_q == EscSafe) |=> (state_q == EscSafe) || (state_q == EscArmed))
  `TKS_ASSERT(a_armed_successors, clk_i, rst_ni,
              (state_q == EscArmed) |=> (state_q == EscArmed) || (state_q == EscStage1))
  `TKS_ASSERT(a_stage1_successors, clk_i, rst_ni,
              (state_q == EscStage1) |=> (state_q inside {EscStage1, EscStage2, EscSafe}))
  `TKS_ASSERT(a_stage2_successors, clk_i, rst_ni,
              (state_q == EscStage2) |=> (state_q == EscStage2) || (state_q == EscHalted))
  `TKS_ASSERT(a_halted_successors, clk_i, rst_ni,
              (state_q == EscHalted) |=> (state_q == EscHalted) || (state_q == EscSafe))
  `TKS_ASSERT(a_cause_in_armed_trips, clk_i, rst_ni,
              (armed && (record_d != '0)) |=> (state_q == EscStage1) && !ref_en_q)
  `TKS_ASSERT(a_record_kept_in_armed, clk_i, rst_ni, armed |=> (record_q & $past(record_q)
                                                     ) == $past(record_q))
  `TKS_ASSERT(a_recover_not_at_tick, clk_i, rst_ni, !(recover_ok_o && stage_two_tick))
  `TKS_ASSERT(a_arm_only_clean, clk_i, rst_ni,
              arm_ok_o |-> (record_q == '0) && (cond == '0) && sys_ready_i && !sys_fault_i)
  `TKS_ASSERT_KNOWN(a_outputs_known, clk_i, rst_ni, {state_q, ref_en_q, rst_req_q})

endmodule
