// ============================================================================
// tks_motion.sv : positions, speeds, cross-check and motion trips
// ============================================================================

`include "tks_assert.svh"

module tks_motion
  import tks_pkg::*;
#(
    parameter int unsigned SAMPLE_W = 18,
    parameter bit          HAS_CH_B = 1'b1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          a_valid_i,
    input  logic                          a_ok_i,
    input  logic signed    [SAMPLE_W-1:0] a_angle_i,
    input  logic                          b_valid_i,
    input  logic                          b_ok_i,
    input  logic signed    [SAMPLE_W-1:0] b_angle_i,
    input  logic                          a_loss_i,
    input  logic                          b_loss_i,
    input  motion_cfg_t                   cfg_i,
    input  logic           [        31:0] zone_center_i,
    input  motion_cmd_t                   cmd_i,
    input  logic                          door_open_i,
    output motion_status_t                status_o,
    output logic                          disagree_o,
    output logic                          overspeed_o,
    output logic                          door_zone_o,
    output logic                          overflow_o,
    output logic                          align_fault_o
);

  // ==========================================================================
  // Channel A
  // ==========================================================================

  logic                       a_angle_valid;
  logic signed [    PosW-1:0] pos_a;
  logic                       referenced_a;
  logic                       overflow_a;
  logic signed [SAMPLE_W-1:0] angle_a;
  logic        [        31:0] speed_a;
  logic                       fast_a;
  logic                       still_a;

  assign a_angle_valid = a_valid_i && a_ok_i;

  tks_motion_track #(
      .SAMPLE_W(SAMPLE_W)
  ) u_track_a (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (a_angle_valid),
      .angle_i       (a_angle_i),
      .loss_i        (a_loss_i),
      .preset_i      (cmd_i.preset_a),
      .preset_value_i(cmd_i.preset_a_value),
      .speed_k_i     (cfg_i.speed_k),
      .fast_limit_i  (cfg_i.overspeed),
      .still_limit_i (cfg_i.standstill),
      .pos_o         (pos_a),
      .referenced_o  (referenced_a),
      .overflow_o    (overflow_a),
      .angle_o       (angle_a),
      .speed_o       (speed_a),
      .fast_o        (fast_a),
      .still_o       (still_a)
  );

  // ==========================================================================
  // Channel B and cross-check
  // ==========================================================================

  logic signed [    PosW-1:0] pos_b;
  logic                       referenced_b;
  logic                       overflow_b;
  logic signed [SAMPLE_W-1:0] angle_b;
  logic        [        31:0] speed_b;
  logic                       still_b;
  logic        [        31:0] xc_diff;
  logic                       disagree;

  // Runtime register, stored with its complement
  logic        [        31:0] align_adj_q;
  logic        [        31:0] align_adj_inv_q;
  logic        [        31:0] align_adj_next;

  assign align_adj_next = align_adj_q + xc_diff;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_adj_q     <= '0;
      align_adj_inv_q <= '1;
    end else if (HAS_CH_B && cmd_i.align) begin
      align_adj_q     <= align_adj_next;
      align_adj_inv_q <= ~align_adj_next;
    end
  end

  if (HAS_CH_B) begin : g_channel_b
    logic        b_angle_valid;
    logic        fast_b;
    logic [ 2:1] event_q;
    logic [31:0] align_adj_event_q;
    logic        referenced_both;

    assign b_angle_valid = b_valid_i && b_ok_i;

    tks_motion_track #(
        .SAMPLE_W(SAMPLE_W)
    ) u_track_b (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .valid_i       (b_angle_valid),
        .angle_i       (b_angle_i),
        .loss_i        (b_loss_i),
        .preset_i      (cmd_i.preset_b),
        .preset_value_i(cmd_i.preset_b_value),
        .speed_k_i     (cfg_i.speed_k),
        .fast_limit_i  (cfg_i.overspeed),
        .still_limit_i (cfg_i.standstill),
        .pos_o         (pos_b),
        .referenced_o  (referenced_b),
        .overflow_o    (overflow_b),
        .angle_o       (angle_b),
        .speed_o       (speed_b),
        .fast_o        (fast_b),
        .still_o       (still_b)
    );

    // Positions settle two cycles after their angles. The check of those
    // angles uses ALIGN_ADJ as it stands after their own cycle, one cycle
    // behind the register.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_q           <= '0;
        align_adj_event_q <= '0;
      end else begin
        event_q           <= {event_q[1], a_angle_valid || b_angle_valid};
        align_adj_event_q <= align_adj_q;
      end
    end

    assign referenced_both = referenced_a && referenced_b;

    tks_motion_xcheck u_xcheck (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .check_i     (event_q[2] && referenced_both),
        .referenced_i(referenced_both),
        .pos_a_i     (pos_a),
        .pos_b_i     (pos_b),
        .ratio_i     (cfg_i.ratio),
        .offset_i    (cfg_i.xc_offset),
        .align_adj_i (align_adj_event_q),
        .tol_i       (cfg_i.xc_tol),
        .debounce_i  (cfg_i.xc_debounce),
        .diff_o      (xc_diff),
        .disagree_o  (disagree)
    );

    // Channel B speed feeds standstill only
    logic unused_fast_b;
    assign unused_fast_b = fast_b;
  end else begin : g_no_channel_b
    assign pos_b        = '0;
    assign referenced_b = 1'b0;
    assign overflow_b   = 1'b0;
    assign angle_b      = '0;
    assign speed_b      = '0;
    assign still_b      = 1'b1;
    assign xc_diff      = '0;
    assign disagree     = 1'b0;

    logic unused_b;
    assign unused_b = ^{b_valid_i, b_ok_i, b_angle_i, b_loss_i, cmd_i.preset_b,
                        cmd_i.preset_b_value, cfg_i.ratio, cfg_i.xc_offset, cfg_i.xc_tol,
                        cfg_i.xc_debounce};
  end

  // ==========================================================================
  // Door zone
  // ==========================================================================

  // |pos_a - ZONE_CENTER| > ZONE_HALF is taken from the signs of two
  // three-term sums, so each side is one carry chain and no absolute value
  // is formed
  localparam int unsigned ZoneW = PosW + 3;

  logic signed [ZoneW-1:0] zone_pos;
  logic signed [ZoneW-1:0] zone_center;
  logic signed [ZoneW-1:0] zone_half;
  logic signed [ZoneW-1:0] zone_above;
  logic signed [ZoneW-1:0] zone_below;
  logic                    zone_outside_q;

  assign zone_pos    = ZoneW'(pos_a);
  assign zone_center = ZoneW'($signed(zone_center_i));
  assign zone_half   = $signed(ZoneW'(cfg_i.zone_half));

  // pos_a - center - half - 1 and pos_a - center + half
  assign zone_above  = zone_pos + ~zone_center + ~zone_half + 1'b1;
  assign zone_below  = zone_pos - zone_center + zone_half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_outside_q <= 1'b1;
    end else begin
      zone_outside_q <= !referenced_a || !zone_above[ZoneW-1] || zone_below[ZoneW-1];
    end
  end

  // ==========================================================================
  // Conditions and status
  // ==========================================================================

  assign disagree_o    = disagree;
  assign overspeed_o   = fast_a;
  assign door_zone_o   = door_open_i && zone_outside_q;
  assign overflow_o    = overflow_a || overflow_b;
  assign align_fault_o = align_adj_q != ~align_adj_inv_q;

  always_comb begin
    status_o              = '0;
    status_o.pos_a        = pos_a;
    status_o.pos_b        = pos_b;
    status_o.speed_a      = speed_a;
    status_o.speed_b      = speed_b;
    status_o.xc_diff      = xc_diff;
    status_o.align_adj    = HAS_CH_B ? align_adj_q : '0;
    status_o.angle_a      = 32'(angle_a);
    status_o.angle_b      = 32'(angle_b);
    status_o.referenced_a = referenced_a;
    status_o.referenced_b = referenced_b;
    status_o.standstill   = still_a && still_b;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_door_zone_needs_door, clk_i, rst_ni, door_zone_o |-> door_open_i)
  `TKS_ASSERT(a_disagree_needs_channel_b, clk_i, rst_ni, HAS_CH_B || !disagree_o)
  `TKS_COVER(c_disagree_seen, clk_i, rst_ni, disagree_o)
  `TKS_COVER(c_overflow_seen, clk_i, rst_ni, overflow_o)
  `TKS_COVER(c_align_applied, clk_i, rst_ni, HAS_CH_B && cmd_i.align && xc_diff != '0)
  `TKS_ASSERT_KNOWN(a_conditions_known, clk_i, rst_ni, {disagree_o, overspeed_o, door_zone_o,
                                                        overflow_o, align_fault_o})

endmodule
