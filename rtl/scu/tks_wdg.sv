// ============================================================================
// tks_wdg.sv : windowed watchdog with restartable tick prescaler
// ============================================================================

`include "tks_assert.svh"

module tks_wdg
  import tks_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  wdg_cfg_t                cfg_i,
    input  logic                    enable_i,
    input  logic                    kick_i,
    input  kick_class_e             kick_class_i,
    output logic                    kick_refused_o,
    output logic                    window_start_o,
    output logic                    window_accepted_o,
    output logic        [TickW-1:0] count_o,
    output logic                    early_o,
    output logic                    late_o,
    output logic                    token_wrong_o,
    output logic                    token_repeat_o,
    output logic                    token_order_o
);

  // ==========================================================================
  // Window timing
  // ==========================================================================

  // enable_i is the registered lock bit, so the edge that set it has already
  // passed when it is first seen high. The counters are still zero at that
  // point, which is exactly their state one cycle into a window, so the
  // first window is timed from the lock edge itself.
  logic                 started_q;
  logic [PrescaleW-1:0] prescale_q;
  logic [PrescaleW-1:0] prescale_d;
  logic [    TickW-1:0] ticks_q;
  logic [    TickW-1:0] ticks_d;

  logic                 first_start;
  logic                 tick;
  logic                 late_edge;
  logic                 before_open;
  logic                 token_valid;
  logic                 kick_judged;
  logic                 accepted;
  logic                 restart;

  assign first_start = enable_i && !started_q;
  assign tick        = prescale_q >= cfg_i.prescale;
  assign late_edge   = enable_i && (ticks_q > cfg_i.close_ticks);
  assign before_open = ticks_q < cfg_i.open_ticks;
  assign token_valid = kick_class_i == KickValid;
  assign kick_judged = enable_i && kick_i;

  // Kick outcome
  assign accepted    = kick_judged && token_valid && !before_open && !late_edge;
  assign restart     = late_edge || (kick_judged && before_open) || accepted;

  always_comb begin
    prescale_d = prescale_q;
    ticks_d    = ticks_q;

    if (restart) begin
      prescale_d = '0;
      ticks_d    = '0;
    end else if (enable_i) begin
      if (tick) begin
        prescale_d = '0;
        ticks_d    = ticks_q + TickW'(1);
      end else begin
        prescale_d = prescale_q + PrescaleW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      prescale_q <= '0;
      ticks_q    <= '0;
    end else begin
      started_q  <= started_q || enable_i;
      prescale_q <= prescale_d;
      ticks_q    <= ticks_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign kick_refused_o    = kick_i && !accepted;
  assign window_start_o    = first_start || restart;
  assign window_accepted_o = accepted;
  assign count_o           = ticks_q;

  // Causes
  assign early_o           = kick_judged && before_open && !late_edge;
  assign late_o            = late_edge;
  assign token_wrong_o     = kick_judged && (kick_class_i == KickWrong);
  assign token_repeat_o    = kick_judged && (kick_class_i == KickRepeat);
  assign token_order_o     = kick_judged && (kick_class_i == KickOrder);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_idle_at_zero, clk_i, rst_ni,
              !enable_i |-> (ticks_q == '0) && (prescale_q == '0) && !started_q)
  `TKS_ASSERT(a_idle_refuses, clk_i, rst_ni, (kick_i && !enable_i) |-> kick_refused_o)
  `TKS_ASSERT(
      a_idle_no_cause, clk_i, rst_ni,
      !enable_i |-> !(early_o || late_o || token_wrong_o || token_repeat_o || token_order_o))
  `TKS_ASSERT(a_accept_in_window, clk_i, rst_ni,
              accepted |-> (ticks_q >= cfg_i.open_ticks) && (ticks_q <= cfg_i.close_ticks))
  `TKS_ASSERT(a_accept_needs_valid, clk_i, rst_ni, accepted |-> kick_i && token_valid)
  `TKS_ASSERT(a_late_not_missed, clk_i, rst_ni,
              (enable_i && (ticks_q == cfg_i.close_ticks + TickW'(1))) |-> late_o)
  `TKS_ASSERT(a_late_refuses, clk_i, rst_ni, (late_o && kick_i) |-> kick_refused_o)
  `TKS_ASSERT(a_early_late_exclusive, clk_i, rst_ni, !(early_o && late_o))
  `TKS_ASSERT(a_start_exact, clk_i, rst_ni,
              window_start_o == (first_start || late_o || early_o || window_accepted_o))
  `TKS_ASSERT(a_start_clears, clk_i, rst_ni,
              (window_start_o && !first_start) |=> (ticks_q == '0) && (prescale_q == '0))
  `TKS_ASSERT(a_token_class_onehot, clk_i, rst_ni, $onehot0({token_wrong_o, token_repeat_o,
                                                             token_order_o}))
  `TKS_ASSERT_KNOWN(a_outputs_known, clk_i, rst_ni, {
                    kick_refused_o, window_start_o, early_o, late_o})

endmodule
