// ============================================================================
// tks_foc_loop.sv : update sequence from the token to the modulator
// ============================================================================

`include "tks_assert.svh"

module tks_foc_loop
  import tks_foc_pkg::*;
#(
    parameter int unsigned ADC_W = 12
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_t                        cfg_i,
    input  logic                        running_i,
    input  mode_e                       mode_i,
    // Update token
    input  logic                        token_valid_i,
    input  token_t                      token_i,
    // Shared rotator
    output logic                        rot_valid_o,
    output logic signed [    DataW-1:0] rot_x_o,
    output logic signed [    DataW-1:0] rot_y_o,
    output logic        [AdvAngleW-1:0] rot_angle_o,
    input  logic                        rot_ready_i,
    input  logic                        rot_valid_i,
    input  logic signed [    DataW-1:0] rot_x_i,
    input  logic signed [    DataW-1:0] rot_y_i,
    // Modulator
    output logic                        mod_start_o,
    output mod_job_t                    mod_job_o,
    output logic                        mod_vec_valid_o,
    output logic signed [    DataW-1:0] mod_alpha_o,
    output logic signed [    DataW-1:0] mod_beta_o,
    input  logic                        set_done_i,
    // Status and results
    output logic                        busy_o,
    output logic                        result_valid_o,
    output result_t                     result_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned MulW = 25;
  localparam int unsigned MulSplit = 13;
  localparam int unsigned ProductW = 2 * MulW;
  localparam int unsigned MulLatency = 3;

  localparam int unsigned ClarkeW = CurrentW + 2;
  localparam int unsigned ClarkeShift = ADC_W + 3;
  localparam int unsigned VoltW = DataFracW;
  localparam int unsigned LimitFracW = GainW;
  localparam int unsigned LimitProductW = VoltW + LimitFracW;
  localparam int unsigned CyclesW = PeriodW + 1;
  localparam int unsigned AdvanceW = GainW + CyclesW;
  localparam int unsigned AdvanceSplit = CyclesW;
  localparam int unsigned AdvanceFracW = 24;
  localparam int unsigned AdvanceSumW = AdvAngleW + AdvanceFracW;
  localparam int unsigned AngleShift = AdvAngleW - AngleW;
  localparam int unsigned StepW = 4;
  localparam int unsigned ModLeadMin = 24;
  localparam int unsigned AgeW = 5;
  localparam logic [StepW-1:0] MulSteps = StepW'(MulLatency);

  `TKS_STATIC_ASSERT(a_adc_w_range, ADC_W >= AdcWMin && ADC_W <= AdcWMax,
                     "ADC_W must lie in 10 to 16")

  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [DataW-1:0] data_t;

  // ==========================================================================
  // Schedule
  // ==========================================================================

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StFront   = 3'd1,
    StControl = 3'd2,
    StRoot    = 3'd3,
    StInverse = 3'd4,
    StSet     = 3'd5
  } seq_state_e;

  typedef enum logic [4:0] {
    OpNone     = 5'd0,
    OpAlpha    = 5'd1,
    OpBeta     = 5'd2,
    OpAdvance  = 5'd3,
    OpLimit    = 5'd4,
    OpLd       = 5'd5,
    OpLq       = 5'd6,
    OpAdvLow   = 5'd7,
    OpAdvHigh  = 5'd8,
    OpPsi      = 5'd9,
    OpKiD      = 5'd10,
    OpKpD      = 5'd11,
    OpFfD      = 5'd12,
    OpKiQ      = 5'd13,
    OpKpQ      = 5'd14,
    OpFfQ      = 5'd15,
    OpRadicand = 5'd16,
    OpCross    = 5'd17,
    OpSquare   = 5'd18
  } mul_op_e;

  localparam int unsigned OpW = $bits(mul_op_e);

  // Front steps, counted from the cycle after the token
  localparam logic [StepW-1:0] FrontAlpha = 4'd0;
  localparam logic [StepW-1:0] FrontBeta = 4'd1;
  localparam logic [StepW-1:0] FrontAdvance = 4'd2;
  localparam logic [StepW-1:0] FrontLimit = 4'd3;
  localparam logic [StepW-1:0] FrontLd = 4'd4;
  localparam logic [StepW-1:0] FrontLq = 4'd5;
  localparam logic [StepW-1:0] FrontAdvLow = FrontAdvance + MulSteps + 1'b1;
  localparam logic [StepW-1:0] FrontAdvHigh = FrontAdvLow + 1'b1;
  localparam logic [StepW-1:0] FrontPsi = FrontAdvHigh + 1'b1;
  localparam logic [StepW-1:0] FrontCross = FrontPsi + 1'b1;
  localparam logic [StepW-1:0] FrontSquare = FrontCross + 1'b1;
  localparam logic [StepW-1:0] FrontTheta = FrontAdvHigh + MulSteps + 1'b1;
  localparam logic [StepW-1:0] FrontLast = FrontTheta;

  // Control steps, counted from the cycle after the Park result
  localparam logic [StepW-1:0] ControlKiD = 4'd0;
  localparam logic [StepW-1:0] ControlKpD = 4'd1;
  localparam logic [StepW-1:0] ControlFfD = 4'd2;
  localparam logic [StepW-1:0] ControlKiQ = 4'd3;
  localparam logic [StepW-1:0] ControlKpQ = 4'd4;
  localparam logic [StepW-1:0] ControlFfQ = 4'd5;
  localparam logic [StepW-1:0] ControlSumD = ControlFfD + MulSteps + 1'b1;
  localparam logic [StepW-1:0] ControlClampD = ControlSumD + 1'b1;
  localparam logic [StepW-1:0] ControlRadicand = ControlClampD + 1'b1;
  localparam logic [StepW-1:0] ControlSumQ = ControlFfQ + MulSteps + 1'b1;
  localparam logic [StepW-1:0] ControlLast = ControlRadicand + MulSteps;

  `TKS_STATIC_ASSERT(a_psi_in_front, FrontPsi + MulSteps <= FrontLast,
                     "PSI product must land within the front steps")
  `TKS_STATIC_ASSERT(a_limit_before_cross, FrontLimit + MulSteps < FrontCross,
                     "limit product must be kept before its fraction passes")
  `TKS_STATIC_ASSERT(a_square_in_front, FrontSquare <= FrontLast,
                     "fraction passes must be issued within the front steps")
  `TKS_STATIC_ASSERT(a_sum_q_in_control, ControlSumQ <= ControlLast,
                     "q output must be summed before the root starts")

  // ==========================================================================
  // Rounding and saturation
  // ==========================================================================

  // Round half up by shift bits, as an increment by the first dropped bit
  function automatic product_t round_shift(product_t value, int unsigned shift);
    return (value >>> shift) + product_t'({1'b0, value[shift-1]});
  endfunction

  function automatic data_t sat_data(product_t value);
    if (value > product_t'(2 ** (DataW - 1) - 1)) begin
      return data_t'(2 ** (DataW - 1) - 1);
    end else if (value < -product_t'(2 ** (DataW - 1))) begin
      return data_t'(-(2 ** (DataW - 1)));
    end
    return data_t'(value);
  endfunction

  // Register format, R(x, 6) saturated to 18 bits
  function automatic logic signed [ValueW-1:0] register_value(data_t value);
    logic signed [DataW:0] rounded;
    rounded = ((DataW + 1)'(value) + (DataW + 1)'(2 ** (ValueShift - 1))) >>> ValueShift;
    if (rounded > (DataW + 1)'(2 ** (ValueW - 1) - 1)) begin
      return ValueW'(2 ** (ValueW - 1) - 1);
    end else if (rounded < -(DataW + 1)'(2 ** (ValueW - 1))) begin
      return ValueW'(-(2 ** (ValueW - 1)));
    end
    return ValueW'(rounded);
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  seq_state_e state_q;
  seq_state_e state_d;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_d;
  logic start;
  logic abandon;
  logic park_done_q;
  logic park_take;
  logic inverse_take;
  logic rot_take;
  logic root_done;
  logic set_done;

  assign start = token_valid_i && running_i && state_q == StIdle;
  assign abandon = state_q != StIdle && !running_i;
  assign park_take = rot_take && state_q == StFront && !park_done_q;
  assign inverse_take = rot_take && state_q == StInverse;
  assign set_done = state_q == StSet && set_done_i;

  always_comb begin
    state_d = state_q;
    step_d  = step_q;

    unique case (state_q)
      StIdle: begin
        if (start) begin
          state_d = StFront;
          step_d  = '0;
        end
      end
      StFront: begin
        if (step_q != FrontLast) begin
          step_d = step_q + 1'b1;
        end else if (park_done_q || park_take) begin
          state_d = StControl;
          step_d  = '0;
        end
      end
      StControl: begin
        step_d = step_q + 1'b1;
        if (step_q == ControlLast) begin
          state_d = StRoot;
        end
      end
      StRoot: begin
        if (root_done) begin
          state_d = StInverse;
        end
      end
      StInverse: begin
        if (inverse_take) begin
          state_d = StSet;
        end
      end
      StSet: begin
        if (set_done_i) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase

    if (abandon) begin
      state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      step_q      <= '0;
      park_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      step_q  <= step_d;
      if (start) begin
        park_done_q <= 1'b0;
      end else if (park_take) begin
        park_done_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Copy at the token
  // ==========================================================================

  typedef struct packed {
    logic                     decouple;
    logic [GainW-1:0]         kp_d;
    logic [GainW-1:0]         ki_d;
    logic [GainW-1:0]         kp_q;
    logic [GainW-1:0]         ki_q;
    logic [GainW-1:0]         ld;
    logic [GainW-1:0]         lq;
    logic [GainW-1:0]         psi;
    logic [GainW-1:0]         advance;
    logic [GainW-1:0]         mod_limit;
    logic [AngleW-1:0]        theta;
    logic signed [SpeedW-1:0] omega;
  } copy_t;

  copy_t copy_q;
  mod_job_t job_q;
  logic signed [ClarkeW-1:0] clarke_alpha_q;
  logic signed [ClarkeW-1:0] clarke_beta_q;

  always_ff @(posedge clk_i) begin
    if (start) begin
      copy_q.decouple <= cfg_i.decouple;
      copy_q.kp_d <= cfg_i.kp_d;
      copy_q.ki_d <= cfg_i.ki_d;
      copy_q.kp_q <= cfg_i.kp_q;
      copy_q.ki_q <= cfg_i.ki_q;
      copy_q.ld <= cfg_i.ld;
      copy_q.lq <= cfg_i.lq;
      copy_q.psi <= cfg_i.psi;
      copy_q.advance <= cfg_i.advance;
      copy_q.mod_limit <= cfg_i.mod_limit;
      copy_q.theta <= token_i.theta;
      copy_q.omega <= token_i.omega;

      job_q.vdc <= AdcWMax'(token_i.vdc[ADC_W-1:0]);
      job_q.period <= cfg_i.period;
      job_q.double_update <= cfg_i.double_update;
      job_q.trig_delay <= cfg_i.trig_delay;
      job_q.duty_mode <= mode_i == ModeDuty;
      job_q.duty_a <= cfg_i.duty_a;
      job_q.duty_b <= cfg_i.duty_b;
      job_q.duty_c <= cfg_i.duty_c;
      job_q.min_pulse <= cfg_i.min_pulse;

      clarke_alpha_q <= (ClarkeW'(token_i.current_a) <<< 1) - ClarkeW'(token_i.current_b) -
          ClarkeW'(token_i.current_c);
      clarke_beta_q <= ClarkeW'(token_i.current_b) - ClarkeW'(token_i.current_c);
    end
  end

  assign mod_job_o = job_q;

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================

  mul_op_e                         op_issue;
  logic signed [         MulW-1:0] operand_a;
  logic signed [         MulW-1:0] operand_b;
  mul_op_e                         op_out;
  logic        [          OpW-1:0] op_tag;
  product_t                        product;

  logic        [      CyclesW-1:0] cycles_per_update;
  logic        [        VoltW-1:0] vdc_scaled;
  logic        [     AdvanceW-1:0] advance_cycles_q;
  logic        [LimitProductW-1:0] limit_product_q;
  logic        [        VoltW-1:0] limit_whole;
  logic        [   LimitFracW-1:0] limit_fraction;
  data_t                           wld_q;
  data_t                           wlq_q;
  data_t                           wpsi_q;
  data_t                           id_q;
  data_t                           iq_q;
  data_t                           error_d;
  data_t                           error_q;
  data_t                           vd;
  logic        [        VoltW-1:0] vd_magnitude;
  data_t                           vq;
  data_t                           ff_d_q;
  data_t                           ff_q_q;

  assign cycles_per_update = job_q.double_update ? CyclesW'(job_q.period) :
      CyclesW'(job_q.period) << 1;
  assign vdc_scaled = VoltW'(job_q.vdc[ADC_W-1:0]) << (VoltW - ADC_W);
  assign {limit_whole, limit_fraction} = limit_product_q;

  always_comb begin
    op_issue  = OpNone;
    operand_a = '0;
    operand_b = '0;

    if (state_q == StFront) begin
      unique case (step_q)
        FrontAlpha: begin
          op_issue  = OpAlpha;
          operand_a = MulW'(clarke_alpha_q);
          operand_b = MulW'(ClarkeAlpha);
        end
        FrontBeta: begin
          op_issue  = OpBeta;
          operand_a = MulW'(clarke_beta_q);
          operand_b = MulW'(ClarkeBeta);
        end
        FrontAdvance: begin
          op_issue  = OpAdvance;
          operand_a = MulW'(copy_q.advance);
          operand_b = MulW'(cycles_per_update);
        end
        FrontLimit: begin
          op_issue  = OpLimit;
          operand_a = MulW'(vdc_scaled);
          operand_b = MulW'(copy_q.mod_limit);
        end
        FrontLd: begin
          op_issue  = OpLd;
          operand_a = MulW'(copy_q.omega);
          operand_b = MulW'(copy_q.ld);
        end
        FrontLq: begin
          op_issue  = OpLq;
          operand_a = MulW'(copy_q.omega);
          operand_b = MulW'(copy_q.lq);
        end
        FrontAdvLow: begin
          op_issue  = OpAdvLow;
          operand_a = MulW'(copy_q.omega);
          operand_b = MulW'(advance_cycles_q[AdvanceSplit-1:0]);
        end
        FrontAdvHigh: begin
          op_issue  = OpAdvHigh;
          operand_a = MulW'(copy_q.omega);
          operand_b = MulW'(advance_cycles_q[AdvanceW-1:AdvanceSplit]);
        end
        FrontPsi: begin
          op_issue  = OpPsi;
          operand_a = MulW'(copy_q.omega);
          operand_b = MulW'(copy_q.psi);
        end
        FrontCross: begin
          op_issue  = OpCross;
          operand_a = MulW'(limit_fraction);
          operand_b = MulW'(limit_whole);
        end
        FrontSquare: begin
          op_issue  = OpSquare;
          operand_a = MulW'(limit_fraction);
          operand_b = MulW'(limit_fraction);
        end
        default: ;
      endcase
    end else if (state_q == StControl) begin
      unique case (step_q)
        ControlKiD: begin
          op_issue  = OpKiD;
          operand_a = MulW'(error_d);
          operand_b = MulW'(copy_q.ki_d);
        end
        ControlKpD: begin
          op_issue  = OpKpD;
          operand_a = MulW'(error_d);
          operand_b = MulW'(copy_q.kp_d);
        end
        ControlFfD: begin
          op_issue  = OpFfD;
          operand_a = MulW'(wlq_q);
          operand_b = MulW'(iq_q);
        end
        ControlKiQ: begin
          op_issue  = OpKiQ;
          operand_a = MulW'(error_q);
          operand_b = MulW'(copy_q.ki_q);
        end
        ControlKpQ: begin
          op_issue  = OpKpQ;
          operand_a = MulW'(error_q);
          operand_b = MulW'(copy_q.kp_q);
        end
        ControlFfQ: begin
          op_issue  = OpFfQ;
          operand_a = MulW'(wld_q);
          operand_b = MulW'(id_q);
        end
        // Whole part of A^2 - (2^16 vd)^2 as a product of sum and difference
        ControlRadicand: begin
          op_issue  = OpRadicand;
          operand_a = MulW'(limit_whole - vd_magnitude);
          operand_b = MulW'((VoltW + 1)'(limit_whole) + (VoltW + 1)'(vd_magnitude));
        end
        default: ;
      endcase
    end
  end

  tks_foc_mul #(
      .OPERAND_W(MulW),
      .SPLIT    (MulSplit),
      .TAG_W    (OpW)
  ) u_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (abandon),
      .tag_i    (op_issue),
      .a_i      (operand_a),
      .b_i      (operand_b),
      .tag_o    (op_tag),
      .product_o(product)
  );

  assign op_out = mul_op_e'(op_tag);


  // ==========================================================================
  // Front: Clarke, angle advance, limit and decoupling
  // ==========================================================================

  logic signed [DataW-1:0] park_x_q;
  logic [AdvanceSumW-1:0] advance_low_q;
  logic [AdvanceSumW-1:0] advance_sum;
  logic [AdvAngleW-1:0] advance_turn;
  logic [AdvanceFracW-1:0] unused_advance_fraction;
  logic [AdvAngleW-1:0] advance_turn_q;
  logic [AdvAngleW-1:0] theta_adv_q;
  logic [AdvAngleW-1:0] theta_scaled;

  assign theta_scaled = AdvAngleW'(copy_q.theta) << AngleShift;

  // Only the low 44 bits reach the wrapped angle, so the sum stops there
  assign advance_sum = (AdvanceSumW'(product) << AdvanceSplit) + advance_low_q +
      AdvanceSumW'(2 ** (AdvanceFracW - 1));
  assign {advance_turn, unused_advance_fraction} = advance_sum;

  always_ff @(posedge clk_i) begin
    unique case (op_out)
      OpAlpha:   park_x_q <= sat_data(round_shift(product, ClarkeShift));
      OpAdvance: advance_cycles_q <= product[AdvanceW-1:0];
      OpLimit:   limit_product_q <= product[LimitProductW-1:0];
      OpLd:      wld_q <= sat_data(round_shift(product, 4));
      OpLq:      wlq_q <= sat_data(round_shift(product, 4));
      OpPsi:     wpsi_q <= sat_data(round_shift(product, 4));
      OpAdvLow:  advance_low_q <= product[AdvanceSumW-1:0];
      OpAdvHigh: advance_turn_q <= advance_turn;
      default:   ;
    endcase

    if (state_q == StFront && step_q == FrontTheta) begin
      theta_adv_q <= theta_scaled + advance_turn_q;
    end
  end

  // Decoupling terms, taken by the PI sums
  always_ff @(posedge clk_i) begin
    unique case (op_out)
      OpFfD:   ff_d_q <= copy_q.decouple ? sat_data(-round_shift(product, DataFracW)) : '0;
      OpFfQ: begin
        ff_q_q <= copy_q.decouple ?
            sat_data(round_shift(product + (product_t'(wpsi_q) <<< DataFracW), DataFracW)) : '0;
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Park result
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (park_take) begin
      id_q <= rot_x_i;
      iq_q <= rot_y_i;
    end
  end

  // ==========================================================================
  // PI controllers and voltage limit
  // ==========================================================================

  tks_foc_pi #(
      .PRODUCT_W(ProductW)
  ) u_pi (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .running_i     (running_i),
      .mode_i        (mode_i),
      .start_i       (start),
      .park_i        (park_take),
      .sum_d_i       (state_q == StControl && step_q == ControlSumD),
      .clamp_d_i     (state_q == StControl && step_q == ControlClampD),
      .sum_q_i       (state_q == StControl && step_q == ControlSumQ),
      .root_wait_i   (state_q == StRoot),
      .product_i     (product),
      .limit_i       (op_out == OpLimit),
      .cross_i       (op_out == OpCross),
      .square_i      (op_out == OpSquare),
      .ki_d_i        (op_out == OpKiD),
      .kp_d_i        (op_out == OpKpD),
      .ki_q_i        (op_out == OpKiQ),
      .kp_q_i        (op_out == OpKpQ),
      .radicand_i    (op_out == OpRadicand),
      .id_i          (rot_x_i),
      .iq_i          (rot_y_i),
      .limit_whole_i (limit_whole),
      .ff_d_i        (ff_d_q),
      .ff_q_i        (ff_q_q),
      .error_d_o     (error_d),
      .error_q_o     (error_q),
      .vd_o          (vd),
      .vd_magnitude_o(vd_magnitude),
      .vq_o          (vq),
      .root_done_o   (root_done)
  );

  // ==========================================================================
  // Rotator requests
  // ==========================================================================

  logic rot_valid_q;
  logic signed [DataW-1:0] rot_x_q;
  logic signed [DataW-1:0] rot_y_q;
  logic [AdvAngleW-1:0] rot_angle_q;
  logic park_issue;
  logic inverse_issue;

  assign park_issue = op_out == OpBeta;
  assign inverse_issue = state_q == StRoot && root_done;

  always_ff @(posedge clk_i) begin
    if (park_issue) begin
      rot_x_q     <= park_x_q;
      rot_y_q     <= sat_data(round_shift(product, ClarkeShift));
      rot_angle_q <= -theta_scaled;
    end else if (inverse_issue) begin
      rot_x_q     <= vd;
      rot_y_q     <= vq;
      rot_angle_q <= theta_adv_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_valid_q <= 1'b0;
    end else begin
      rot_valid_q <= (park_issue || inverse_issue) && !abandon;
    end
  end

  assign rot_valid_o = rot_valid_q && running_i;
  assign rot_x_o     = rot_x_q;
  assign rot_y_o     = rot_y_q;
  assign rot_angle_o = rot_angle_q;

  // The rotator drops its vector in flight whenever the block leaves RUNNING,
  // so every result that returns belongs to the update in flight
  assign rot_take    = rot_valid_i;

  // ==========================================================================
  // Modulator requests
  // ==========================================================================

  logic mod_start_q;
  logic mod_vec_valid_q;
  logic signed [DataW-1:0] mod_alpha_q;
  logic signed [DataW-1:0] mod_beta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_start_q     <= 1'b0;
      mod_vec_valid_q <= 1'b0;
    end else begin
      mod_start_q     <= park_issue && !abandon;
      mod_vec_valid_q <= inverse_take && !abandon;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inverse_take) begin
      mod_alpha_q <= rot_x_i;
      mod_beta_q  <= rot_y_i;
    end
  end

  assign mod_start_o     = mod_start_q && running_i;
  assign mod_vec_valid_o = mod_vec_valid_q && running_i;
  assign mod_alpha_o     = mod_alpha_q;
  assign mod_beta_o      = mod_beta_q;

  // ==========================================================================
  // Results and status
  // ==========================================================================

  logic signed [ValueW-1:0] id_value_q;
  logic signed [ValueW-1:0] iq_value_q;
  logic signed [ValueW-1:0] vd_value_q;
  logic signed [ValueW-1:0] vq_value_q;

  always_ff @(posedge clk_i) begin
    if (park_take) begin
      id_value_q <= register_value(rot_x_i);
      iq_value_q <= register_value(rot_y_i);
    end
    if (state_q == StControl && step_q == ControlRadicand) begin
      vd_value_q <= register_value(vd);
    end
    if (inverse_take) begin
      vq_value_q <= register_value(rot_y_q);
    end
  end

  assign result_o.id        = id_value_q;
  assign result_o.iq        = iq_value_q;
  assign result_o.vd        = vd_value_q;
  assign result_o.vq        = vq_value_q;
  assign result_o.vdc       = job_q.vdc;
  assign result_o.theta_adv = theta_adv_q;

  assign result_valid_o     = set_done && running_i;
  assign busy_o             = state_q != StIdle && running_i && !set_done;

  logic unused_inputs;

  assign unused_inputs = ^token_i.vdc;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [AgeW-1:0] start_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_age_q <= '1;
    end else if (mod_start_o) begin
      start_age_q <= AgeW'(1);
    end else if (start_age_q != '1) begin
      start_age_q <= start_age_q + 1'b1;
    end
  end

  `TKS_ASSERT(a_token_when_idle, clk_i, rst_ni, !(token_valid_i && state_q != StIdle))
  `TKS_ASSERT(a_passes_apart, clk_i, rst_ni, !(rot_valid_o && !rot_ready_i))
  `TKS_ASSERT(a_rot_expected, clk_i, rst_ni,
              !(rot_take && state_q != StFront && state_q != StInverse))
  `TKS_ASSERT(a_park_once, clk_i, rst_ni, !(rot_take && state_q == StFront && park_done_q))
  `TKS_ASSERT(a_modulator_lead, clk_i, rst_ni,
              !(mod_vec_valid_o && start_age_q < AgeW'(ModLeadMin)))
  `TKS_ASSERT(a_set_when_waiting, clk_i, rst_ni, !(set_done_i && running_i && state_q != StSet))

  `TKS_ASSERT_KNOWN(a_busy_known, clk_i, rst_ni, busy_o)
  `TKS_ASSERT_KNOWN(a_rot_valid_known, clk_i, rst_ni, rot_valid_o)
  `TKS_ASSERT_KNOWN(a_mod_start_known, clk_i, rst_ni, mod_start_o)
  `TKS_ASSERT_KNOWN(a_mod_vec_valid_known, clk_i, rst_ni, mod_vec_valid_o)
  `TKS_ASSERT_KNOWN(a_result_valid_known, clk_i, rst_ni, result_valid_o)

endmodule
