// ============================================================================
// tks_foc_trip_formal.sv : trip latch, safe state and cut release harness
// ============================================================================

module tks_foc_trip_formal
  import tks_foc_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  trip_ni,
    input cfg_t                  cfg_i,
    input causes_t               causes_i,
    input logic                  clear_i,
    input logic    [NumLegs-1:0] gate_high_i,
    input logic    [NumLegs-1:0] gate_low_i
);

  // One bit more than the filter length, so a saturated count exceeds every value
  localparam int unsigned LowW = TimeW + 1;

  logic     [NumLegs-1:0] pwm_high;
  logic     [NumLegs-1:0] pwm_low;
  logic                   tripped;
  causes_t                causes;
  cause_e                 first;
  logic                   safe;
  leg_req_e               safe_req;
  logic                   clear_ok;
  logic                   trip_level;

  tks_foc_trip u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trip_ni     (trip_ni),
      .cfg_i       (cfg_i),
      .causes_i    (causes_i),
      .clear_i     (clear_i),
      .gate_high_i (gate_high_i),
      .gate_low_i  (gate_low_i),
      .pwm_high_o  (pwm_high),
      .pwm_low_o   (pwm_low),
      .tripped_o   (tripped),
      .causes_o    (causes),
      .first_o     (first),
      .safe_o      (safe),
      .safe_req_o  (safe_req),
      .clear_ok_o  (clear_ok),
      .trip_level_o(trip_level)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Reset in the first cycle only. The filter length and the safe state are
  // locked while the block is not stopped, so they are held here. trip_ni
  // changes once per cycle, and its asynchronous set acts in the same cycle.
  logic init_q = 1'b1;
  cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg_q  <= cfg_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    assume (cfg_i.safe_state inside {SafeOff, SafeAscLow, SafeAscHigh});
    if (!init_q) begin
      assume (cfg_i.trip_filter == cfg_q.trip_filter);
      assume (cfg_i.safe_state == cfg_q.safe_state);
    end
  end

  // ==========================================================================
  // Reference filter and causes
  // ==========================================================================

  logic               meta_q;
  logic               level_q;
  logic    [LowW-1:0] low_q;
  logic    [LowW-1:0] low;
  causes_t            now;
  logic               any_now;
  cause_e             lowest;
  logic               cleared;

  always_comb begin
    low = '0;
    if (!level_q) begin
      low = (low_q == '1) ? low_q : low_q + LowW'(1);
    end
  end

  always_comb begin
    now          = causes_i;
    now.hardware = causes_i.hardware || (!level_q && low >= LowW'(cfg_i.trip_filter));
    lowest       = CauseSoftware;
    for (int index = NumCauses - 1; index >= 0; index--) begin
      if (now[index]) begin
        lowest = cause_e'(index);
      end
    end
  end

  assign any_now = now != '0;
  assign cleared = clear_i && clear_ok;

  // ==========================================================================
  // History
  // ==========================================================================

  causes_t causes_q;
  causes_t now_q;
  cause_e  lowest_q;
  logic    tripped_q;
  logic    cleared_q;
  logic    past_q;
  logic    gates_off_q;
  logic    release_ok_q;
  logic    pins_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q  <= 1'b1;
      level_q <= 1'b1;
      low_q   <= '0;
    end else begin
      meta_q  <= trip_ni;
      level_q <= meta_q;
      low_q   <= low;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      causes_q      <= '0;
      now_q         <= '0;
      lowest_q      <= CauseHardware;
      tripped_q     <= 1'b0;
      cleared_q     <= 1'b0;
      past_q        <= 1'b0;
      gates_off_q   <= 1'b1;
      release_ok_q  <= 1'b0;
      pins_enable_q <= 1'b0;
    end else begin
      causes_q      <= causes;
      now_q         <= now;
      lowest_q      <= lowest;
      tripped_q     <= tripped;
      cleared_q     <= cleared;
      past_q        <= 1'b1;
      gates_off_q   <= gate_high_i == '0 && gate_low_i == '0;
      release_ok_q  <= level_q && (!causes.hardware || (gate_high_i == '0 && gate_low_i == '0));
      pins_enable_q <= u_dut.pins_enable_q;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Reference filter and synchronizer match
      assert (LowW'(u_dut.low_cycles_q) == (low_q > LowW'((1 << TimeW) - 1) ? LowW'((1 << TimeW) - 1) : low_q));
      assert (u_dut.u_trip_sync.meta_q == meta_q);
      assert (trip_level == level_q);
      assert (clear_ok == (!any_now && level_q));

      // Tripped and safe exactly while a cause is latched
      assert (tripped == (causes != '0));
      assert (safe == tripped);

      // A latched cause holds the safe state until a successful clear
      if (past_q && tripped_q && !cleared_q) begin
        assert (tripped && safe);
        assert ((causes & causes_q) == causes_q);
      end

      // A cause is latched in the next cycle, a clear empties the latch
      if (past_q) begin
        assert (causes == (cleared_q ? '0 : causes_q | now_q));
      end

      // First cause is the lowest of the first cycle
      if (tripped) begin
        assert (causes[first]);
      end
      if (past_q && !tripped_q && tripped) begin
        assert (first == lowest_q);
      end

      // Safe state request
      if (!tripped) begin
        assert (!safe);
      end
      if (causes.hardware) begin
        assert (safe_req == LegOff);
      end else if (cfg_i.safe_state == SafeAscLow) begin
        assert (safe_req == LegLow);
      end else if (cfg_i.safe_state == SafeAscHigh) begin
        assert (safe_req == LegHigh);
      end else begin
        assert (safe_req == LegOff);
      end

      // Pins follow the gates through the cut, cut at once by trip_ni
      assert ((pwm_high & ~gate_high_i) == '0);
      assert ((pwm_low & ~gate_low_i) == '0);
      assert (pwm_high == (u_dut.pins_enable_q ? gate_high_i : '0));
      assert (pwm_low == (u_dut.pins_enable_q ? gate_low_i : '0));
      if (!trip_ni) begin
        assert (pwm_high == '0 && pwm_low == '0);
      end

      // The cut is released only after trip_ni is seen high, and after a
      // latched HARDWARE only with every gate flop off
      if (past_q && !pins_enable_q && u_dut.pins_enable_q) begin
        assert (release_ok_q);
      end

      cover (past_q && !pins_enable_q && u_dut.pins_enable_q && !causes.hardware);
      cover (past_q && !pins_enable_q && u_dut.pins_enable_q && causes_q.hardware &&
             !causes_q.software);
      cover (now.hardware && !causes_i.hardware && !causes_q.hardware &&
             cfg_i.trip_filter == TimeW'(3));
      cover (past_q && cleared_q && !tripped && causes_q.overcurrent && causes_q.hardware);
      cover (past_q && !tripped_q && tripped && first == CausePhaseSum && causes.software);
    end
  end

endmodule
