// ============================================================================
// tks_chal_resp.sv : challenge LFSR and token check
// ============================================================================

`include "tks_assert.svh"

module tks_chal_resp
  import tks_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    seed_valid_i,
    input  logic        [DataW-1:0] seed_i,
    input  logic                    window_start_i,
    input  logic                    window_accepted_i,
    input  logic        [DataW-1:0] snapshot_i,
    input  logic        [DataW-1:0] kick_data_i,
    output kick_class_e             kick_class_o,
    output logic        [DataW-1:0] challenge_o,
    output logic        [DataW-1:0] sequence_o,
    output logic        [DataW-1:0] snapshot_o
);

  // ==========================================================================
  // Token of a window
  // ==========================================================================

  // zlib CRC-32 of challenge, sequence and snapshot, little-endian
  function automatic logic [DataW-1:0] window_token(
      logic [DataW-1:0] challenge, logic [DataW-1:0] sequence_number, logic [DataW-1:0] snapshot);
    logic [DataW-1:0] crc;
    crc = '1;
    crc = crc32_word(crc, challenge);
    crc = crc32_word(crc, sequence_number);
    crc = crc32_word(crc, snapshot);
    return ~crc;
  endfunction

  // ==========================================================================
  // Window registers
  // ==========================================================================

  logic [DataW-1:0] lfsr_q;
  logic [DataW-1:0] lfsr_d;
  logic [DataW-1:0] challenge_q;
  logic [DataW-1:0] challenge_d;
  logic [DataW-1:0] sequence_q;
  logic [DataW-1:0] sequence_d;
  logic [DataW-1:0] snapshot_q;
  logic [DataW-1:0] snapshot_d;
  logic [DataW-1:0] snapshot_last_q;
  logic [DataW-1:0] token_q;
  logic [DataW-1:0] prev_token_q;
  logic             prev_present_q;
  logic             prev_accepted_q;
  logic             no_window_q;

  // The sequence number wraps to zero after 2^32 windows, so the state
  // before the first window is kept in a flag of its own. The watchdog
  // reports the first window start one cycle after the lock edge that begins
  // it, so that window takes the status word registered one cycle earlier.
  assign challenge_d = lfsr_next(lfsr_q);
  assign sequence_d  = sequence_q + DataW'(1);
  assign snapshot_d  = no_window_q ? snapshot_last_q : snapshot_i;

  // Seed load over window step
  always_comb begin
    lfsr_d = lfsr_q;
    if (seed_valid_i) begin
      lfsr_d = seed_i;
    end else if (window_start_i) begin
      lfsr_d = challenge_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q          <= LfsrReset;
      challenge_q     <= '0;
      sequence_q      <= '0;
      snapshot_q      <= '0;
      snapshot_last_q <= '0;
      token_q         <= '0;
      prev_token_q    <= '0;
      prev_present_q  <= 1'b0;
      prev_accepted_q <= 1'b0;
      no_window_q     <= 1'b1;
    end else begin
      lfsr_q          <= lfsr_d;
      snapshot_last_q <= snapshot_i;
      if (window_start_i) begin
        challenge_q     <= challenge_d;
        sequence_q      <= sequence_d;
        snapshot_q      <= snapshot_d;
        token_q         <= window_token(challenge_d, sequence_d, snapshot_d);
        prev_token_q    <= token_q;
        prev_present_q  <= !no_window_q;
        prev_accepted_q <= window_accepted_i;
        no_window_q     <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Kick classification
  // ==========================================================================

  // No token exists before the first window start is registered, one cycle
  // after the lock edge, and a kick there is judged wrong.
  always_comb begin
    if (!no_window_q && (kick_data_i == token_q)) begin
      kick_class_o = KickValid;
    end else if (prev_present_q && (kick_data_i == prev_token_q)) begin
      kick_class_o = prev_accepted_q ? KickRepeat : KickOrder;
    end else begin
      kick_class_o = KickWrong;
    end
  end

  assign challenge_o = challenge_q;
  assign sequence_o  = sequence_q;
  assign snapshot_o  = snapshot_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_lfsr_nonzero, clk_i, rst_ni, lfsr_q != '0)

  // A test may deposit a sequence number between window starts, so the token
  // is checked only in the cycle after it is registered.
  `TKS_ASSERT(a_token_matches, clk_i, rst_ni, window_start_i |=> token_q == window_token(
                                              challenge_q, sequence_q, snapshot_q))
  `TKS_ASSERT(a_sequence_steps, clk_i, rst_ni, window_start_i |=> sequence_q == $past(sequence_q)
                                               + DataW'(1))

  // First-window flag
  `TKS_ASSERT(a_first_window_once, clk_i, rst_ni, !no_window_q |=> !no_window_q)
  `TKS_ASSERT(a_first_window_ends, clk_i, rst_ni, window_start_i |=> !no_window_q)
  `TKS_ASSERT(a_prev_only_after_first, clk_i, rst_ni, prev_present_q |-> !no_window_q)
  `TKS_ASSERT(a_prev_from_second, clk_i, rst_ni, window_start_i && !no_window_q |=> prev_present_q)

  // Window after the sequence wrap
  `TKS_ASSERT(
      a_wrap_window, clk_i, rst_ni,
      window_start_i && (&sequence_q) |=> (sequence_q == '0) && !no_window_q && prev_present_q)
  `TKS_ASSERT(
      a_wrap_kick_valid, clk_i, rst_ni,
      window_start_i && (&sequence_q) |=> (kick_data_i != token_q) || (kick_class_o == KickValid))

  `TKS_ASSERT(a_valid_is_token, clk_i, rst_ni,
              (kick_class_o == KickValid) |-> (kick_data_i == token_q) && !no_window_q)
  `TKS_ASSERT(a_repeat_needs_accept, clk_i, rst_ni,
              (kick_class_o == KickRepeat) |-> prev_accepted_q && (kick_data_i == prev_token_q))
  `TKS_ASSERT(a_accept_starts_window, clk_i, rst_ni,
              window_accepted_i |-> window_start_i && (kick_class_o == KickValid))
  `TKS_ASSERT_KNOWN(a_class_known, clk_i, rst_ni, kick_class_o)

endmodule
