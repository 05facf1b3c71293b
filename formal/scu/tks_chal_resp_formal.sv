// ============================================================================
// tks_chal_resp_formal.sv : token rule proof harness
// ============================================================================

module tks_chal_resp_formal
  import tks_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             seed_valid_i,
    input logic [DataW-1:0] seed_i,
    input logic             window_start_i,
    input logic             window_accepted_i,
    input logic [DataW-1:0] snapshot_i,
    input logic [DataW-1:0] kick_data_i
);

  // Bit-serial zlib CRC-32, written apart from the package functions
  function automatic logic [DataW-1:0] reference_token(
      logic [DataW-1:0] challenge, logic [DataW-1:0] sequence_number, logic [DataW-1:0] snapshot);
    logic [3*DataW-1:0] message;
    logic [  DataW-1:0] crc;
    message = {snapshot, sequence_number, challenge};
    crc     = 32'hFFFF_FFFF;
    for (int bit_index = 0; bit_index < 3 * DataW; bit_index++) begin
      crc = (crc[0] ^ message[bit_index]) ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  kick_class_e             kick_class;
  logic        [DataW-1:0] challenge;
  logic        [DataW-1:0] sequence_number;
  logic        [DataW-1:0] snapshot;

  tks_chal_resp u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seed_valid_i     (seed_valid_i),
      .seed_i           (seed_i),
      .window_start_i   (window_start_i),
      .window_accepted_i(window_accepted_i),
      .snapshot_i       (snapshot_i),
      .kick_data_i      (kick_data_i),
      .kick_class_o     (kick_class),
      .challenge_o      (challenge),
      .sequence_o       (sequence_number),
      .snapshot_o       (snapshot)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The watchdog accepts only a valid kick and starts a new window with it,
  // which its own proof covers. The register bank refuses a zero seed. The
  // sequence number is left free, so induction covers its wrap.
  always_comb begin
    assume (!window_accepted_i || (window_start_i && kick_class == KickValid));
    assume (!seed_valid_i || seed_i != '0);
  end

`ifndef TKS_WRAP_START
  always_comb begin
    assume (rst_ni == !init_q);
  end
`else
  always_comb begin
    assume (rst_ni);
  end
`endif

  // ==========================================================================
  // Reference model
  // ==========================================================================

  logic [DataW-1:0] current_token;
  logic             current_kick;
  logic [DataW-1:0] lfsr_q;
  logic [DataW-1:0] challenge_q;
  logic [DataW-1:0] sequence_q;
  logic [DataW-1:0] prev_token_q;
  logic             prev_present_q;
  logic             prev_accepted_q;
  logic             first_q;
  logic [DataW-1:0] accepted_token_q;
  logic             accepted_last_q;
  logic             wrap_q;

  assign current_token = reference_token(challenge, sequence_number, snapshot);
  assign current_kick  = !first_q && (kick_data_i == current_token);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lfsr_q           <= 32'd1;
      challenge_q      <= '0;
      sequence_q       <= '0;
      prev_present_q   <= 1'b0;
      prev_accepted_q  <= 1'b0;
      prev_token_q     <= '0;
      first_q          <= 1'b1;
      accepted_token_q <= '0;
      accepted_last_q  <= 1'b0;
      wrap_q           <= 1'b0;
    end else begin
      if (seed_valid_i) begin
        lfsr_q <= seed_i;
      end else if (window_start_i) begin
        lfsr_q <= lfsr_next(lfsr_q);
      end
      if (window_start_i) begin
        challenge_q     <= lfsr_next(lfsr_q);
        sequence_q      <= sequence_q + 32'd1;
        prev_present_q  <= !first_q;
        prev_accepted_q <= window_accepted_i;
        prev_token_q    <= current_token;
        first_q         <= 1'b0;
        accepted_last_q <= window_accepted_i;
      end
      if (window_accepted_i) begin
        accepted_token_q <= kick_data_i;
      end
      wrap_q <= window_start_i && (sequence_number == '1);
    end
  end

`ifdef TKS_WRAP_START
  // The wrap is 2^32 windows away from reset, so this start skips the reset
  // and begins in the last window before the wrap, with the reference model
  // in step with the unit.
  always_comb begin
    if (init_q) begin
      assume (sequence_number == '1);
      assume (!first_q && !u_dut.no_window_q);
      assume (sequence_q == sequence_number && challenge_q == challenge && challenge != '0);
      assume (lfsr_q != '0 && u_dut.lfsr_q == lfsr_q);
      assume (u_dut.token_q == current_token);
      assume (prev_present_q && u_dut.prev_present_q);
      assume (u_dut.prev_token_q == prev_token_q);
      assume (u_dut.prev_accepted_q == prev_accepted_q);
      assume (accepted_last_q == prev_accepted_q);
      assume (!accepted_last_q || accepted_token_q == prev_token_q);
      assume (!wrap_q);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Valid exactly when the kick equals the token of the current window
      assert ((kick_class == KickValid) == current_kick);

      // Previous token is repeated after an accepted window, out of order
      // otherwise, and anything else is wrong
      assert (current_kick || !prev_present_q || kick_data_i != prev_token_q ||
              kick_class == (prev_accepted_q ? KickRepeat : KickOrder));
      assert (current_kick || (prev_present_q && kick_data_i == prev_token_q) ||
              kick_class == KickWrong);

      // An accepted token is never accepted again in the next window unless
      // it is also that window's own token
      assert (!accepted_last_q || kick_data_i != accepted_token_q || current_kick ||
              kick_class == KickRepeat);

      // Challenge and sequence of every window
      assert (challenge == challenge_q);
      assert (sequence_number == sequence_q);
      assert (first_q || challenge != '0);
      assert (!first_q || sequence_number == '0);

      // The window after 0xFFFFFFFF is ordinary, with sequence number 0, a
      // token, the previous token and a valid kick
      assert (!wrap_q || sequence_number == '0);
      assert (!wrap_q || !u_dut.no_window_q);
      assert (!wrap_q || u_dut.token_q == current_token);
      assert (!wrap_q || (u_dut.prev_present_q && u_dut.prev_token_q == prev_token_q));
      assert (!wrap_q || kick_data_i != current_token || kick_class == KickValid);

      // Repeated and out-of-order tokens
      cover (kick_class == KickRepeat);
      cover (kick_class == KickOrder);

`ifndef TKS_WRAP_START
      // Third accepted window
      cover (window_accepted_i && accepted_last_q && sequence_number == 32'd3);
`else
      // Valid kick and accepted kick in the window after the wrap
      cover (wrap_q && kick_class == KickValid);
      cover (wrap_q && window_accepted_i);
`endif

      // Inductive strengthening on the unit state
      assert (u_dut.lfsr_q == lfsr_q);
      assert (lfsr_q != '0);
      assert (u_dut.no_window_q == first_q);
      assert (first_q || u_dut.token_q == current_token);
      assert (u_dut.prev_present_q == prev_present_q);
      assert (u_dut.prev_accepted_q == prev_accepted_q);
      assert (!prev_present_q || u_dut.prev_token_q == prev_token_q);
      assert (!prev_present_q || !first_q);
      assert (!wrap_q || !first_q);
      assert (accepted_last_q == prev_accepted_q);
      assert (!accepted_last_q || (prev_present_q && accepted_token_q == prev_token_q));
    end
  end

endmodule
