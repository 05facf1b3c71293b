// ============================================================================
// tks_enc_frontend.sv : encoder trim, amplitude window and stale timer
// ============================================================================

`include "tks_assert.svh"

module tks_enc_frontend
  import tks_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 18
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic signed [SAMPLE_W-1:0] sin_i,
    input  logic signed [SAMPLE_W-1:0] cos_i,
    output logic                       ready_o,
    input  enc_cfg_t                   cfg_i,
    output logic                       out_valid_o,
    output logic                       out_ok_o,
    output logic signed [SAMPLE_W-1:0] out_sin_o,
    output logic signed [SAMPLE_W-1:0] out_cos_o,
    output logic                       amp_fault_o,
    output logic                       stale_fault_o,
    output logic                       loss_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned Latency     = 5;
  localparam int unsigned GainFracW   = 15;
  localparam int unsigned DiffW       = OffsetW + 1;
  localparam int unsigned DiffLowW    = 16;
  localparam int unsigned DiffHighW   = DiffW - DiffLowW;
  localparam int unsigned LowProdW    = DiffLowW + GainW + 1;
  localparam int unsigned HighProdW   = DiffHighW + GainW + 1;
  localparam int unsigned TrimW       = HighProdW + 2;
  localparam int unsigned SquareLowW  = SAMPLE_W / 2;
  localparam int unsigned SquareHighW = SAMPLE_W - SquareLowW;
  localparam int unsigned SumW        = 2 * SAMPLE_W + 2;
  localparam int unsigned AmpShift    = 2 * SAMPLE_W - AmpW;
  localparam int unsigned InvCountW   = 17;
  localparam int unsigned StaleCountW = StaleW + 1;
  // verilog_format: on

  localparam logic [LowProdW-1:0] RoundHalf = LowProdW'(1) << (GainFracW - 1);
  localparam logic signed [SAMPLE_W-1:0] SampleMax = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SampleMin = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic [InvCountW-1:0] InvCountMax = InvCountW'(1) << 16;
  localparam logic [StaleCountW-1:0] StaleCountMax = StaleCountW'(1) << StaleW;

  `TKS_STATIC_ASSERT(a_sample_w_range, SAMPLE_W >= 10 && SAMPLE_W <= SampleWMax,
                     "SAMPLE_W must lie in 10 to 24")

  // ==========================================================================
  // Intake
  // ==========================================================================

  logic ready_q;
  logic accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;
  assign accept  = valid_i && ready_q;

  // Sample and enable pipelines, one entry per stage
  logic [Latency:1] valid_q;
  logic [Latency:1] enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      enable_q <= '0;
    end else begin
      valid_q  <= {valid_q[Latency-1:1], accept && cfg_i.enable};
      enable_q <= {enable_q[Latency-1:1], cfg_i.enable};
    end
  end

  // ==========================================================================
  // Stage 1: offset
  // ==========================================================================

  logic signed [DiffW-1:0] sin_diff_q;
  logic signed [DiffW-1:0] cos_diff_q;

  always_ff @(posedge clk_i) begin
    sin_diff_q <= DiffW'(sin_i) - DiffW'($signed(cfg_i.sin_offset));
    cos_diff_q <= DiffW'(cos_i) - DiffW'($signed(cfg_i.cos_offset));
  end

  // ==========================================================================
  // Stage 2: gain partial products
  // ==========================================================================

  // The 25 x 16 product is split at bit 16 of the difference. The rounding
  // half is added to the low product, which has no sign.
  function automatic logic [LowProdW-1:0] low_product(logic [DiffLowW-1:0] lower,
                                                      logic [GainW-1:0] gain);
    return LowProdW'(lower) * LowProdW'(gain) + RoundHalf;
  endfunction

  function automatic logic signed [HighProdW-1:0] high_product(logic signed [DiffHighW-1:0] upper,
                                                               logic [GainW-1:0] gain);
    return HighProdW'(upper) * $signed(HighProdW'({1'b0, gain}));
  endfunction

  logic        [ LowProdW-1:0] sin_low_q;
  logic        [ LowProdW-1:0] cos_low_q;
  logic signed [HighProdW-1:0] sin_high_q;
  logic signed [HighProdW-1:0] cos_high_q;

  always_ff @(posedge clk_i) begin
    sin_low_q  <= low_product(sin_diff_q[DiffLowW-1:0], cfg_i.sin_gain);
    cos_low_q  <= low_product(cos_diff_q[DiffLowW-1:0], cfg_i.cos_gain);
    sin_high_q <= high_product(sin_diff_q[DiffW-1:DiffLowW], cfg_i.sin_gain);
    cos_high_q <= high_product(cos_diff_q[DiffW-1:DiffLowW], cfg_i.cos_gain);
  end

  // ==========================================================================
  // Stage 3: trim sum and saturation
  // ==========================================================================

  function automatic logic signed [SAMPLE_W-1:0] trim(logic signed [HighProdW-1:0] high,
                                                      logic [LowProdW-1:0] low);
    logic signed [TrimW-1:0] value;
    logic [TrimW-SAMPLE_W:0] upper;
    value = (TrimW'(high) <<< (DiffLowW - GainFracW)) + $signed(TrimW'(low >> GainFracW));
    upper = value[TrimW-1:SAMPLE_W-1];
    if ((&upper) || !(|upper)) begin
      return value[SAMPLE_W-1:0];
    end
    return value[TrimW-1] ? SampleMin : SampleMax;
  endfunction

  logic signed [SAMPLE_W-1:0] sin_trim_q;
  logic signed [SAMPLE_W-1:0] cos_trim_q;

  always_ff @(posedge clk_i) begin
    sin_trim_q <= trim(sin_high_q, sin_low_q);
    cos_trim_q <= trim(cos_high_q, cos_low_q);
  end

  // ==========================================================================
  // Stage 4: square partial products
  // ==========================================================================

  // t^2 = hi^2 * 2^(2L) + hi * lo * 2^(L+1) + lo^2 with lo the unsigned low L
  // bits. hi^2 and lo^2 do not overlap, so they are joined into one term.
  function automatic logic signed [SumW-1:0] square_outer(logic signed [SAMPLE_W-1:0] value);
    logic signed [SquareHighW-1:0] upper;
    logic        [ SquareLowW-1:0] lower;
    upper = value[SAMPLE_W-1:SquareLowW];
    lower = value[SquareLowW-1:0];
    return (SumW'(upper) * SumW'(upper) <<< (2 * SquareLowW)) | SumW'(lower * lower);
  endfunction

  function automatic logic signed [SumW-1:0] square_cross(logic signed [SAMPLE_W-1:0] value);
    logic signed [SquareHighW-1:0] upper;
    logic        [ SquareLowW-1:0] lower;
    upper = value[SAMPLE_W-1:SquareLowW];
    lower = value[SquareLowW-1:0];
    return (SumW'(upper) * $signed(SumW'({1'b0, lower}))) <<< (SquareLowW + 1);
  endfunction

  logic signed [    SumW-1:0] sin_outer_q;
  logic signed [    SumW-1:0] sin_cross_q;
  logic signed [    SumW-1:0] cos_outer_q;
  logic signed [    SumW-1:0] cos_cross_q;
  logic                       zero_q;
  logic signed [SAMPLE_W-1:0] sin_square_stage_q;
  logic signed [SAMPLE_W-1:0] cos_square_stage_q;

  always_ff @(posedge clk_i) begin
    sin_outer_q        <= square_outer(sin_trim_q);
    sin_cross_q        <= square_cross(sin_trim_q);
    cos_outer_q        <= square_outer(cos_trim_q);
    cos_cross_q        <= square_cross(cos_trim_q);
    zero_q             <= (sin_trim_q == '0) && (cos_trim_q == '0);
    sin_square_stage_q <= sin_trim_q;
    cos_square_stage_q <= cos_trim_q;
  end

  // ==========================================================================
  // Stage 5: amplitude window
  // ==========================================================================

  // Both bounds are checked on the unscaled sum of squares, so each compare
  // is one carry chain over the four terms and no floor division is needed.
  logic signed [SumW-1:0] amp_min_scaled;
  logic signed [SumW-1:0] amp_max_scaled;
  logic signed [SumW-1:0] min_margin;
  logic signed [SumW-1:0] max_margin;
  logic                   ok_d;

  assign amp_min_scaled = SumW'(cfg_i.amp_min) << AmpShift;
  assign amp_max_scaled = (SumW'(cfg_i.amp_max) << AmpShift) | ((SumW'(1) << AmpShift) - 1);

  assign min_margin = sin_outer_q + sin_cross_q + cos_outer_q + cos_cross_q - amp_min_scaled;
  assign max_margin = amp_max_scaled - sin_outer_q - sin_cross_q - cos_outer_q - cos_cross_q;

  assign ok_d = !zero_q && !min_margin[SumW-1] && !max_margin[SumW-1];

  logic                       ok_q;
  logic signed [SAMPLE_W-1:0] sin_out_q;
  logic signed [SAMPLE_W-1:0] cos_out_q;

  always_ff @(posedge clk_i) begin
    ok_q      <= ok_d;
    sin_out_q <= sin_square_stage_q;
    cos_out_q <= cos_square_stage_q;
  end

  assign out_valid_o = valid_q[Latency];
  assign out_ok_o    = valid_q[Latency] && ok_q;
  assign out_sin_o   = sin_out_q;
  assign out_cos_o   = cos_out_q;

  // ==========================================================================
  // Invalid run
  // ==========================================================================

  logic [InvCountW-1:0] invalid_count_q;
  logic                 amp_cond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalid_count_q <= '0;
    end else if (!cfg_i.enable) begin
      invalid_count_q <= '0;
    end else if (out_valid_o) begin
      if (out_ok_o) begin
        invalid_count_q <= '0;
      end else if (invalid_count_q != InvCountMax) begin
        invalid_count_q <= invalid_count_q + 1'b1;
      end
    end
  end

  assign amp_cond = cfg_i.enable && (invalid_count_q > InvCountW'(cfg_i.invalid_limit));

  // ==========================================================================
  // Stale timer
  // ==========================================================================

  // The timer runs Latency cycles behind the ports, because validity is known
  // only as a sample leaves the pipeline. Judging each gap there, instead of
  // counting from the handshake and comparing at once, avoids false trips on
  // valid samples spaced just under the limit. Enabling restarts the timer
  // through the same delay.
  logic [StaleCountW-1:0] stale_count_q;
  logic                   stale_cond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_count_q <= '0;
    end else if (!cfg_i.enable || !enable_q[Latency]) begin
      stale_count_q <= '0;
    end else if (out_ok_o) begin
      stale_count_q <= StaleCountW'(1);
    end else if (stale_count_q != StaleCountMax) begin
      stale_count_q <= stale_count_q + 1'b1;
    end
  end

  assign stale_cond = cfg_i.enable && !out_ok_o &&
                      (stale_count_q > StaleCountW'(cfg_i.stale_limit));

  // ==========================================================================
  // Conditions
  // ==========================================================================

  assign amp_fault_o = amp_cond;
  assign stale_fault_o = stale_cond;
  assign loss_o = !cfg_i.enable || amp_cond || stale_cond;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_ready_held, clk_i, rst_ni, ready_o |=> ready_o)
  `TKS_ASSERT(a_no_sample_lost, clk_i, rst_ni, accept && cfg_i.enable |-> ##Latency out_valid_o)
  `TKS_ASSERT(a_ok_needs_valid, clk_i, rst_ni, out_ok_o |-> out_valid_o)
  `TKS_ASSERT(a_invalid_count_bound, clk_i, rst_ni,
              invalid_count_q <= InvCountMax |=> invalid_count_q <= InvCountMax)
  `TKS_ASSERT(a_stale_count_bound, clk_i, rst_ni,
              stale_count_q <= StaleCountMax |=> stale_count_q <= StaleCountMax)
  `TKS_ASSERT(a_quiet_while_disabled, clk_i, rst_ni,
              !cfg_i.enable |-> !amp_fault_o && !stale_fault_o && loss_o)
  `TKS_COVER(c_amp_cond_seen, clk_i, rst_ni, amp_fault_o)
  `TKS_COVER(c_stale_cond_seen, clk_i, rst_ni, stale_fault_o)
  `TKS_COVER(c_trim_saturated, clk_i, rst_ni,
             out_valid_o && (out_sin_o == SampleMin || out_sin_o == SampleMax))
  `TKS_ASSERT_KNOWN(a_ready_known, clk_i, rst_ni, ready_o)
  `TKS_ASSERT_KNOWN(a_out_valid_known, clk_i, rst_ni, out_valid_o)
  `TKS_ASSERT_KNOWN(a_conditions_known, clk_i, rst_ni, {amp_fault_o, stale_fault_o, loss_o})

endmodule
