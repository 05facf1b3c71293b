// ============================================================================
// tks_motion_xcheck.sv : ratio cross-check of the two positions
// ============================================================================

`include "tks_assert.svh"

module tks_motion_xcheck
  import tks_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   check_i,
    input  logic                   referenced_i,
    input  logic signed [PosW-1:0] pos_a_i,
    input  logic signed [PosW-1:0] pos_b_i,
    input  logic        [    31:0] ratio_i,
    input  logic signed [    31:0] offset_i,
    input  logic signed [    31:0] align_adj_i,
    input  logic        [    15:0] tol_i,
    input  logic        [    15:0] debounce_i,
    output logic        [    31:0] diff_o,
    output logic                   disagree_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned HalfW     = 16;
  localparam int unsigned ProductW  = 32;
  localparam int unsigned BaseW     = PosW + 2;
  localparam int unsigned RatioFrac = 24;
  localparam int unsigned SumW      = 66;
  localparam int unsigned SplitW    = 32;
  localparam int unsigned UpperW    = SumW - SplitW;
  localparam int unsigned DiffW     = SumW - RatioFrac;
  localparam int unsigned RunW      = 17;
  // verilog_format: on

  localparam logic [RunW-1:0] RunMax = RunW'(1) << 16;
  localparam logic signed [DiffW-1:0] DiffMax = DiffW'(32'sh7FFF_FFFF);
  localparam logic signed [DiffW-1:0] DiffMin = ~DiffMax;

  // Four negated partial products add four, and 2^23 - 1 completes the
  // rounding, see the sum below
  localparam logic [SumW-1:0] SumConstant = SumW'(4) + (SumW'(1) << (RatioFrac - 1)) - 1;

  // ==========================================================================
  // Control pipeline
  // ==========================================================================

  logic [3:1] check_q;
  logic [3:1] referenced_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= '0;
      referenced_q <= '0;
    end else begin
      check_q      <= {check_q[2:1], check_i};
      referenced_q <= {referenced_q[2:1], referenced_i};
    end
  end

  // ==========================================================================
  // Stage 1: ratio partial products
  // ==========================================================================

  logic        [ProductW-1:0] product_ll_q;
  logic        [ProductW-1:0] product_lh_q;
  logic signed [ProductW-1:0] product_hl_q;
  logic signed [ProductW-1:0] product_hh_q;
  logic signed [   BaseW-1:0] base_q;

  // A signed 16-bit half times an unsigned 16-bit half stays inside 32 bits
  function automatic logic signed [ProductW-1:0] signed_half_product(logic signed [HalfW-1:0] value,
                                                                     logic [HalfW-1:0] ratio);
    return ProductW'(value) * $signed(ProductW'({1'b0, ratio}));
  endfunction

  always_ff @(posedge clk_i) begin
    product_ll_q <= pos_b_i[HalfW-1:0] * ratio_i[HalfW-1:0];
    product_lh_q <= pos_b_i[HalfW-1:0] * ratio_i[ProductW-1:HalfW];
    product_hl_q <= signed_half_product(pos_b_i[PosW-1:HalfW], ratio_i[HalfW-1:0]);
    product_hh_q <= signed_half_product(pos_b_i[PosW-1:HalfW], ratio_i[ProductW-1:HalfW]);
    base_q       <= BaseW'(pos_a_i) - BaseW'(offset_i) - BaseW'(align_adj_i);
  end

  // ==========================================================================
  // Stage 2: carry-save sum and lower add
  // ==========================================================================

  // With E = pos_a - XC_OFFSET - ALIGN_ADJ and P = pos_b * RATIO,
  // diff = E - floor((P + 2^23) / 2^24) = floor((E * 2^24 - P + 2^23 - 1) / 2^24),
  // so the difference is the upper part of one sum and needs no negation.
  function automatic logic [1:0][SumW-1:0] compress(logic [SumW-1:0] a, logic [SumW-1:0] b,
                                                    logic [SumW-1:0] c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  logic [SumW-1:0] term_base;
  logic [SumW-1:0] term_hh;
  logic [SumW-1:0] term_lh;
  logic [SumW-1:0] term_hl;
  logic [SumW-1:0] term_ll;
  logic [1:0][SumW-1:0] level_a;
  logic [1:0][SumW-1:0] level_b;
  logic [1:0][SumW-1:0] level_c;
  logic [1:0][SumW-1:0] level_d;
  logic [SplitW:0] lower_sum;

  assign term_base = SumW'(base_q) << RatioFrac;
  assign term_hh   = ~(SumW'(product_hh_q) << (2 * HalfW));
  assign term_lh   = ~(SumW'(product_lh_q) << HalfW);
  assign term_hl   = ~(SumW'(product_hl_q) << HalfW);
  assign term_ll   = ~SumW'(product_ll_q);

  assign level_a   = compress(term_base, term_hh, term_lh);
  assign level_b   = compress(term_hl, term_ll, SumConstant);
  assign level_c   = compress(level_a[0], level_a[1], level_b[0]);
  assign level_d   = compress(level_c[0], level_c[1], level_b[1]);

  assign lower_sum = {1'b0, level_d[0][SplitW-1:0]} + {1'b0, level_d[1][SplitW-1:0]};

  logic [SplitW-RatioFrac-1:0] lower_q;
  logic                        lower_carry_q;
  logic [          UpperW-1:0] upper_sum_q;
  logic [          UpperW-1:0] upper_carry_q;

  always_ff @(posedge clk_i) begin
    lower_q       <= lower_sum[SplitW-1:RatioFrac];
    lower_carry_q <= lower_sum[SplitW];
    upper_sum_q   <= level_d[0][SumW-1:SplitW];
    upper_carry_q <= level_d[1][SumW-1:SplitW];
  end

  // ==========================================================================
  // Stage 3: upper add
  // ==========================================================================

  logic signed [DiffW-1:0] diff_q;

  always_ff @(posedge clk_i) begin
    diff_q <= {upper_sum_q + upper_carry_q + UpperW'(lower_carry_q), lower_q};
  end

  // ==========================================================================
  // Stage 4: agreement, saturation and debounce
  // ==========================================================================

  logic signed [DiffW-1:0] window;
  logic                    agree;
  logic        [     31:0] diff_sat;
  logic        [     31:0] diff_sat_q;
  logic        [ RunW-1:0] run_q;

  assign window = DiffW'(tol_i) + 1'b1;
  assign agree  = (diff_q <= window) && (diff_q >= -window);

  always_comb begin
    if (diff_q > DiffMax) begin
      diff_sat = 32'h7FFF_FFFF;
    end else if (diff_q < DiffMin) begin
      diff_sat = 32'h8000_0000;
    end else begin
      diff_sat = diff_q[31:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_sat_q <= '0;
      run_q      <= '0;
    end else begin
      if (check_q[3]) begin
        diff_sat_q <= diff_sat;
      end
      if (!referenced_q[3]) begin
        run_q <= '0;
      end else if (check_q[3]) begin
        if (agree) begin
          run_q <= '0;
        end else if (run_q != RunMax) begin
          run_q <= run_q + 1'b1;
        end
      end
    end
  end

  assign diff_o     = diff_sat_q;
  assign disagree_o = run_q > RunW'(debounce_i);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_check_needs_reference, clk_i, rst_ni, check_i |-> referenced_i)
  `TKS_ASSERT(a_run_bound, clk_i, rst_ni, run_q <= RunMax |=> run_q <= RunMax)
  `TKS_ASSERT(a_run_zero_unreferenced, clk_i, rst_ni, !referenced_q[3] |=> run_q == '0)
  `TKS_ASSERT_KNOWN(a_disagree_known, clk_i, rst_ni, disagree_o)

endmodule
