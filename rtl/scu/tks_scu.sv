// ============================================================================
// tks_scu.sv : safety supervisor top level
// ============================================================================

`include "tks_assert.svh"

module tks_scu
  import tks_pkg::*;
#(
    parameter int unsigned SAMPLE_W      = 18,
    parameter bit          HAS_DIVERSE   = 1'b1,
    parameter bit          HAS_CHAL_RESP = 1'b1,
    parameter bit          HAS_ENC1      = 1'b1
) (
    input  logic                       clk_sys_i,
    input  logic                       rst_sys_ni,
    input  logic                       clk_ref_i,
    input  logic                       rst_ref_ni,
    // APB4
    input  logic        [   AddrW-1:0] paddr_i,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic        [   DataW-1:0] pwdata_i,
    input  logic        [         3:0] pstrb_i,
    input  logic        [         2:0] pprot_i,
    output logic                       pready_o,
    output logic        [   DataW-1:0] prdata_o,
    output logic                       pslverr_o,
    // Encoders
    input  logic                       enc0_valid_i,
    input  logic signed [SAMPLE_W-1:0] enc0_sin_i,
    input  logic signed [SAMPLE_W-1:0] enc0_cos_i,
    output logic                       enc0_ready_o,
    input  logic                       enc1_valid_i,
    input  logic signed [SAMPLE_W-1:0] enc1_sin_i,
    input  logic signed [SAMPLE_W-1:0] enc1_cos_i,
    output logic                       enc1_ready_o,
    // Car and drivers
    input  logic                       door_open_i,
    output logic        [         1:0] brake_en_o,
    output logic        [         1:0] chain_en_o,
    input  logic        [         1:0] brake_fb_i,
    input  logic        [         1:0] chain_fb_i,
    output logic                       nmi_o,
    output logic                       sys_rst_req_o
);

  // ==========================================================================
  // Build checks
  // ==========================================================================

  localparam bit HasChannelB = HAS_DIVERSE || HAS_ENC1;

  `TKS_STATIC_ASSERT(a_sample_w_range, (SAMPLE_W >= 10) && (SAMPLE_W <= SampleWMax),
                     "SAMPLE_W must lie in 10 to 24")

  // ==========================================================================
  // Resets
  // ==========================================================================

  logic rst_sys_n;
  logic rst_sys_pending;
  logic rst_por_sys_n;
  logic rst_ref_n;
  logic ref_up_sys_n;

  // The system domain asserts its reset from a clk_sys flop so that the
  // surviving fault record never sees an asynchronous change on its inputs.
  tks_rst_sync #(
      .ASYNC_ASSERT(1'b0)
  ) u_rst_sys (
      .clk_i    (clk_sys_i),
      .rst_ni   (rst_sys_ni),
      .rst_no   (rst_sys_n),
      .pending_o(rst_sys_pending)
  );


  tks_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_rst_por_sys (
      .clk_i    (clk_sys_i),
      .rst_ni   (rst_ref_ni),
      .rst_no   (rst_por_sys_n),
      .pending_o()
  );

  tks_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_rst_ref (
      .clk_i    (clk_ref_i),
      .rst_ni   (rst_ref_ni),
      .rst_no   (rst_ref_n),
      .pending_o()
  );

  // Reference status as the system side sees it. It follows the reference
  // domain's own reset, which is released two clk_ref cycles after the pin,
  // so the bridge never sends a request to a bank still in reset.
  tks_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_ref_up_sys (
      .clk_i    (clk_sys_i),
      .rst_ni   (rst_ref_n),
      .rst_no   (ref_up_sys_n),
      .pending_o()
  );

  // ==========================================================================
  // Pin synchronizers
  // ==========================================================================

  logic       door_open_sync;
  logic [1:0] brake_fb_sync;
  logic [1:0] chain_fb_sync;

  tks_sync2 #(
      .WIDTH      (5),
      .RESET_VALUE(5'b0)
  ) u_sync_pins (
      .clk_i (clk_sys_i),
      .rst_ni(rst_sys_n),
      .d_i   ({door_open_i, brake_fb_i, chain_fb_i}),
      .q_o   ({door_open_sync, brake_fb_sync, chain_fb_sync})
  );

  // ==========================================================================
  // Register file and bridge
  // ==========================================================================

  enc_cfg_t                       enc_cfg            [2];
  motion_cfg_t                    motion_cfg;
  mon_cfg_t                       mon_cfg;
  refclk_cfg_t                    refclk_cfg;
  logic                           mon_locked;
  motion_cmd_t                    motion_cmd;
  motion_status_t                 motion_status;
  logic           [         31:0] zone_center;
  logic           [          1:0] drive_cmd;
  logic                           sw_trip;
  logic           [SysCauseW-1:0] sys_cause_clear;
  logic                           nmi_clear;
  logic                           sys_crc_fault;
  logic                           zone_fault;
  logic                           sys_ready;
  logic           [SysCauseW-1:0] sys_record;
  logic                           sys_record_empty;
  logic                           sys_summary;
  logic                           armed_sync;
  logic                           stage_sync;
  logic                           refclk_range_fault;
  logic                           refclk_miss_fault;
  logic                           refclk_bad;
  logic           [          1:0] brake_sys;
  logic           [          1:0] chain_sys;

  logic                           bridge_sel;
  ref_req_t                       bridge_req;
  logic                           bridge_ready;
  ref_rsp_t                       bridge_rsp;
  logic                           bridge_refuse;
  logic                           bridge_late;
  logic           [    AddrW-1:0] bridge_late_addr;
  logic                           bridge_timeout;
  logic                           bridge_in_step;

  assign refclk_bad    = refclk_range_fault || refclk_miss_fault;
  assign bridge_refuse = !ref_up_sys_n || refclk_bad;

  tks_regfile #(
      .SAMPLE_W     (SAMPLE_W),
      .HAS_DIVERSE  (HAS_DIVERSE),
      .HAS_CHAL_RESP(HAS_CHAL_RESP),
      .HAS_ENC1     (HAS_ENC1)
  ) u_regfile (
      .clk_i             (clk_sys_i),
      .rst_ni            (rst_sys_n),
      .paddr_i           (paddr_i),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .bridge_sel_o      (bridge_sel),
      .bridge_req_o      (bridge_req),
      .bridge_ready_i    (bridge_ready),
      .bridge_rsp_i      (bridge_rsp),
      .bridge_late_i     (bridge_late),
      .bridge_late_addr_i(bridge_late_addr),
      .bridge_timeout_i  (bridge_timeout),
      .bridge_in_step_i  (bridge_in_step),
      .ref_in_reset_i    (!ref_up_sys_n),
      .refclk_ok_i       (!refclk_bad),
      .enc_cfg_o         (enc_cfg),
      .motion_cfg_o      (motion_cfg),
      .mon_cfg_o         (mon_cfg),
      .zone_center_o     (zone_center),
      .motion_cmd_o      (motion_cmd),
      .motion_status_i   (motion_status),
      .drive_cmd_o       (drive_cmd),
      .sw_trip_o         (sw_trip),
      .cause_clear_o     (sys_cause_clear),
      .nmi_clear_o       (nmi_clear),
      .record_i          (sys_record),
      .record_empty_i    (sys_record_empty),
      .nmi_i             (nmi_o),
      .armed_i           (armed_sync),
      .stage_i           (stage_sync),
      .door_open_i       (door_open_sync),
      .pin_brake_i       (brake_sys),
      .pin_chain_i       (chain_sys),
      .fb_brake_i        (brake_fb_sync),
      .fb_chain_i        (chain_fb_sync),
      .crc_fault_o       (sys_crc_fault),
      .zone_fault_o      (zone_fault),
      .sys_ready_o       (sys_ready),
      .mon_locked_o      (mon_locked)
  );

  ref_req_t ref_req;
  logic     ref_req_valid;
  ref_rsp_t ref_rsp;

  tks_ref_bridge u_bridge (
      .clk_sys_i     (clk_sys_i),
      .rst_sys_ni    (rst_sys_n),
      .rst_por_sys_ni(rst_por_sys_n),
      .sel_i         (bridge_sel),
      .req_i         (bridge_req),
      .refuse_i      (bridge_refuse),
      .ready_o       (bridge_ready),
      .rsp_o         (bridge_rsp),
      .late_o        (bridge_late),
      .late_addr_o   (bridge_late_addr),
      .timeout_o     (bridge_timeout),
      .in_step_o     (bridge_in_step),
      .clk_ref_i     (clk_ref_i),
      .rst_ref_ni    (rst_ref_n),
      .ref_valid_o   (ref_req_valid),
      .ref_req_o     (ref_req),
      .ref_rsp_i     (ref_rsp)
  );

  // ==========================================================================
  // Sample path
  // ==========================================================================

  logic                       fe_valid      [2];
  logic                       fe_ok         [2];
  logic signed [SAMPLE_W-1:0] fe_sin        [2];
  logic signed [SAMPLE_W-1:0] fe_cos        [2];
  logic                       fe_amp_fault  [2];
  logic                       fe_stale_fault[2];
  logic                       fe_loss       [2];

  tks_enc_frontend #(
      .SAMPLE_W(SAMPLE_W)
  ) u_frontend0 (
      .clk_i        (clk_sys_i),
      .rst_ni       (rst_sys_n),
      .valid_i      (enc0_valid_i),
      .sin_i        (enc0_sin_i),
      .cos_i        (enc0_cos_i),
      .ready_o      (enc0_ready_o),
      .cfg_i        (enc_cfg[0]),
      .out_valid_o  (fe_valid[0]),
      .out_ok_o     (fe_ok[0]),
      .out_sin_o    (fe_sin[0]),
      .out_cos_o    (fe_cos[0]),
      .amp_fault_o  (fe_amp_fault[0]),
      .stale_fault_o(fe_stale_fault[0]),
      .loss_o       (fe_loss[0])
  );

  if (HAS_ENC1) begin : g_enc1
    tks_enc_frontend #(
        .SAMPLE_W(SAMPLE_W)
    ) u_frontend1 (
        .clk_i        (clk_sys_i),
        .rst_ni       (rst_sys_n),
        .valid_i      (enc1_valid_i),
        .sin_i        (enc1_sin_i),
        .cos_i        (enc1_cos_i),
        .ready_o      (enc1_ready_o),
        .cfg_i        (enc_cfg[1]),
        .out_valid_o  (fe_valid[1]),
        .out_ok_o     (fe_ok[1]),
        .out_sin_o    (fe_sin[1]),
        .out_cos_o    (fe_cos[1]),
        .amp_fault_o  (fe_amp_fault[1]),
        .stale_fault_o(fe_stale_fault[1]),
        .loss_o       (fe_loss[1])
    );
  end else begin : g_no_enc1
    logic unused_enc1;

    assign unused_enc1       = ^{enc1_valid_i, enc1_sin_i, enc1_cos_i};
    assign enc1_ready_o      = 1'b0;
    assign fe_valid[1]       = fe_valid[0];
    assign fe_ok[1]          = fe_ok[0];
    assign fe_sin[1]         = fe_sin[0];
    assign fe_cos[1]         = fe_cos[0];
    assign fe_amp_fault[1]   = 1'b0;
    assign fe_stale_fault[1] = 1'b0;
    assign fe_loss[1]        = fe_loss[0];
  end

  // Channel A
  logic                       a_valid;
  logic                       a_ok;
  logic signed [SAMPLE_W-1:0] a_angle;

  tks_cordic_atan2 #(
      .SAMPLE_W(SAMPLE_W)
  ) u_channel_a (
      .clk_i      (clk_sys_i),
      .rst_ni     (rst_sys_n),
      .in_valid_i (fe_valid[0]),
      .in_ok_i    (fe_ok[0]),
      .in_x_i     (fe_cos[0]),
      .in_y_i     (fe_sin[0]),
      .out_valid_o(a_valid),
      .out_ok_o   (a_ok),
      .out_angle_o(a_angle)
  );

  // Channel B
  logic                       b_valid;
  logic                       b_ok;
  logic signed [SAMPLE_W-1:0] b_angle;

  if (HAS_DIVERSE) begin : g_channel_b_rma
    tks_rma_atan2 #(
        .SAMPLE_W(SAMPLE_W),
        .LATENCY (tks_cordic_pkg::cordic_latency(SAMPLE_W))
    ) u_channel_b (
        .clk_i      (clk_sys_i),
        .rst_ni     (rst_sys_n),
        .in_valid_i (fe_valid[1]),
        .in_ok_i    (fe_ok[1]),
        .in_x_i     (fe_cos[1]),
        .in_y_i     (fe_sin[1]),
        .out_valid_o(b_valid),
        .out_ok_o   (b_ok),
        .out_angle_o(b_angle)
    );
  end else if (HAS_ENC1) begin : g_channel_b_cordic
    tks_cordic_atan2 #(
        .SAMPLE_W(SAMPLE_W)
    ) u_channel_b (
        .clk_i      (clk_sys_i),
        .rst_ni     (rst_sys_n),
        .in_valid_i (fe_valid[1]),
        .in_ok_i    (fe_ok[1]),
        .in_x_i     (fe_cos[1]),
        .in_y_i     (fe_sin[1]),
        .out_valid_o(b_valid),
        .out_ok_o   (b_ok),
        .out_angle_o(b_angle)
    );
  end else begin : g_no_channel_b
    // A second CORDIC on encoder 0 would repeat channel A exactly
    assign b_valid = 1'b0;
    assign b_ok    = 1'b0;
    assign b_angle = '0;
  end

  // Motion and cross-check
  logic sysclk_lost_sync;
  logic disagree_fault;
  logic overspeed_fault;
  logic door_zone_fault;
  logic overflow_fault;
  logic align_fault;

  tks_motion #(
      .SAMPLE_W(SAMPLE_W),
      .HAS_CH_B(HasChannelB)
  ) u_motion (
      .clk_i        (clk_sys_i),
      .rst_ni       (rst_sys_n),
      .a_valid_i    (a_valid),
      .a_ok_i       (a_ok),
      .a_angle_i    (a_angle),
      .b_valid_i    (b_valid),
      .b_ok_i       (b_ok),
      .b_angle_i    (b_angle),
      .a_loss_i     (fe_loss[0] || sysclk_lost_sync),
      .b_loss_i     (fe_loss[1] || sysclk_lost_sync),
      .cfg_i        (motion_cfg),
      .zone_center_i(zone_center),
      .cmd_i        (motion_cmd),
      .door_open_i  (door_open_sync),
      .status_o     (motion_status),
      .disagree_o   (disagree_fault),
      .overspeed_o  (overspeed_fault),
      .door_zone_o  (door_zone_fault),
      .overflow_o   (overflow_fault),
      .align_fault_o(align_fault)
  );

  // ==========================================================================
  // Reference clock meter, system side
  // ==========================================================================

  logic [GrayW-1:0] sys_gray;
  logic [GrayW-1:0] ref_gray;

  // Both counters run through a reset of the other domain's logic, so a
  // system reset alone is never judged as a stopped clk_sys.
  tks_clk_gray u_sys_gray (
      .clk_i (clk_sys_i),
      .rst_ni(rst_por_sys_n),
      .gray_o(sys_gray)
  );

  tks_clk_gray u_ref_gray (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_n),
      .gray_o(ref_gray)
  );

  tks_clk_meter #(
      .DUAL_EDGE(1'b0)
  ) u_refclk_meter (
      .clk_i        (clk_sys_i),
      .rst_ni       (rst_por_sys_n),
      .gray_i       (ref_gray),
      .interval_i   (refclk_cfg.interval),
      .min_count_i  ({4'h0, refclk_cfg.min_count}),
      .max_count_i  ({4'h0, refclk_cfg.max_count}),
      .miss_limit_i (refclk_cfg.miss_limit),
      .range_fault_o(refclk_range_fault),
      .miss_fault_o (refclk_miss_fault)
  );

  // ==========================================================================
  // Fault manager
  // ==========================================================================

  logic [SysCauseW-1:0] sys_cause_cond;

  always_comb begin
    sys_cause_cond                      = '0;
    sys_cause_cond[SysCauseEnc0Amp]     = fe_amp_fault[0];
    sys_cause_cond[SysCauseEnc1Amp]     = fe_amp_fault[1];
    sys_cause_cond[SysCauseEnc0Stale]   = fe_stale_fault[0];
    sys_cause_cond[SysCauseEnc1Stale]   = fe_stale_fault[1];
    sys_cause_cond[SysCauseDisagree]    = disagree_fault;
    sys_cause_cond[SysCauseOverspeed]   = overspeed_fault;
    sys_cause_cond[SysCauseDoorZone]    = door_zone_fault;
    sys_cause_cond[SysCauseOverflow]    = overflow_fault;
    sys_cause_cond[SysCauseRefclkRange] = refclk_range_fault;
    sys_cause_cond[SysCauseRefclkMiss]  = refclk_miss_fault;
    sys_cause_cond[SysCauseCrc]         = sys_crc_fault;
    sys_cause_cond[SysCauseSwTrip]      = sw_trip;
    sys_cause_cond[SysCauseRuntime]     = zone_fault || align_fault;
  end

  logic       backup_req;
  logic       ref_req_gate;
  logic [1:0] drive_cmd_ready;

  // A system reset alone leaves the reference side ARMED for a few reference
  // cycles, so the commands also need the system-ready level of a locked,
  // checked bank before they can energize the pins.
  assign drive_cmd_ready = drive_cmd & {2{sys_ready}};

  tks_fault_mgr u_fault_mgr (
      .clk_i         (clk_sys_i),
      .rst_ni        (rst_sys_n),
      .rst_pin_ni    (rst_sys_ni),
      .rst_pending_i (rst_sys_pending),
      .rst_por_ni    (rst_por_sys_n),
      .cause_cond_i  (sys_cause_cond),
      .cause_clear_i (sys_cause_clear),
      .armed_i       (armed_sync),
      .stage_i       (stage_sync),
      .drive_cmd_i   (drive_cmd_ready),
      .mon_cfg_i     (mon_cfg),
      .mon_locked_i  (mon_locked),
      .fb_brake_i    (brake_fb_sync),
      .fb_chain_i    (chain_fb_sync),
      .nmi_clear_i   (nmi_clear),
      .ref_lost_i    (refclk_bad),
      .refclk_cfg_o  (refclk_cfg),
      .brake_o       (brake_sys),
      .chain_o       (chain_sys),
      .record_o      (sys_record),
      .record_empty_o(sys_record_empty),
      .summary_o     (sys_summary),
      .nmi_o         (nmi_o),
      .backup_req_o  (backup_req),
      .ref_req_gate_o(ref_req_gate)
  );

  // ==========================================================================
  // Crossings between the domains
  // ==========================================================================

  logic sys_summary_ref;
  logic sys_ready_ref;
  logic armed_ref;
  logic stage_ref;

  tks_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_sync_to_ref (
      .clk_i (clk_ref_i),
      .rst_ni(rst_ref_n),
      .d_i   ({sys_summary, sys_ready}),
      .q_o   ({sys_summary_ref, sys_ready_ref})
  );

  // A stopped clk_sys also stops the stale counters, so a system clock fault
  // latched on the reference side takes the position reference away until
  // software presets it again.
  logic [RefCauseW-1:0] ref_record;
  logic                 sysclk_lost_ref;

  assign sysclk_lost_ref = ref_record[RefCauseSysclkRange] || ref_record[RefCauseSysclkMiss];

  tks_sync2 #(
      .WIDTH      (3),
      .RESET_VALUE(3'b000)
  ) u_sync_to_sys (
      .clk_i (clk_sys_i),
      .rst_ni(rst_por_sys_n),
      .d_i   ({armed_ref, stage_ref, sysclk_lost_ref}),
      .q_o   ({armed_sync, stage_sync, sysclk_lost_sync})
  );

  // ==========================================================================
  // Reference domain
  // ==========================================================================

  wdg_cfg_t                    wdg_cfg;
  esc_cfg_t                    esc_cfg;
  sysclk_cfg_t                 sysclk_cfg;
  logic                        wdg_enable;
  logic                        seed_valid;
  logic        [         31:0] seed;
  logic                        kick;
  logic        [         31:0] kick_data;
  kick_class_e                 kick_class;
  logic                        kick_refused;
  logic                        arm_req;
  logic                        arm_ok;
  logic                        recover_req;
  logic                        recover_ok;
  sys_bundle_t                 ref_bundle;
  logic        [RefCauseW-1:0] ref_cause_clear;
  esc_state_e                  esc_state;
  logic                        ref_en;
  logic                        ref_rst_req;
  logic        [         31:0] esc_timer;
  logic                        ref_locked;
  logic                        ref_crc_good;
  logic                        ref_crc_fault;
  logic                        window_start;
  logic                        window_accepted;
  logic        [    TickW-1:0] wdg_count;
  logic        [         31:0] challenge;
  logic        [         31:0] sequence_number;
  logic        [         31:0] snapshot;
  logic        [         31:0] snapshot_live;
  logic                        wdg_early;
  logic                        wdg_late;
  logic                        token_wrong;
  logic                        token_repeat;
  logic                        token_order;
  logic                        sysclk_range_fault;
  logic                        sysclk_miss_fault;

  tks_ref_regs #(
      .HAS_CHAL_RESP(HAS_CHAL_RESP)
  ) u_ref_regs (
      .clk_i         (clk_ref_i),
      .rst_ni        (rst_ref_n),
      .req_valid_i   (ref_req_valid),
      .req_i         (ref_req),
      .rsp_o         (ref_rsp),
      .wdg_cfg_o     (wdg_cfg),
      .esc_cfg_o     (esc_cfg),
      .sysclk_cfg_o  (sysclk_cfg),
      .wdg_enable_o  (wdg_enable),
      .seed_valid_o  (seed_valid),
      .seed_o        (seed),
      .kick_o        (kick),
      .kick_data_o   (kick_data),
      .kick_refused_i(kick_refused),
      .arm_o         (arm_req),
      .arm_ok_i      (arm_ok),
      .recover_o     (recover_req),
      .recover_ok_i  (recover_ok),
      .bundle_o      (ref_bundle),
      .cause_clear_o (ref_cause_clear),
      .record_i      (ref_record),
      .esc_state_i   (esc_state),
      .ref_en_i      (ref_en),
      .rst_req_i     (ref_rst_req),
      .sys_ready_i   (sys_ready_ref),
      .sys_fault_i   (sys_summary_ref),
      .esc_timer_i   (esc_timer),
      .wdg_count_i   (wdg_count),
      .challenge_i   (challenge),
      .sequence_i    (sequence_number),
      .snapshot_i    (snapshot),
      .locked_o      (ref_locked),
      .crc_good_o    (ref_crc_good),
      .crc_fault_o   (ref_crc_fault)
  );

  // Status word captured at each window start
  assign snapshot_live = {11'h000, sys_ready_ref, sys_summary_ref, esc_state, ref_record};

  if (HAS_CHAL_RESP) begin : g_chal_resp
    tks_chal_resp u_chal_resp (
        .clk_i            (clk_ref_i),
        .rst_ni           (rst_ref_n),
        .seed_valid_i     (seed_valid),
        .seed_i           (seed),
        .window_start_i   (window_start),
        .window_accepted_i(window_accepted),
        .snapshot_i       (snapshot_live),
        .kick_data_i      (kick_data),
        .kick_class_o     (kick_class),
        .challenge_o      (challenge),
        .sequence_o       (sequence_number),
        .snapshot_o       (snapshot)
    );
  end else begin : g_fixed_kick
    logic unused_chal;

    assign unused_chal = ^{seed_valid, seed, window_start, window_accepted, snapshot_live};
    assign kick_class = (kick_data == FixedKickKey) ? KickValid : KickWrong;
    assign challenge = '0;
    assign sequence_number = '0;
    assign snapshot = '0;
  end

  tks_wdg u_wdg (
      .clk_i            (clk_ref_i),
      .rst_ni           (rst_ref_n),
      .cfg_i            (wdg_cfg),
      .enable_i         (wdg_enable),
      .kick_i           (kick),
      .kick_class_i     (kick_class),
      .kick_refused_o   (kick_refused),
      .window_start_o   (window_start),
      .window_accepted_o(window_accepted),
      .count_o          (wdg_count),
      .early_o          (wdg_early),
      .late_o           (wdg_late),
      .token_wrong_o    (token_wrong),
      .token_repeat_o   (token_repeat),
      .token_order_o    (token_order)
  );

  tks_clk_meter #(
      .DUAL_EDGE(1'b1)
  ) u_sysclk_meter (
      .clk_i        (clk_ref_i),
      .rst_ni       (rst_ref_n),
      .gray_i       (sys_gray),
      .interval_i   (sysclk_cfg.interval),
      .min_count_i  (sysclk_cfg.min_count),
      .max_count_i  (sysclk_cfg.max_count),
      .miss_limit_i (8'd0),
      .range_fault_o(sysclk_range_fault),
      .miss_fault_o (sysclk_miss_fault)
  );

  logic [RefCauseW-1:0] ref_cause_cond;

  always_comb begin
    ref_cause_cond                      = '0;
    ref_cause_cond[RefCauseWdgEarly]    = wdg_early;
    ref_cause_cond[RefCauseWdgLate]     = wdg_late;
    ref_cause_cond[RefCauseTokenWrong]  = token_wrong;
    ref_cause_cond[RefCauseTokenRepeat] = token_repeat;
    ref_cause_cond[RefCauseTokenOrder]  = token_order;
    ref_cause_cond[RefCauseSysclkRange] = sysclk_range_fault;
    ref_cause_cond[RefCauseSysclkMiss]  = sysclk_miss_fault;
    ref_cause_cond[RefCauseCrc]         = ref_crc_fault;
  end

  tks_escalation u_escalation (
      .clk_i         (clk_ref_i),
      .rst_ni        (rst_ref_n),
      .cfg_i         (esc_cfg),
      .prescale_i    (wdg_cfg.prescale),
      .cause_cond_i  (ref_cause_cond),
      .cause_clear_i (ref_cause_clear),
      .sys_fault_i   (sys_summary_ref),
      .sys_ready_i   (sys_ready_ref),
      .ref_locked_i  (ref_locked),
      .ref_crc_good_i(ref_crc_good),
      .bundle_i      (ref_bundle),
      .arm_i         (arm_req),
      .arm_ok_o      (arm_ok),
      .recover_i     (recover_req),
      .recover_ok_o  (recover_ok),
      .state_o       (esc_state),
      .record_o      (ref_record),
      .ref_en_o      (ref_en),
      .rst_req_o     (ref_rst_req),
      .armed_o       (armed_ref),
      .stage_o       (stage_ref),
      .timer_o       (esc_timer)
  );

  // ==========================================================================
  // Output pins
  // ==========================================================================

  for (genvar pin = 0; pin < 2; pin++) begin : g_pins
    tks_safe_and u_brake_and (
        .a_i(brake_sys[pin]),
        .b_i(ref_en),
        .y_o(brake_en_o[pin])
    );

    tks_safe_and u_chain_and (
        .a_i(chain_sys[pin]),
        .b_i(ref_en),
        .y_o(chain_en_o[pin])
    );
  end

  // The reference request is ignored once the reference clock is judged lost,
  // because a stopped clk_ref would otherwise hold it high for good.
  logic ref_rst_req_gated;

  tks_safe_and u_rst_req_and (
      .a_i(ref_rst_req),
      .b_i(ref_req_gate),
      .y_o(ref_rst_req_gated)
  );

  tks_safe_or u_rst_req_or (
      .a_i(ref_rst_req_gated),
      .b_i(backup_req),
      .y_o(sys_rst_req_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT_KNOWN(a_pins_known, clk_sys_i, rst_sys_n, {brake_en_o, chain_en_o, nmi_o})
  `TKS_ASSERT(a_pins_need_armed, clk_sys_i, rst_sys_n, (|brake_sys || |chain_sys) |-> $past
                                                       (armed_sync) && $past(sys_ready))

  // Assertions start once both reset pins have been low for four clk_sys
  // edges and both domains are in reset. Every flop holds a random value until
  // its reset has reached it, and a random reset synchronizer can read as
  // asserted before the synchronous system reset has flushed it.
`ifndef SYNTHESIS
  // verilator lint_off PROCASSINIT
  // verilator lint_off BLKSEQ
  bit          assertions_enabled = 1'b0;
  int unsigned reset_edges = 0;

  initial $assertoff;

  always @(posedge clk_sys_i) begin
    if (!assertions_enabled) begin
      reset_edges = (!rst_sys_ni && !rst_ref_ni) ? reset_edges + 1 : 0;
      if ((reset_edges >= 4) && !rst_sys_n && !rst_ref_n) begin
        assertions_enabled = 1'b1;
        $asserton;
      end
    end
  end
  // verilator lint_on BLKSEQ
  // verilator lint_on PROCASSINIT
`endif
  `TKS_ASSERT(a_pins_drop_on_record, clk_sys_i, rst_sys_n,
              !sys_record_empty |-> !(|brake_sys || |chain_sys))
  `TKS_ASSERT(a_pins_low_pending, clk_sys_i, rst_sys_ni,
              rst_sys_pending |-> !(|brake_en_o || |chain_en_o))

endmodule
