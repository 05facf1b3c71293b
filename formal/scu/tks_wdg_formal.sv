// ============================================================================
// tks_wdg_formal.sv : watchdog window proof harness
// ============================================================================

module tks_wdg_formal
  import tks_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input wdg_cfg_t    cfg_i,
    input logic        enable_i,
    input logic        kick_i,
    input kick_class_e kick_class_i
);

  // Small windows keep the state space of the proof small
  localparam int unsigned MaxPrescale = 3;
  localparam int unsigned MaxClose = 20;
  localparam int unsigned ElapsedW = 10;

  logic             kick_refused;
  logic             window_start;
  logic             window_accepted;
  logic [TickW-1:0] count;
  logic             early;
  logic             late;
  logic             token_wrong;
  logic             token_repeat;
  logic             token_order;

  tks_wdg u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .enable_i         (enable_i),
      .kick_i           (kick_i),
      .kick_class_i     (kick_class_i),
      .kick_refused_o   (kick_refused),
      .window_start_o   (window_start),
      .window_accepted_o(window_accepted),
      .count_o          (count),
      .early_o          (early),
      .late_o           (late),
      .token_wrong_o    (token_wrong),
      .token_repeat_o   (token_repeat),
      .token_order_o    (token_order)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic     init_q = 1'b1;
  wdg_cfg_t cfg_q;
  logic     enable_q;

  always_ff @(posedge clk_i) begin
    init_q   <= 1'b0;
    cfg_q    <= cfg_i;
    enable_q <= enable_i;
  end

  // Reset in the first cycle only. The configuration is locked, so it is
  // held, and the lock bit is only ever set.
  always_comb begin
    assume (rst_ni == !init_q);
    assume (cfg_i.prescale <= PrescaleW'(MaxPrescale));
    assume (cfg_i.close_ticks <= TickW'(MaxClose));
    assume (cfg_i.open_ticks <= cfg_i.close_ticks);
    assume (kick_class_i inside {KickValid, KickRepeat, KickOrder, KickWrong});
    if (!init_q) begin
      assume (cfg_i == cfg_q);
      assume (enable_i || !enable_q);
    end
    if (init_q) begin
      assume (!enable_i);
    end
  end

  // ==========================================================================
  // Reference timing
  // ==========================================================================

  // elapsed_q is n for a kick performed at the next edge, counted from the
  // edge e0 that started the window, with the window bounds multiplied out.
  logic [ElapsedW-1:0] elapsed_q;
  logic [ElapsedW-1:0] period;
  logic [ElapsedW-1:0] open_edge;
  logic [ElapsedW-1:0] late_edge;
  logic                ref_early;
  logic                ref_late;
  logic                ref_in_window;
  logic                ref_accept;
  logic                ref_restart;

  assign period = ElapsedW'(cfg_i.prescale) + ElapsedW'(1);
  assign open_edge = ElapsedW'(cfg_i.open_ticks) * period;
  assign late_edge = (ElapsedW'(cfg_i.close_ticks) + ElapsedW'(1)) * period;
  assign ref_late = enable_i && (elapsed_q - ElapsedW'(1) == late_edge);
  assign ref_early = enable_i && kick_i && (elapsed_q - ElapsedW'(1) < open_edge);
  assign ref_in_window = (elapsed_q - ElapsedW'(1) >= open_edge) &&
                         (elapsed_q - ElapsedW'(1) < late_edge);
  assign ref_accept = enable_i && kick_i && (kick_class_i == KickValid) && ref_in_window;
  assign ref_restart = ref_late || ref_early || ref_accept;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !enable_i || ref_restart) begin
      elapsed_q <= ElapsedW'(1);
    end else begin
      elapsed_q <= elapsed_q + ElapsedW'(1);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Elapsed time stays within one window
      assert (!enable_i || (elapsed_q >= ElapsedW'(1) && elapsed_q - ElapsedW'(1) <= late_edge));

      // A kick is accepted only inside its window, with a valid token
      assert (window_accepted == ref_accept);
      assert (!window_accepted || ref_in_window);
      assert (kick_refused == (kick_i && !ref_accept));

      // Early and late exactly at their edges
      assert (early == ref_early);
      assert (late == ref_late);

      // A new window starts exactly on accepted, early and late
      assert (window_start == (ref_restart || (enable_i && !enable_q && !init_q)));

      // Tick count seen by a kick at the next edge
      assert (!enable_i || (ElapsedW'(count) * period <= elapsed_q - ElapsedW'(1) &&
                            elapsed_q - ElapsedW'(1) < (ElapsedW'(count) + ElapsedW'(1)) * period));

      // No cause while idle
      assert (enable_i || !(early || late || token_wrong || token_repeat || token_order));

      // Kicks on the exact open and close ticks, and a late timeout
      cover (window_accepted && cfg_i.prescale != '0 && count == cfg_i.open_ticks &&
             cfg_i.open_ticks != '0 &&
 cfg_i.close_ticks >= TickW'(3));
      cover (window_accepted && cfg_i.prescale != '0 && count == cfg_i.close_ticks &&
             cfg_i.open_ticks != cfg_i.close_ticks &&
 cfg_i.close_ticks >= TickW'(3));
      cover (late && kick_i && cfg_i.prescale != '0 && cfg_i.close_ticks >= TickW'(3));
    end
  end

endmodule
