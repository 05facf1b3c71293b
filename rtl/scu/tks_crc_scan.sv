// ============================================================================
// tks_crc_scan.sv : configuration CRC-32 scanner
// ============================================================================

`include "tks_assert.svh"

module tks_crc_scan
  import tks_pkg::*;
#(
    parameter int unsigned WORDS           = 30,
    parameter int unsigned WORDS_PER_CYCLE = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [DataW-1:0] words_i  [WORDS],
    input  logic             restart_i,
    output logic [DataW-1:0] value_o,
    output logic             valid_o
);

  // ==========================================================================
  // Pass geometry
  // ==========================================================================

  localparam int unsigned Steps = (WORDS + WORDS_PER_CYCLE - 1) / WORDS_PER_CYCLE;
  localparam int unsigned StepW = (Steps > 1) ? $clog2(Steps) : 1;
  localparam int unsigned LastCount = WORDS - (Steps - 1) * WORDS_PER_CYCLE;
  localparam logic [StepW-1:0] LastStep = StepW'(Steps - 1);
  localparam logic [DataW-1:0] CrcInit = 32'hFFFF_FFFF;

  `TKS_STATIC_ASSERT(a_geometry,
                     (WORDS >= 1) && (WORDS_PER_CYCLE >= 1) && (WORDS_PER_CYCLE <= WORDS),
                     "CRC scanner needs 1 <= WORDS_PER_CYCLE <= WORDS")

  // ==========================================================================
  // Step matrices
  // ==========================================================================

  // Fold input: the CRC state on top, then the step words with slot 0 lowest
  localparam int unsigned FoldW = DataW * (WORDS_PER_CYCLE + 1);
  localparam int unsigned StateBase = DataW * WORDS_PER_CYCLE;

  typedef logic [DataW-1:0][FoldW-1:0] fold_matrix_t;

  // The uninverted CRC register is linear over GF(2) in state and data, so
  // each matrix column is the fold of one unit input. A unit in slot k sees
  // a zero register up to that slot, so its column is built from the last
  // slot backwards. Slots at or beyond count stay zero because the fold
  // skips the padding.
  function automatic fold_matrix_t fold_matrix(int unsigned count);
    fold_matrix_t             matrix;
    logic         [DataW-1:0] column;
    for (int row = 0; row < DataW; row++) begin
      matrix[row] = '0;
    end
    for (int bit_index = 0; bit_index < DataW; bit_index++) begin
      column = DataW'(1) << bit_index;
      for (int slot = 0; slot < count; slot++) begin
        column = crc32_word(column, '0);
      end
      for (int row = 0; row < DataW; row++) begin
        matrix[row][StateBase+bit_index] = column[row];
      end

      column = crc32_word('0, DataW'(1) << bit_index);
      for (int slot = count - 1; slot >= 0; slot--) begin
        for (int row = 0; row < DataW; row++) begin
          matrix[row][slot*DataW+bit_index] = column[row];
        end
        column = crc32_word(column, '0);
      end
    end
    return matrix;
  endfunction

  localparam fold_matrix_t StepMask = fold_matrix(WORDS_PER_CYCLE);
  localparam fold_matrix_t LastMask = fold_matrix(LastCount);

  logic [StepW-1:0] step_q;
  logic [DataW-1:0] crc_q;
  logic [DataW-1:0] crc_next;
  logic [DataW-1:0] crc_last;
  logic [DataW-1:0] value_q;
  logic             valid_q;
  logic             last_step;
  logic [FoldW-1:0] fold_in;
  logic [FoldW-1:0] last_in;

  // ==========================================================================
  // Word groups
  // ==========================================================================

  logic [DataW-1:0] groups    [Steps][WORDS_PER_CYCLE];

  for (genvar step = 0; step < Steps; step++) begin : g_step
    for (genvar slot = 0; slot < WORDS_PER_CYCLE; slot++) begin : g_slot
      if (step * WORDS_PER_CYCLE + slot < WORDS) begin : g_word
        assign groups[step][slot] = words_i[step*WORDS_PER_CYCLE+slot];
      end else begin : g_pad
        assign groups[step][slot] = '0;
      end
    end
  end

  // ==========================================================================
  // Fold
  // ==========================================================================

  assign last_step = (step_q == LastStep);

  // The last step has its own matrix on the fixed last group, which keeps
  // the step select out of the path behind the XOR trees.
  assign fold_in[StateBase+:DataW] = crc_q;
  assign last_in[StateBase+:DataW] = crc_q;
  for (genvar slot = 0; slot < WORDS_PER_CYCLE; slot++) begin : g_fold_in
    assign fold_in[slot*DataW+:DataW] = groups[step_q][slot];
    assign last_in[slot*DataW+:DataW] = groups[Steps-1][slot];
  end

  for (genvar bit_index = 0; bit_index < DataW; bit_index++) begin : g_fold
    assign crc_next[bit_index] = ^(StepMask[bit_index] & fold_in);
    assign crc_last[bit_index] = ^(LastMask[bit_index] & last_in);
  end

  // ==========================================================================
  // Pass control
  // ==========================================================================

  // A restart discards the pass in flight, including one that ends at the
  // same edge, because it may have folded a word from before the write.
  // The register goes back to the initial value with every new pass, which
  // keeps the init mux off the fold path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= '0;
      crc_q   <= CrcInit;
      value_q <= '0;
      valid_q <= 1'b0;
    end else if (restart_i) begin
      step_q  <= '0;
      crc_q   <= CrcInit;
      valid_q <= 1'b0;
    end else if (last_step) begin
      step_q  <= '0;
      crc_q   <= CrcInit;
      value_q <= ~crc_last;
      valid_q <= 1'b1;
    end else begin
      step_q <= step_q + 1'b1;
      crc_q  <= crc_next;
    end
  end

  assign value_o = value_q;
  assign valid_o = valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_restart_clears_valid, clk_i, rst_ni, restart_i |=> !valid_q)
  `TKS_ASSERT(a_valid_after_pass, clk_i, rst_ni, (last_step && !restart_i) |=> valid_q)
  `TKS_ASSERT(a_pass_starts_at_init, clk_i, rst_ni, (step_q == '0) |-> (crc_q == CrcInit))

endmodule
