// ============================================================================
// mutant_26_miter.sv : ratio cross-check against its mutant
// ============================================================================

module mutant_26_miter
  import tks_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   check_i,
    input logic                   referenced_i,
    input logic signed [PosW-1:0] pos_a_i,
    input logic signed [PosW-1:0] pos_b_i,
    input logic        [    31:0] ratio_i,
    input logic signed [    31:0] offset_i,
    input logic signed [    31:0] align_adj_i,
    input logic        [    15:0] tol_i,
    input logic        [    15:0] debounce_i
);

  logic [31:0] gold_diff;
  logic        gold_disagree;
  logic [31:0] gate_diff;
  logic        gate_disagree;

  tks_motion_xcheck u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_i     (check_i),
      .referenced_i(referenced_i),
      .pos_a_i     (pos_a_i),
      .pos_b_i     (pos_b_i),
      .ratio_i     (ratio_i),
      .offset_i    (offset_i),
      .align_adj_i (align_adj_i),
      .tol_i       (tol_i),
      .debounce_i  (debounce_i),
      .diff_o      (gold_diff),
      .disagree_o  (gold_disagree)
  );

  tks_motion_xcheck_mutant u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_i     (check_i),
      .referenced_i(referenced_i),
      .pos_a_i     (pos_a_i),
      .pos_b_i     (pos_b_i),
      .ratio_i     (ratio_i),
      .offset_i    (offset_i),
      .align_adj_i (align_adj_i),
      .tol_i       (tol_i),
      .debounce_i  (debounce_i),
      .diff_o      (gate_diff),
      .disagree_o  (gate_disagree)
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
    assert (gold_diff == gate_diff);
    assert (gold_disagree == gate_disagree);
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

  // A reference stage may differ only while it still holds its reset value,
  // so every later stage differs too, and the check stage beside it and the
  // debounce count are clear. The unreset datapath starts apart in the two
  // copies and agrees wherever a check is in flight.
  always_comb begin
    assert (u_gold.check_q == u_gate.check_q);
    assert (u_gold.run_q == u_gate.run_q);
    for (int stage = 1; stage <= 3; stage++) begin
      assert (u_gold.referenced_q[stage] == u_gate.referenced_q[stage] ||
              (!u_gold.check_q[stage] && u_gold.run_q == '0));
    end
    for (int stage = 1; stage < 3; stage++) begin
      assert (u_gold.referenced_q[stage] == u_gate.referenced_q[stage] ||
              u_gold.referenced_q[stage+1] != u_gate.referenced_q[stage+1]);
    end
    if (u_gold.check_q[1]) begin
      assert (u_gold.product_ll_q == u_gate.product_ll_q);
      assert (u_gold.product_lh_q == u_gate.product_lh_q);
      assert (u_gold.product_hl_q == u_gate.product_hl_q);
      assert (u_gold.product_hh_q == u_gate.product_hh_q);
      assert (u_gold.base_q == u_gate.base_q);
    end
    if (u_gold.check_q[2]) begin
      assert (u_gold.lower_q == u_gate.lower_q);
      assert (u_gold.lower_carry_q == u_gate.lower_carry_q);
      assert (u_gold.upper_sum_q == u_gate.upper_sum_q);
      assert (u_gold.upper_carry_q == u_gate.upper_carry_q);
    end
    if (u_gold.check_q[3]) begin
      assert (u_gold.diff_q == u_gate.diff_q);
    end
  end

endmodule
