// ============================================================================
// tks_ls_compare.sv : output comparison, agreement check and self-test
// ============================================================================

`include "tks_assert.svh"

module tks_ls_compare
  import tks_ls_pkg::*;
#(
    parameter int unsigned AUX_OUT_W = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic flag_i,

    // Lead outputs delayed by SKEW, trail outputs
    input fetch_req_t                 lead_fetch_i,
    input data_req_t                  lead_data_i,
    input retire_t                    lead_retire_i,
    input logic       [AUX_OUT_W-1:0] lead_aux_out_i,
    input fetch_req_t                 trail_fetch_i,
    input data_req_t                  trail_data_i,
    input logic                       trail_data_ready_i,
    input retire_t                    trail_retire_i,
    input logic       [AUX_OUT_W-1:0] trail_aux_out_i,

    input logic selftest_start_i,

    // Results
    output logic                      mismatch_o,
    output logic      [NumGroups-1:0] mismatch_group_o,
    output logic                      data_equal_o,
    output logic                      retire_equal_o,
    output retire_t                   retire_o,
    output selftest_e                 selftest_state_o,
    output logic                      parity_error_o,
    output logic                      fatal_compare_o,
    output logic                      fatal_selftest_o
);

  // ==========================================================================
  // Group widths
  // ==========================================================================

  localparam int unsigned FetchGroupW = FetchPayloadW + 1;
  localparam int unsigned DataGroupW = DataPayloadW + 1;
  localparam int unsigned RetireGroupW = RetirePayloadW + 1;
  localparam int unsigned AuxGroupW = AUX_OUT_W;

  localparam int unsigned ForceW = 2 * (FetchGroupW + DataGroupW + RetireGroupW + AuxGroupW);

  `TKS_STATIC_ASSERT(g_aux_range, AUX_OUT_W >= 1 && AUX_OUT_W <= SideWMax, "AUX_OUT_W out of range")
  `TKS_STATIC_ASSERT(g_bit_index_width, RetireGroupW <= 2 ** BitIndexW, "BitIndexW too narrow")

  // Highest compared bit of each group
  function automatic logic [BitIndexW-1:0] last_bit(group_e group);
    logic [BitIndexW-1:0] value;
    unique case (group)
      GroupFetch:  value = BitIndexW'(FetchGroupW - 1);
      GroupData:   value = BitIndexW'(DataGroupW - 1);
      GroupRetire: value = BitIndexW'(RetireGroupW - 1);
      default:     value = BitIndexW'(AuxGroupW - 1);
    endcase
    return value;
  endfunction

  // ==========================================================================
  // Self-test walk
  // ==========================================================================

  // The walk visits group by group, comparator a then b, bit 0 upwards. The
  // valid bit is the top bit of every group that has one.
  selftest_e state_q;
  selftest_e state_d;
  group_e walk_group_q;
  group_e walk_group_d;
  logic walk_side_q;
  logic walk_side_d;
  logic [BitIndexW-1:0] walk_bit_q;
  logic [BitIndexW-1:0] walk_bit_d;

  logic test_cycle;
  logic walk_last;
  logic [NumGroups-1:0] force_a;
  logic [NumGroups-1:0] force_b;
  logic [NumGroups-1:0] forced;
  logic [RetireGroupW-1:0] force_bit;

  assign test_cycle = (state_q == SelftestRunning) && enable_i;
  assign walk_last = (walk_group_q == GroupAux) && walk_side_q && (walk_bit_q == last_bit(
      GroupAux
  ));
  assign force_bit = RetireGroupW'(1) << walk_bit_q;

  always_comb begin
    for (int unsigned group = 0; group < NumGroups; group++) begin
      force_a[group] = test_cycle && (walk_group_q == group_e'(group)) && !walk_side_q;
      force_b[group] = test_cycle && (walk_group_q == group_e'(group)) && walk_side_q;
    end
  end

  assign forced = force_a | force_b;

  // ==========================================================================
  // Comparators
  // ==========================================================================

  logic [NumGroups-1:0] differ_a;
  logic [NumGroups-1:0] differ_b;

  tks_ls_comparator #(
      .PAYLOAD_W(FetchPayloadW),
      .HAS_VALID(1'b1),
      .INVERT   (1'b0)
  ) u_fetch_a (
      .lead_i     (lead_fetch_i),
      .trail_i    (trail_fetch_i),
      .force_i    (force_a[GroupFetch]),
      .force_bit_i(force_bit[FetchGroupW-1:0]),
      .differ_o   (differ_a[GroupFetch])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(FetchPayloadW),
      .HAS_VALID(1'b1),
      .INVERT   (1'b1)
  ) u_fetch_b (
      .lead_i     (lead_fetch_i),
      .trail_i    (trail_fetch_i),
      .force_i    (force_b[GroupFetch]),
      .force_bit_i(force_bit[FetchGroupW-1:0]),
      .differ_o   (differ_b[GroupFetch])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(DataPayloadW),
      .HAS_VALID(1'b1),
      .INVERT   (1'b0)
  ) u_data_a (
      .lead_i     (lead_data_i),
      .trail_i    (trail_data_i),
      .force_i    (force_a[GroupData]),
      .force_bit_i(force_bit[DataGroupW-1:0]),
      .differ_o   (differ_a[GroupData])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(DataPayloadW),
      .HAS_VALID(1'b1),
      .INVERT   (1'b1)
  ) u_data_b (
      .lead_i     (lead_data_i),
      .trail_i    (trail_data_i),
      .force_i    (force_b[GroupData]),
      .force_bit_i(force_bit[DataGroupW-1:0]),
      .differ_o   (differ_b[GroupData])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(RetirePayloadW),
      .HAS_VALID(1'b1),
      .INVERT   (1'b0)
  ) u_retire_a (
      .lead_i     (lead_retire_i),
      .trail_i    (trail_retire_i),
      .force_i    (force_a[GroupRetire]),
      .force_bit_i(force_bit),
      .differ_o   (differ_a[GroupRetire])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(RetirePayloadW),
      .HAS_VALID(1'b1),
      .INVERT   (1'b1)
  ) u_retire_b (
      .lead_i     (lead_retire_i),
      .trail_i    (trail_retire_i),
      .force_i    (force_b[GroupRetire]),
      .force_bit_i(force_bit),
      .differ_o   (differ_b[GroupRetire])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(AUX_OUT_W),
      .HAS_VALID(1'b0),
      .INVERT   (1'b0)
  ) u_aux_a (
      .lead_i     (lead_aux_out_i),
      .trail_i    (trail_aux_out_i),
      .force_i    (force_a[GroupAux]),
      .force_bit_i(force_bit[AuxGroupW-1:0]),
      .differ_o   (differ_a[GroupAux])
  );

  tks_ls_comparator #(
      .PAYLOAD_W(AUX_OUT_W),
      .HAS_VALID(1'b0),
      .INVERT   (1'b1)
  ) u_aux_b (
      .lead_i     (lead_aux_out_i),
      .trail_i    (trail_aux_out_i),
      .force_i    (force_b[GroupAux]),
      .force_bit_i(force_bit[AuxGroupW-1:0]),
      .differ_o   (differ_b[GroupAux])
  );

  // ==========================================================================
  // Group decisions
  // ==========================================================================

  // Outside a test cycle either comparator seeing a difference counts. In a
  // test cycle the unforced comparator of the group decides alone.
  logic [NumGroups-1:0] group_differ;
  logic [NumGroups-1:0] group_disagree;
  logic forced_differ;
  logic selftest_miss;

  assign group_differ   = (differ_a & ~force_a) | (differ_b & ~force_b);
  assign group_disagree = (differ_a ^ differ_b) & ~forced;
  assign forced_differ  = |((differ_a & force_a) | (differ_b & force_b));
  assign selftest_miss  = test_cycle && !forced_differ;

  // ==========================================================================
  // Self-test sequence
  // ==========================================================================

  always_comb begin
    state_d      = state_q;
    walk_group_d = walk_group_q;
    walk_side_d  = walk_side_q;
    walk_bit_d   = walk_bit_q;

    unique case (state_q)
      SelftestRunning: begin
        if (test_cycle) begin
          if (selftest_miss) begin
            state_d = SelftestFail;
          end else if (walk_last) begin
            state_d = SelftestPass;
          end else if (walk_bit_q == last_bit(walk_group_q)) begin
            walk_bit_d  = '0;
            walk_side_d = !walk_side_q;
            if (walk_side_q) begin
              walk_group_d = group_e'(walk_group_q + 2'd1);
            end
          end else begin
            walk_bit_d = walk_bit_q + BitIndexW'(1);
          end
        end
      end
      default: begin
        if (selftest_start_i) begin
          state_d      = SelftestRunning;
          walk_group_d = GroupFetch;
          walk_side_d  = 1'b0;
          walk_bit_d   = '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SelftestIdle;
      walk_group_q <= GroupFetch;
      walk_side_q  <= 1'b0;
      walk_bit_q   <= '0;
    end else begin
      state_q      <= state_d;
      walk_group_q <= walk_group_d;
      walk_side_q  <= walk_side_d;
      walk_bit_q   <= walk_bit_d;
    end
  end

  assign selftest_state_o = state_q;

  // ==========================================================================
  // Registered results
  // ==========================================================================

  logic [NumGroups-1:0] mismatch_group_q;
  logic data_equal_q;
  logic retire_equal_q;
  logic fatal_compare_q;
  logic fatal_selftest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_group_q <= '0;
      data_equal_q     <= 1'b0;
      retire_equal_q   <= 1'b0;
      fatal_compare_q  <= 1'b0;
      fatal_selftest_q <= 1'b0;
    end else begin
      mismatch_group_q <= enable_i ? group_differ : '0;
      data_equal_q <= enable_i && trail_data_i.valid && trail_data_ready_i &&
          !group_differ[GroupData];
      retire_equal_q <= enable_i && trail_retire_i.valid && !group_differ[GroupRetire];
      fatal_compare_q <= |group_disagree;
      fatal_selftest_q <= selftest_miss;
    end
  end

  assign mismatch_o       = |mismatch_group_q;
  assign mismatch_group_o = mismatch_group_q;
  assign fatal_compare_o  = fatal_compare_q;
  assign fatal_selftest_o = fatal_selftest_q;

  // ==========================================================================
  // Compared retire beat
  // ==========================================================================

  // The beat register feeds the shadow state, so it carries parity taken from
  // the compared value. A failing beat is not passed on and rolls back.
  logic [RetirePayloadW-1:0] retire_q;
  logic retire_parity_q;
  logic retire_parity_bad;

  always_ff @(posedge clk_i) begin
    retire_q        <= trail_retire_i[RetirePayloadW-1:0];
    retire_parity_q <= ^trail_retire_i[RetirePayloadW-1:0];
  end

  assign retire_parity_bad = (^retire_q) != retire_parity_q;
  assign parity_error_o    = retire_equal_q && retire_parity_bad;

  assign data_equal_o      = data_equal_q && !flag_i;
  assign retire_equal_o    = retire_equal_q && !flag_i && !retire_parity_bad;

  always_comb begin
    retire_o       = retire_t'(retire_q);
    retire_o.valid = retire_equal_o;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [ForceW-1:0] force_vector;

  assign force_vector = {
    force_b[GroupAux] ? force_bit[AuxGroupW-1:0] : '0,
    force_a[GroupAux] ? force_bit[AuxGroupW-1:0] : '0,
    force_b[GroupRetire] ? force_bit : '0,
    force_a[GroupRetire] ? force_bit : '0,
    force_b[GroupData] ? force_bit[DataGroupW-1:0] : '0,
    force_a[GroupData] ? force_bit[DataGroupW-1:0] : '0,
    force_b[GroupFetch] ? force_bit[FetchGroupW-1:0] : '0,
    force_a[GroupFetch] ? force_bit[FetchGroupW-1:0] : '0
  };

  `TKS_ASSERT_KNOWN(a_mismatch_known, clk_i, rst_ni, mismatch_o)
  `TKS_ASSERT_KNOWN(a_fatal_known, clk_i, rst_ni, {fatal_compare_o, fatal_selftest_o})
  `TKS_ASSERT_KNOWN(a_state_known, clk_i, rst_ni, state_q)
  `TKS_ASSERT(a_walk_one_hot, clk_i, rst_ni, test_cycle |-> $onehot(force_vector))
  `TKS_ASSERT(a_walk_idle, clk_i, rst_ni, !test_cycle |-> force_vector == '0)
  `TKS_ASSERT(a_walk_in_range, clk_i, rst_ni, walk_bit_q <= last_bit(walk_group_q))
  `TKS_ASSERT(a_mismatch_in_run, clk_i, rst_ni, mismatch_o |-> $past(enable_i))
  `TKS_ASSERT(
      a_forced_not_flagged, clk_i, rst_ni,
      test_cycle |-> group_differ[walk_group_q] == (walk_side_q ? differ_a[walk_group_q] : differ_b[walk_group_q]))
  `TKS_ASSERT(a_selftest_fail_state, clk_i, rst_ni, fatal_selftest_o |-> state_q == SelftestFail)
  `TKS_ASSERT(a_data_equal_unflagged, clk_i, rst_ni, data_equal_o |-> !flag_i)
  `TKS_ASSERT(a_retire_equal_unflagged, clk_i, rst_ni, retire_equal_o |-> !flag_i)
  `TKS_COVER(c_selftest_pass, clk_i, rst_ni, state_q == SelftestPass)
  `TKS_COVER(c_selftest_pause, clk_i, rst_ni, state_q == SelftestRunning && !enable_i)

endmodule
