// ============================================================================
// tks_foc_pi.sv : PI controllers, voltage limit and integrators
// ============================================================================

`include "tks_assert.svh"

module tks_foc_pi
  import tks_foc_pkg::*;
#(
    parameter int unsigned PRODUCT_W = 50
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cfg_t                        cfg_i,
    input  logic                        running_i,
    input  mode_e                       mode_i,
    // Update steps
    input  logic                        start_i,
    input  logic                        park_i,
    input  logic                        sum_d_i,
    input  logic                        clamp_d_i,
    input  logic                        sum_q_i,
    input  logic                        root_wait_i,
    // Products of the shared multiplier
    input  logic signed [PRODUCT_W-1:0] product_i,
    input  logic                        limit_i,
    input  logic                        cross_i,
    input  logic                        square_i,
    input  logic                        ki_d_i,
    input  logic                        kp_d_i,
    input  logic                        ki_q_i,
    input  logic                        kp_q_i,
    input  logic                        radicand_i,
    // Park currents, limit and decoupling terms
    input  logic signed [    DataW-1:0] id_i,
    input  logic signed [    DataW-1:0] iq_i,
    input  logic        [DataFracW-1:0] limit_whole_i,
    input  logic signed [    DataW-1:0] ff_d_i,
    input  logic signed [    DataW-1:0] ff_q_i,
    // Errors and limited voltages
    output logic signed [    DataW-1:0] error_d_o,
    output logic signed [    DataW-1:0] error_q_o,
    output logic signed [    DataW-1:0] vd_o,
    output logic        [DataFracW-1:0] vd_magnitude_o,
    output logic signed [    DataW-1:0] vq_o,
    output logic                        root_done_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned VoltW = DataFracW;
  localparam int unsigned LimitFracW = GainW;
  localparam int unsigned LimitProductW = VoltW + LimitFracW;
  localparam int unsigned RadicandW = 2 * VoltW;
  localparam int unsigned SpillW = LimitProductW + LimitFracW + 1;
  localparam int unsigned TermW = SpillW - 2 * LimitFracW;
  localparam int unsigned RefShift = 6;
  localparam int unsigned IntegShift = IntegFracW - DataFracW;
  localparam int unsigned SumW = DataW + 4;

  `TKS_STATIC_ASSERT(a_product_w_range, PRODUCT_W > IntegW, "PRODUCT_W must hold an integrator sum")

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [DataW-1:0] data_t;
  typedef logic signed [IntegW-1:0] integ_t;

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

  function automatic integ_t sat_integ(product_t value);
    if (value > product_t'({1'b0, {(IntegW - 1) {1'b1}}})) begin
      return {1'b0, {(IntegW - 1) {1'b1}}};
    end else if (value < -product_t'({1'b1, {(IntegW - 1) {1'b0}}})) begin
      return {1'b1, {(IntegW - 1) {1'b0}}};
    end
    return integ_t'(value);
  endfunction

  function automatic data_t clamp(data_t value, logic [VoltW-1:0] limit);
    data_t bound;
    bound = data_t'(limit);
    if (value > bound) begin
      return bound;
    end else if (value < -bound) begin
      return -bound;
    end
    return value;
  endfunction

  // Beyond the limit with the error driving further into it
  function automatic logic held(data_t value, logic [VoltW-1:0] limit, data_t error);
    data_t bound;
    bound = data_t'(limit);
    return (value > bound && error > 0) || (value < -bound && error < 0);
  endfunction

  function automatic data_t error_of(logic signed [RefW-1:0] reference, data_t current);
    logic signed [DataW:0] difference;
    difference = ((DataW + 1)'(reference) <<< RefShift) - (DataW + 1)'(current);
    return sat_data(product_t'(difference));
  endfunction

  function automatic data_t pi_output(data_t proportional, integ_t integral, data_t forward);
    logic signed [SumW-1:0] sum;
    sum = SumW'(proportional) + SumW'(integral >>> IntegShift) + SumW'(forward) +
        SumW'({1'b0, integral[IntegShift-1]});
    return sat_data(product_t'(sum));
  endfunction

  // ==========================================================================
  // Copy at the token
  // ==========================================================================

  typedef struct packed {
    mode_e                  mode;
    logic signed [RefW-1:0] id_ref;
    logic signed [RefW-1:0] iq_ref;
    logic signed [RefW-1:0] vd_ref;
    logic signed [RefW-1:0] vq_ref;
  } copy_t;

  copy_t  copy_q;
  integ_t integ_d_q;
  integ_t integ_q_q;
  integ_t snap_d_q;
  integ_t snap_q_q;
  logic   integ_live;
  logic   current;

  assign integ_live = running_i && mode_i == ModeCurrent;
  assign current    = copy_q.mode == ModeCurrent;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      copy_q.mode <= mode_i;
      copy_q.id_ref <= cfg_i.id_ref;
      copy_q.iq_ref <= cfg_i.iq_ref;
      copy_q.vd_ref <= cfg_i.vd_ref;
      copy_q.vq_ref <= cfg_i.vq_ref;

      // The update works on the integrators of its token cycle, the same
      // cycle as the register copy, so a later clear cannot tear an update.
      snap_d_q <= integ_live ? integ_d_q : '0;
      snap_q_q <= integ_live ? integ_q_q : '0;
    end
  end

  // ==========================================================================
  // Errors
  // ==========================================================================

  data_t error_d_q;
  data_t error_q_q;

  always_ff @(posedge clk_i) begin
    if (park_i) begin
      error_d_q <= error_of(copy_q.id_ref, id_i);
      error_q_q <= error_of(copy_q.iq_ref, iq_i);
    end
  end

  // ==========================================================================
  // Limit products
  // ==========================================================================

  logic [VoltW-1:0] vmax_q;
  logic [LimitProductW-1:0] fraction_cross_q;
  logic [SpillW-1:0] fraction_spill;
  logic [TermW-1:0] fraction_term;
  logic [TermW-1:0] fraction_term_q;
  logic [2*LimitFracW-1:0] unused_fraction_spill;

  // With A = 2^16 W + F, (A - B)(A + B) is 2^32 (W - |vd|)(W + |vd|) plus
  // 2^17 W F + F^2. The last two terms do not depend on vd, so their part of
  // the radicand is formed from the front products and the control steps need
  // one pass only.
  assign fraction_spill = (SpillW'(fraction_cross_q) << (LimitFracW + 1)) +
      SpillW'(product_i[2*LimitFracW-1:0]);
  assign {fraction_term, unused_fraction_spill} = fraction_spill;

  always_ff @(posedge clk_i) begin
    if (limit_i) vmax_q <= VoltW'(round_shift(product_i, LimitFracW));
    if (cross_i) fraction_cross_q <= product_i[LimitProductW-1:0];
    if (square_i) fraction_term_q <= fraction_term;
  end

  // ==========================================================================
  // PI sums and d limit
  // ==========================================================================

  integ_t             next_d_q;
  integ_t             next_q_q;
  data_t              prop_d_q;
  data_t              prop_q_q;
  data_t              u_d_q;
  data_t              u_q_q;
  data_t              u_d;
  data_t              u_q;
  data_t              vd_q;
  logic   [VoltW-1:0] vd_magnitude_q;
  logic               hold_d_q;
  logic               beyond_d_q;
  logic   [DataW-1:0] u_d_magnitude;
  logic               beyond_d;
  data_t              vd;

  assign u_d_magnitude = u_d_q < 0 ? DataW'(-u_d_q) : DataW'(u_d_q);

  // 2^16 |u_d| > A exactly when |u_d| exceeds the whole part of A
  assign beyond_d = u_d_magnitude > DataW'(limit_whole_i);

  always_comb begin
    if (!beyond_d) begin
      vd = u_d_q;
    end else if (u_d_q < 0) begin
      vd = -data_t'(vmax_q);
    end else begin
      vd = data_t'(vmax_q);
    end
  end

  // VOLTAGE and DUTY take the references in place of the PI outputs
  always_comb begin
    if (current) begin
      u_d = pi_output(prop_d_q, next_d_q, ff_d_i);
      u_q = pi_output(prop_q_q, next_q_q, ff_q_i);
    end else begin
      u_d = data_t'(copy_q.vd_ref) <<< RefShift;
      u_q = data_t'(copy_q.vq_ref) <<< RefShift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ki_d_i) next_d_q <= sat_integ(product_t'(snap_d_q) + product_i);
    if (kp_d_i) prop_d_q <= sat_data(round_shift(product_i, 12));
    if (ki_q_i) next_q_q <= sat_integ(product_t'(snap_q_q) + product_i);
    if (kp_q_i) prop_q_q <= sat_data(round_shift(product_i, 12));

    if (sum_d_i) begin
      u_d_q <= u_d;
    end
    if (clamp_d_i) begin
      vd_q           <= vd;
      vd_magnitude_q <= beyond_d ? limit_whole_i : VoltW'(u_d_magnitude);
      beyond_d_q     <= beyond_d;
      hold_d_q       <= held(u_d_q, limit_whole_i, error_d_q);
    end
    if (sum_q_i) begin
      u_q_q <= u_q;
    end
  end

  // ==========================================================================
  // Square root of the q limit
  // ==========================================================================

  logic  [    VoltW-1:0] limit_q;
  logic  [RadicandW-1:0] radicand;
  logic                  root_done;
  data_t                 vq;
  logic                  hold_q;

  // A d axis beyond its limit leaves no room for q
  assign radicand = beyond_d_q ? '0 : product_i[RadicandW-1:0] + RadicandW'(fraction_term_q);

  tks_foc_isqrt #(
      .ROOT_W(VoltW)
  ) u_isqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (radicand_i),
      .radicand_i(radicand),
      .done_o    (root_done),
      .root_o    (limit_q)
  );

  assign vq     = clamp(u_q_q, limit_q);
  assign hold_q = held(u_q_q, limit_q, error_q_q);

  // ==========================================================================
  // Integrators
  // ==========================================================================

  logic write_back;

  assign write_back = root_wait_i && root_done && current && integ_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_d_q <= '0;
      integ_q_q <= '0;
    end else if (!integ_live) begin
      integ_d_q <= '0;
      integ_q_q <= '0;
    end else if (write_back) begin
      if (!hold_d_q) begin
        integ_d_q <= next_d_q;
      end
      if (!hold_q) begin
        integ_q_q <= next_q_q;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign error_d_o      = error_d_q;
  assign error_q_o      = error_q_q;
  assign vd_o           = vd_q;
  assign vd_magnitude_o = vd_magnitude_q;
  assign vq_o           = vq;
  assign root_done_o    = root_done;

  logic unused_inputs;

  assign unused_inputs = ^cfg_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_integ_on_write_back, clk_i, rst_ni, $stable({integ_d_q, integ_q_q}) || $past
              (write_back || !integ_live))
  `TKS_ASSERT(a_integ_clear, clk_i, rst_ni, $past(integ_live)
              || (integ_d_q == '0 && integ_q_q == '0))
  `TKS_ASSERT(a_hold_when_clamped, clk_i, rst_ni, !(clamp_d_i && held(u_d_q, limit_whole_i,
                                                                      error_d_q) && !beyond_d))

  `TKS_ASSERT_KNOWN(a_root_done_known, clk_i, rst_ni, root_done_o)

endmodule
