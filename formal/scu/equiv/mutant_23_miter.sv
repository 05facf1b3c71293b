// ============================================================================
// mutant_23_miter.sv : challenge checker against its mutant
// ============================================================================

module mutant_23_miter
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

  kick_class_e             gold_kick_class;
  logic        [DataW-1:0] gold_challenge;
  logic        [DataW-1:0] gold_sequence;
  logic        [DataW-1:0] gold_snapshot;
  kick_class_e             gate_kick_class;
  logic        [DataW-1:0] gate_challenge;
  logic        [DataW-1:0] gate_sequence;
  logic        [DataW-1:0] gate_snapshot;

  tks_chal_resp u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seed_valid_i     (seed_valid_i),
      .seed_i           (seed_i),
      .window_start_i   (window_start_i),
      .window_accepted_i(window_accepted_i),
      .snapshot_i       (snapshot_i),
      .kick_data_i      (kick_data_i),
      .kick_class_o     (gold_kick_class),
      .challenge_o      (gold_challenge),
      .sequence_o       (gold_sequence),
      .snapshot_o       (gold_snapshot)
  );

  tks_chal_resp_mutant u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .seed_valid_i     (seed_valid_i),
      .seed_i           (seed_i),
      .window_start_i   (window_start_i),
      .window_accepted_i(window_accepted_i),
      .snapshot_i       (snapshot_i),
      .kick_data_i      (kick_data_i),
      .kick_class_o     (gate_kick_class),
      .challenge_o      (gate_challenge),
      .sequence_o       (gate_sequence),
      .snapshot_o       (gate_snapshot)
  );

  // ==========================================================================
  // Reset and outputs
  // ==========================================================================

  // Reset is forced in the first cycle only and free afterwards
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assert (gold_kick_class == gate_kick_class);
    assert (gold_challenge == gate_challenge);
    assert (gold_sequence == gate_sequence);
    assert (gold_snapshot == gate_snapshot);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  // The accept flag is loaded together with the present flag and read only
  // while that flag is set, so it may differ only while the flag is clear.
  always_comb begin
    assert (u_gold.lfsr_q == u_gate.lfsr_q);
    assert (u_gold.snapshot_last_q == u_gate.snapshot_last_q);
    assert (u_gold.token_q == u_gate.token_q);
    assert (u_gold.prev_token_q == u_gate.prev_token_q);
    assert (u_gold.prev_present_q == u_gate.prev_present_q);
    assert (u_gold.no_window_q == u_gate.no_window_q);
    assert (!u_gold.prev_present_q || (u_gold.prev_accepted_q == u_gate.prev_accepted_q));
  end

endmodule
