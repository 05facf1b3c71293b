// ============================================================================
// tks_foc_deadband_formal.sv : dead-band rule and dead time proof harness
// ============================================================================

module tks_foc_deadband_formal
  import tks_foc_pkg::*;
#(
    parameter int unsigned DEADTIME_W = TimeW
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic     [DEADTIME_W-1:0] deadtime_i,
    input leg_req_e                  req_i,
    input logic                      safe_i,
    input leg_req_e                  safe_req_i
);

  // One bit more than the dead time, so a saturated count exceeds every value
  localparam int unsigned HistoryW = DEADTIME_W + 1;

  logic gate_high;
  logic gate_low;

  tks_foc_deadband #(
      .DEADTIME_W(DEADTIME_W)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .deadtime_i (deadtime_i),
      .req_i      (req_i),
      .safe_i     (safe_i),
      .safe_req_i (safe_req_i),
      .gate_high_o(gate_high),
      .gate_low_o (gate_low)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Reset in the first cycle only. The dead time may change in any cycle.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (req_i inside {LegOff, LegHigh, LegLow});
    assume (safe_req_i inside {LegOff, LegHigh, LegLow});
  end

  // ==========================================================================
  // Reference rule
  // ==========================================================================

  // same counts the cycles up to this one whose request equals that of the
  // cycle before, and off the cycles up to this one with both gates off,
  // each without limit below 2^HistoryW - 1. The request before reset counts
  // as OFF, which can never bring a side on.
  leg_req_e                request;
  leg_req_e                request_q;
  logic     [HistoryW-1:0] same_q;
  logic     [HistoryW-1:0] same;
  logic     [HistoryW-1:0] off_q;
  logic     [HistoryW-1:0] off;
  logic                    both_off;
  logic                    settled;
  logic                    expect_high;
  logic                    expect_low;
  logic                    expect_high_q;
  logic                    expect_low_q;
  logic                    dead_time_met_q;
  logic                    both_off_q;
  logic                    high_last_q;

  logic     [HistoryW-1:0] settle_q;

  assign request  = safe_i ? safe_req_i : req_i;
  assign both_off = !gate_high && !gate_low;

  always_comb begin
    same = '0;
    if (request == request_q) begin
      same = (same_q == '1) ? same_q : same_q + HistoryW'(1);
    end
    off = '0;
    if (both_off) begin
      off = (off_q == '1) ? off_q : off_q + HistoryW'(1);
    end
  end

  // Settle count the unit must hold, the shorter of the two runs
  always_comb begin
    settle_q = (same_q < off_q) ? same_q : off_q;
    if (settle_q > HistoryW'((1 << DEADTIME_W) - 1)) begin
      settle_q = HistoryW'((1 << DEADTIME_W) - 1);
    end
  end

  // A side comes on after the request has been the same over the cycles
  // t - DEADTIME to t and both gates were off over t - DEADTIME + 1 to t
  assign settled     = both_off && same >= HistoryW'(deadtime_i) && off >= HistoryW'(deadtime_i);
  assign expect_high = request == LegHigh && !gate_low && (gate_high || settled);
  assign expect_low  = request == LegLow && !gate_high && (gate_low || settled);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_q       <= LegOff;
      same_q          <= '0;
      off_q           <= '0;
      expect_high_q   <= 1'b0;
      expect_low_q    <= 1'b0;
      dead_time_met_q <= 1'b0;
      both_off_q      <= 1'b1;
      high_last_q     <= 1'b0;
    end else begin
      request_q       <= request;
      same_q          <= same;
      off_q           <= off;
      expect_high_q   <= expect_high;
      expect_low_q    <= expect_low;
      dead_time_met_q <= off >= HistoryW'(deadtime_i);
      both_off_q      <= both_off;
      high_last_q     <= gate_high || (high_last_q && !gate_low);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Unit state matches the reference, which makes the proof inductive
      assert (u_dut.request_q == request_q);
      assert (HistoryW'(u_dut.settle_q) == settle_q);
      assert (off_q == '0 || both_off_q);

      // Never both on
      assert (!(gate_high && gate_low));

      // At least DEADTIME cycles with both off before either side comes on
      assert (!(both_off_q && !both_off) || dead_time_met_q);

      // Gates follow the rule exactly
      assert (gate_high == expect_high_q);
      assert (gate_low == expect_low_q);

      // A hand-over at exactly the dead time, with and without a safe request
      cover (both_off_q && gate_low && high_last_q && deadtime_i == DEADTIME_W'(3) &&
             off_q == HistoryW'(3));
      cover (both_off_q && gate_high && safe_i && deadtime_i == DEADTIME_W'(2));
      cover (both_off && request != request_q && same_q >= HistoryW'(2) &&
             deadtime_i == DEADTIME_W'(3));
    end
  end

endmodule
