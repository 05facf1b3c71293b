// ============================================================================
// tks_tblpoly.sv : table plus polynomial function evaluator
// ============================================================================

`include "tks_assert.svh"

module tks_tblpoly
  import tks_rma_pkg::*;
#(
    parameter rma_func_e FUNC = RmaRecip,
    parameter int unsigned SAMPLE_W = 18,
    localparam int unsigned ArgW = rma_arg_width(FUNC, SAMPLE_W),
    localparam int unsigned ResultW = rma_result_width(FUNC, SAMPLE_W)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic [   ArgW-1:0] in_arg_i,
    output logic               out_valid_o,
    output logic [ResultW-1:0] out_value_o
);

  // ==========================================================================
  // Dimensions
  // ==========================================================================

  localparam int unsigned Degree = rma_degree(SAMPLE_W);
  localparam int unsigned IndexW = rma_index_width(FUNC, SAMPLE_W);
  localparam int unsigned OffsetW = rma_offset_bits(FUNC, SAMPLE_W);
  localparam int unsigned Entries = rma_entries(FUNC, SAMPLE_W);
  localparam int unsigned Guard = rma_eval_guard(SAMPLE_W);
  localparam int unsigned Latency = rma_eval_latency(FUNC, SAMPLE_W);

  localparam int unsigned C0W = rma_coef_width(FUNC, SAMPLE_W, 0);

  `TKS_STATIC_ASSERT(a_degree_range, Degree <= 2, "polynomial degree above 2")
  `TKS_STATIC_ASSERT(a_offset_bits, Degree == 0 || OffsetW >= 2,
                     "offset field too narrow for a centred polynomial")

  // ==========================================================================
  // Tables
  // ==========================================================================

  // The tables are held as one mask per result bit and read through a one-hot
  // select. An indexed constant array would be turned into a ROM by synthesis,
  // which the layout flow refuses above 4096 bits.
  typedef logic [63:0][Entries-1:0] mask_t;

  function automatic mask_t build_masks(int unsigned order);
    mask_t  masks;
    longint coef;
    for (int unsigned i = 0; i < Entries; i++) begin
      coef = rma_coef(FUNC, SAMPLE_W, i, order);
      for (int unsigned b = 0; b < 64; b++) masks[b][i] = coef[b];
    end
    return masks;
  endfunction

  function automatic logic [63:0] lookup(mask_t masks, logic [Entries-1:0] select);
    logic [63:0] value;
    for (int unsigned b = 0; b < 64; b++) value[b] = |(masks[b] & select);
    return value;
  endfunction

  localparam mask_t C0Masks = build_masks(0);

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid_i;
      for (int unsigned k = 1; k < Latency; k++) valid_q[k] <= valid_q[k-1];
    end
  end

  assign out_valid_o = valid_q[Latency-1];

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic [ IndexW-1:0] index;
  logic [Entries-1:0] select;

  assign index  = in_arg_i[ArgW-1-:IndexW];
  assign select = Entries'(1) << index;

  if (Degree == 0) begin : g_degree0

    logic [ResultW-1:0] value_q;

    always_ff @(posedge clk_i) begin
      value_q <= ResultW'(lookup(C0Masks, select));
    end

    assign out_value_o = value_q;

  end else begin : g_poly

    localparam int unsigned C1W = rma_coef_width(FUNC, SAMPLE_W, 1);
    localparam mask_t C1Masks = build_masks(1);

    // Last Horner step, P = C0 + floor(X * T / 2^M)
    localparam int unsigned LowXW = (Degree == 2) ? rma_step_operand_width(FUNC, SAMPLE_W, 1) : C1W;
    localparam int unsigned LowYW = ((LowXW > C0W) ? LowXW : C0W) + 1;
    localparam int unsigned LowProdW = LowXW + OffsetW;
    localparam bit LowSplit = rma_step_stages(FUNC, SAMPLE_W, Degree - 1) == 2;

    logic signed [OffsetW-1:0] offset;
    logic signed [OffsetW-1:0] t_q;
    logic signed [    C0W-1:0] c0_q;
    logic signed [    C1W-1:0] c1_q;

    // Centring: T = u - 2^(M-1), which is u with its top bit inverted
    assign offset = $signed(in_arg_i[OffsetW-1:0] ^ (OffsetW'(1) << (OffsetW - 1)));

    always_ff @(posedge clk_i) begin
      t_q  <= offset;
      c0_q <= C0W'(lookup(C0Masks, select));
      c1_q <= C1W'(lookup(C1Masks, select));
    end

    // ------------------------------------------------------------------------
    // Step inputs
    // ------------------------------------------------------------------------

    logic signed [  LowXW-1:0] low_x;
    logic signed [    C0W-1:0] low_addend;
    logic signed [OffsetW-1:0] low_t;

    if (Degree == 1) begin : g_degree1

      assign low_x      = c1_q;
      assign low_addend = c0_q;
      assign low_t      = t_q;

    end else begin : g_degree2

      // First Horner step, Q = C1 + floor(C2 * T / 2^(M-1))
      localparam int unsigned C2W = rma_coef_width(FUNC, SAMPLE_W, 2);
      localparam mask_t C2Masks = build_masks(2);
      localparam int unsigned HighProdW = C2W + OffsetW;

      `TKS_STATIC_ASSERT(a_high_single, rma_step_stages(FUNC, SAMPLE_W, 0) == 1,
                         "C2 wider than one multiplier")

      logic signed [      C2W-1:0] c2_q;
      logic signed [HighProdW-1:0] high_product;
      logic signed [    LowXW-1:0] high_y_q;
      logic signed [  OffsetW-1:0] high_t_q;
      logic signed [      C0W-1:0] high_c0_q;

      always_ff @(posedge clk_i) begin
        c2_q <= C2W'(lookup(C2Masks, select));
      end

      assign high_product = c2_q * t_q;

      always_ff @(posedge clk_i) begin
        high_y_q  <= LowXW'(c1_q) + LowXW'(high_product >>> (OffsetW - 1));
        high_t_q  <= t_q;
        high_c0_q <= c0_q;
      end

      assign low_x      = high_y_q;
      assign low_addend = high_c0_q;
      assign low_t      = high_t_q;

    end

    // ------------------------------------------------------------------------
    // Last step and output rounding
    // ------------------------------------------------------------------------

    logic signed [LowYW-1:0] low_y_q;

    if (LowSplit) begin : g_low_split

      localparam int unsigned LowPartW = LowXW / 2;
      localparam int unsigned HighPartW = LowXW - LowPartW;
      localparam int unsigned AccumW = ((LowProdW > C0W + OffsetW) ? LowProdW : C0W + OffsetW) + 1;

      logic signed [HighPartW+OffsetW-1:0] part_high_q;
      logic signed [           AccumW-1:0] part_low_q;
      logic signed [           AccumW-1:0] sum;

      // C0 enters the low partial product, so the next stage holds a single add
      always_ff @(posedge clk_i) begin
        part_high_q <= $signed(low_x[LowXW-1:LowPartW]) * low_t;
        part_low_q <= $signed(
            {1'b0, low_x[LowPartW-1:0]}
        ) * low_t + (AccumW'(low_addend) <<< OffsetW);
      end

      assign sum = (AccumW'(part_high_q) <<< LowPartW) + part_low_q;

      always_ff @(posedge clk_i) begin
        low_y_q <= LowYW'(sum >>> OffsetW);
      end

    end else begin : g_low_single

      logic signed [LowProdW-1:0] product;

      assign product = low_x * low_t;

      always_ff @(posedge clk_i) begin
        low_y_q <= LowYW'(low_addend) + LowYW'(product >>> OffsetW);
      end

    end

    // C0 holds half an LSB, so the truncation rounds to nearest
    assign out_value_o = ResultW'(low_y_q >>> Guard);

    `TKS_ASSERT(a_result_in_range, clk_i, rst_ni,
                out_valid_o |-> (low_y_q >>> (Guard + ResultW)) == '0)

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_out_valid_known, clk_i, rst_ni, out_valid_o)
  `TKS_ASSERT(a_index_in_table, clk_i, rst_ni, in_valid_i |-> 32'(index) < Entries)

endmodule
