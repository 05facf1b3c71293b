// ============================================================================
// tks_clk_meter.sv : frequency meter and missing-edge detector
// ============================================================================

`include "tks_assert.svh"

module tks_clk_meter
  import tks_pkg::*;
#(
    parameter bit DUAL_EDGE = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [GrayW-1:0] gray_i,
    input  logic [     15:0] interval_i,
    input  logic [     19:0] min_count_i,
    input  logic [     19:0] max_count_i,
    input  logic [      7:0] miss_limit_i,
    output logic             range_fault_o,
    output logic             miss_fault_o
);

  localparam int unsigned CountW = 20;

  // ==========================================================================
  // Synchronizer
  // ==========================================================================

  logic [GrayW-1:0] gray_sync;

  tks_sync2 #(
      .WIDTH      (GrayW),
      .RESET_VALUE('0)
  ) u_sync_rise (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (gray_i),
      .q_o   (gray_sync)
  );

  // ==========================================================================
  // Advance per cycle
  // ==========================================================================

  logic [GrayW-1:0] sample_q;
  logic [GrayW-1:0] last_q;
  logic [GrayW-1:0] step_q;
  logic [      4:0] fill_q;

  // The synchronizer and sample flops start from reset values, so the first
  // interval begins only once every stage holds a real sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      last_q   <= '0;
      step_q   <= '0;
      fill_q   <= '0;
    end else begin
      sample_q <= gray2bin(gray_sync);
      last_q   <= sample_q;
      step_q   <= fill_q[3] ? (sample_q - last_q) : '0;
      fill_q   <= {fill_q[3:0], 1'b1};
    end
  end

  // ==========================================================================
  // Interval count
  // ==========================================================================

  logic [      15:0] remaining_q;
  logic              interval_end;
  logic [CountW-1:0] total_q;
  logic [  CountW:0] total_sum;
  logic [CountW-1:0] total_next;
  logic [CountW-1:0] result_q;
  logic              result_valid_q;
  logic              range_fault_q;

  assign interval_end = fill_q[4] && (remaining_q <= 16'd1);
  assign total_sum    = {1'b0, total_q} + {{(CountW + 1 - GrayW) {1'b0}}, step_q};
  assign total_next   = total_sum[CountW] ? '1 : total_sum[CountW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q    <= '0;
      total_q        <= '0;
      result_q       <= '0;
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= interval_end;
      if (!fill_q[4] || interval_end) begin
        remaining_q <= interval_i;
        total_q     <= '0;
      end else begin
        remaining_q <= remaining_q - 16'd1;
        total_q     <= total_next;
      end
      if (interval_end) begin
        result_q <= total_next;
      end
    end
  end

  // Range judged one cycle after the interval closes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_fault_q <= 1'b0;
    end else if (result_valid_q) begin
      range_fault_q <= (result_q < min_count_i) || (result_q > max_count_i);
    end
  end

  assign range_fault_o = range_fault_q;

  // ==========================================================================
  // Missing edge
  // ==========================================================================

  if (DUAL_EDGE) begin : g_dual_edge
    logic [GrayW-1:0] gray_fall;
    logic [GrayW-1:0] gray_fall_last_q;
    logic [      1:0] edge_fill_q;

    tks_sync2 #(
        .WIDTH      (GrayW),
        .RESET_VALUE('0),
        .FALLING    (1'b1)
    ) u_sync_fall (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (gray_i),
        .q_o   (gray_fall)
    );

    always_ff @(negedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gray_fall_last_q <= '0;
      end else begin
        gray_fall_last_q <= gray_fall;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_fill_q <= '0;
      end else begin
        edge_fill_q <= {edge_fill_q[0], 1'b1};
      end
    end

    // Each rising edge judges the two newest pairs of the interleaved sample
    // stream, falling then rising and rising then falling. The condition is
    // left combinational to save a reference cycle of trip latency, which
    // makes the falling-edge flops a half-cycle path into the rising domain.
    assign miss_fault_o = edge_fill_q[1] &&
                          ((gray_sync == gray_fall) || (gray_sync == gray_fall_last_q));

    logic unused_miss_limit;
    assign unused_miss_limit = ^miss_limit_i;
  end else begin : g_single_edge
    logic [GrayW-1:0] gray_last_q;
    logic [      8:0] unchanged_q;
    logic             changed_q;

    // Counting starts with the first change after reset, because the other
    // counter is still held in its own reset for a few of its cycles when
    // both domains leave power-on reset.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gray_last_q <= '0;
        unchanged_q <= '0;
        changed_q   <= 1'b0;
      end else begin
        gray_last_q <= gray_sync;
        if (gray_sync != gray_last_q) begin
          unchanged_q <= '0;
          changed_q   <= 1'b1;
        end else if (!unchanged_q[8]) begin
          unchanged_q <= unchanged_q + 9'd1;
        end
      end
    end

    assign miss_fault_o = changed_q && (unchanged_q > {1'b0, miss_limit_i});
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_interval_reload, clk_i, rst_ni, interval_end |=> remaining_q == $past(interval_i))
  `TKS_ASSERT(a_range_updates_at_end, clk_i, rst_ni, !$past(result_valid_q) |-> $stable
                                                     (range_fault_q))
  `TKS_ASSERT_KNOWN(a_faults_known, clk_i, rst_ni, {range_fault_o, miss_fault_o})

endmodule
