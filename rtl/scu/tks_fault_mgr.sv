// ============================================================================
// tks_fault_mgr.sv : system cause record, output gating and backup reset
// ============================================================================

`include "tks_assert.svh"

module tks_fault_mgr
  import tks_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rst_pin_ni,
    input  logic                        rst_pending_i,
    input  logic                        rst_por_ni,
    input  logic        [SysCauseW-1:0] cause_cond_i,
    input  logic        [SysCauseW-1:0] cause_clear_i,
    input  logic                        armed_i,
    input  logic                        stage_i,
    input  logic        [          1:0] drive_cmd_i,
    input  mon_cfg_t                    mon_cfg_i,
    input  logic                        mon_locked_i,
    input  logic        [          1:0] fb_brake_i,
    input  logic        [          1:0] fb_chain_i,
    input  logic                        nmi_clear_i,
    input  logic                        ref_lost_i,
    output refclk_cfg_t                 refclk_cfg_o,
    output logic        [          1:0] brake_o,
    output logic        [          1:0] chain_o,
    output logic        [SysCauseW-1:0] record_o,
    output logic                        record_empty_o,
    output logic                        summary_o,
    output logic                        nmi_o,
    output logic                        backup_req_o,
    output logic                        ref_req_gate_o
);

  localparam logic [SysCauseW-1:0] CauseMask = SysCauseW'(16'h3FFF);
  localparam int unsigned PinCount = 4;

  typedef enum logic [1:0] {
    BackupIdle  = 2'd0,
    BackupWait  = 2'd1,
    BackupPulse = 2'd2,
    BackupDone  = 2'd3
  } backup_state_e;

  // ==========================================================================
  // Readback check
  // ==========================================================================

  logic [         1:0] brake_q;
  logic [         1:0] chain_q;
  logic [PinCount-1:0] drive_first_q;
  logic [PinCount-1:0] drive_second_q;
  logic [PinCount-1:0] pin_expected;
  logic [PinCount-1:0] pin_expected_last;
  logic                armed_last_q;
  logic [PinCount-1:0] pin_feedback;
  logic [PinCount-1:0] pin_mismatch;
  logic [PinCount-1:0] pin_overdue;
  logic [        15:0] mismatch_cycles_q [PinCount];
  logic                readback_q;

  // Output registers delayed to line up with the readback synchronizer. The
  // armed level is not delayed, because it already passes its own two-flop
  // synchronizer from the reference enable's clock edge, like the pin does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_first_q  <= '0;
      drive_second_q <= '0;
    end else begin
      drive_first_q  <= {chain_q, brake_q};
      drive_second_q <= drive_first_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_por_ni) begin
    if (!rst_por_ni) begin
      armed_last_q <= 1'b0;
    end else begin
      armed_last_q <= armed_i;
    end
  end

  // The reference enable drops the pin at any phase of clk_sys, so a driver
  // delay can push the readback one cycle behind the armed level. Either
  // value of the armed level is accepted in the cycle after it changes.
  assign pin_expected      = drive_second_q & {PinCount{armed_i}};
  assign pin_expected_last = drive_second_q & {PinCount{armed_last_q}};
  assign pin_feedback      = {fb_chain_i, fb_brake_i};
  assign pin_mismatch      = (pin_expected ^ pin_feedback) & (pin_expected_last ^ pin_feedback);

  for (genvar pin = 0; pin < PinCount; pin++) begin : g_readback
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mismatch_cycles_q[pin] <= '0;
      end else if (!pin_mismatch[pin]) begin
        mismatch_cycles_q[pin] <= '0;
      end else if (mismatch_cycles_q[pin] != '1) begin
        mismatch_cycles_q[pin] <= mismatch_cycles_q[pin] + 16'd1;
      end
    end

    assign pin_overdue[pin] = pin_mismatch[pin] && (mismatch_cycles_q[pin] >= mon_cfg_i.settle);
  end

  // The condition is registered and cleared by the internal reset. A system
  // reset clears the output registers at once, and the mismatch this leaves
  // in the two synchronizers can reach this flop no earlier than the edge at
  // which the internal reset has asserted, so it is never recorded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readback_q <= 1'b0;
    end else begin
      readback_q <= |pin_overdue;
    end
  end

  // ==========================================================================
  // Cause record
  // ==========================================================================

  logic [SysCauseW-1:0] record_q;
  logic [SysCauseW-1:0] record_d;
  logic [SysCauseW-1:0] cond;
  logic [SysCauseW-1:0] clear;
  logic                 summary_q;

  always_comb begin
    cond                   = cause_cond_i & CauseMask;
    cond[SysCauseReadback] = readback_q;
  end

  assign clear    = armed_i ? '0 : (cause_clear_i & ~cond);
  assign record_d = (record_q & ~clear) | cond;

  // Summary flop for the reference domain
  always_ff @(posedge clk_i or negedge rst_por_ni) begin
    if (!rst_por_ni) begin
      record_q  <= '0;
      summary_q <= 1'b0;
    end else begin
      record_q  <= record_d;
      summary_q <= record_d != '0;
    end
  end

  assign record_o       = record_q;
  assign record_empty_o = !summary_q;
  assign summary_o      = summary_q;

  // ==========================================================================
  // Output registers
  // ==========================================================================

  // The raw pin clears these flops at once, and its release is not
  // synchronized. Every flop on the pin loads its reset value from the fall
  // of the pin until the internal reset releases, so a short pulse cannot be
  // followed by a reload and the release never meets D different from Q. The
  // internal reset alone asserts too late for a short pulse and leaves the
  // armed and stage levels as they are.
  logic pin_hold;
  logic drive_allowed;

  assign pin_hold      = rst_pending_i || !rst_ni;
  assign drive_allowed = armed_i && (record_d == '0) && !pin_hold;

  // Both outputs of a driver have the same next state. The keep attribute
  // stops synthesis from merging them, which would defeat the readback.
  for (genvar index = 0; index < 2; index++) begin : g_outputs
    logic brake_bit_q;
    logic chain_bit_q;

    (* keep = "true", dont_touch = "true" *)
    always_ff @(posedge clk_i or negedge rst_pin_ni) begin
      if (!rst_pin_ni) begin
        brake_bit_q <= 1'b0;
        chain_bit_q <= 1'b0;
      end else begin
        brake_bit_q <= drive_cmd_i[0] && drive_allowed;
        chain_bit_q <= drive_cmd_i[1] && drive_allowed;
      end
    end

    assign brake_q[index] = brake_bit_q;
    assign chain_q[index] = chain_bit_q;
  end

  assign brake_o = brake_q;
  assign chain_o = chain_q;

  // ==========================================================================
  // NMI
  // ==========================================================================

  // The stage level and its edge detector share the reference reset, so a
  // system reset in stage one does not raise the interrupt again. The
  // detector holds while the interrupt is held at zero, so a rise during a
  // system reset is reported once the reset has ended. Its hold can start
  // between edges and leave it metastable if the stage level changes in that
  // cycle, which is harmless, because it settles long before the hold ends.
  logic stage_last_q;
  logic armed_seen_q;
  logic stage_rise;
  logic armed_fall;
  logic nmi_q;

  always_ff @(posedge clk_i or negedge rst_por_ni) begin
    if (!rst_por_ni) begin
      stage_last_q <= 1'b0;
    end else if (!pin_hold) begin
      stage_last_q <= stage_i;
    end
  end

  // ARMED leads only to STAGE1, so the armed level falls alone only when the
  // reference reset clears it, possibly in the middle of an entry whose stage
  // level has not crossed yet. The last armed value survives that reset, so
  // the fall raises the interrupt too.
  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      armed_seen_q <= 1'b0;
    end else begin
      armed_seen_q <= armed_i && !pin_hold;
    end
  end

  assign stage_rise = stage_i && !stage_last_q;
  assign armed_fall = armed_seen_q && !armed_i;

  always_ff @(posedge clk_i or negedge rst_pin_ni) begin
    if (!rst_pin_ni) begin
      nmi_q <= 1'b0;
    end else if (pin_hold) begin
      nmi_q <= 1'b0;
    end else if (stage_rise || armed_fall) begin
      nmi_q <= 1'b1;
    end else if (nmi_clear_i) begin
      nmi_q <= 1'b0;
    end
  end

  assign nmi_o = nmi_q;

  // ==========================================================================
  // Monitor copies
  // ==========================================================================

  localparam mon_copy_t MonCopyReset = '{
      refclk: '{
          interval: MonCfgReset.refclk_interval,
          min_count: MonCfgReset.refclk_min,
          max_count: MonCfgReset.refclk_max,
          miss_limit: MonCfgReset.refclk_miss
      },
      backup_delay: MonCfgReset.backup_delay,
      backup_pulse: MonCfgReset.backup_pulse
  };

  mon_copy_t mon_live;
  mon_copy_t mon_copy_q;
  logic      sys_up_q;
  logic      mon_hold_q;
  logic      mon_hold_d;

  assign mon_live = '{
          refclk: '{
              interval: mon_cfg_i.refclk_interval,
              min_count: mon_cfg_i.refclk_min,
              max_count: mon_cfg_i.refclk_max,
              miss_limit: mon_cfg_i.refclk_miss
          },
          backup_delay: mon_cfg_i.backup_delay,
          backup_pulse: mon_cfg_i.backup_pulse
      };

  // A system reset returns the registers to their defaults while clk_ref may
  // be stopped, so the copies hold from its first cycle until the MON lock
  // bit is set again. A system reset that is already asserted when the
  // reference reset releases starts no hold, because the copies then hold
  // the same reset values as the registers.
  assign mon_hold_d = (sys_up_q && !rst_ni) || (mon_hold_q && !mon_locked_i);

  always_ff @(posedge clk_i or negedge rst_por_ni) begin
    if (!rst_por_ni) begin
      sys_up_q   <= 1'b0;
      mon_hold_q <= 1'b0;
      mon_copy_q <= MonCopyReset;
    end else begin
      sys_up_q   <= rst_ni;
      mon_hold_q <= mon_hold_d;
      if (!mon_hold_d) begin
        mon_copy_q <= mon_live;
      end
    end
  end

  assign refclk_cfg_o = mon_copy_q.refclk;

  // ==========================================================================
  // Backup reset timer
  // ==========================================================================

  backup_state_e        backup_state_q;
  backup_state_e        backup_state_d;
  logic          [31:0] backup_count_q;
  logic          [31:0] backup_count_d;
  logic          [15:0] backup_pulse_q;
  logic          [15:0] backup_pulse_d;
  logic                 backup_req_q;
  logic                 gate_q;
  logic                 backup_start;

  assign backup_start = ref_lost_i && (armed_i || stage_i);

  // Delay and pulse length are taken at the start, so a later change of the
  // copies does not alter a loss already being timed.
  always_comb begin
    backup_state_d = backup_state_q;
    backup_count_d = backup_count_q;
    backup_pulse_d = backup_pulse_q;
    unique case (backup_state_q)
      BackupIdle: begin
        if (backup_start) begin
          backup_pulse_d = mon_copy_q.backup_pulse;
          if (mon_copy_q.backup_delay != '0) begin
            backup_state_d = BackupWait;
            backup_count_d = mon_copy_q.backup_delay;
          end else if (mon_copy_q.backup_pulse != '0) begin
            backup_state_d = BackupPulse;
            backup_count_d = {16'd0, mon_copy_q.backup_pulse};
          end else begin
            backup_state_d = BackupDone;
          end
        end
      end
      BackupWait: begin
        if (!ref_lost_i) begin
          backup_state_d = BackupIdle;
          backup_count_d = '0;
        end else if (backup_count_q > 32'd1) begin
          backup_count_d = backup_count_q - 32'd1;
        end else if (backup_pulse_q != '0) begin
          backup_state_d = BackupPulse;
          backup_count_d = {16'd0, backup_pulse_q};
        end else begin
          backup_state_d = BackupDone;
          backup_count_d = '0;
        end
      end
      BackupPulse: begin
        if (backup_count_q > 32'd1) begin
          backup_count_d = backup_count_q - 32'd1;
        end else begin
          backup_state_d = BackupDone;
          backup_count_d = '0;
        end
      end
      default: begin
        if (!ref_lost_i) begin
          backup_state_d = BackupIdle;
        end
      end
    endcase
  end

  // The gate is registered so that the pin never sees a glitch of the
  // combinational clock condition.
  always_ff @(posedge clk_i or negedge rst_por_ni) begin
    if (!rst_por_ni) begin
      backup_state_q <= BackupIdle;
      backup_count_q <= '0;
      backup_pulse_q <= '0;
      backup_req_q   <= 1'b0;
      gate_q         <= 1'b1;
    end else begin
      backup_state_q <= backup_state_d;
      backup_count_q <= backup_count_d;
      backup_pulse_q <= backup_pulse_d;
      backup_req_q   <= backup_state_d == BackupPulse;
      gate_q         <= !ref_lost_i;
    end
  end

  assign backup_req_o   = backup_req_q;
  assign ref_req_gate_o = gate_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TKS_ASSERT(a_pins_low_on_record, clk_i, rst_pin_ni,
              (record_q != '0) |-> !(|brake_q) && !(|chain_q))
  `TKS_ASSERT(a_pins_need_armed, clk_i, rst_pin_ni, (|brake_q || |chain_q) |-> $past(armed_i))
  `TKS_ASSERT(a_record_kept_armed, clk_i, rst_por_ni, armed_i |=> (record_q & $past(record_q)
                                                      ) == $past(record_q))
  `TKS_ASSERT(a_cond_latched, clk_i, rst_por_ni, 1'b1 |=> (record_q & $past(cond)) == $past(cond))
  `TKS_ASSERT(a_summary_matches, clk_i, rst_por_ni, summary_q == (record_q != '0))
  `TKS_ASSERT(a_output_pairs_equal, clk_i, rst_pin_ni,
              (brake_q[0] == brake_q[1]) && (chain_q[0] == chain_q[1]))
  `TKS_ASSERT(a_backup_req_in_pulse, clk_i, rst_por_ni,
              backup_req_q == (backup_state_q == BackupPulse))
  `TKS_ASSERT(a_gate_follows_loss, clk_i, rst_por_ni, 1'b1 |=> gate_q == !$past(ref_lost_i))
  `TKS_ASSERT(a_backup_once, clk_i, rst_por_ni,
              (backup_state_q == BackupDone) && ref_lost_i |=> (backup_state_q == BackupDone))
  `TKS_ASSERT(a_backup_cancel, clk_i, rst_por_ni,
              (backup_state_q == BackupWait) && !ref_lost_i |=> (backup_state_q == BackupIdle))
  `TKS_ASSERT(a_backup_pulse_kept, clk_i, rst_por_ni,
              (backup_state_q == BackupPulse) && (backup_count_q > 32'd1) |=> backup_req_q)
  `TKS_ASSERT(a_copy_held, clk_i, rst_por_ni, mon_hold_q && !mon_locked_i |=> $stable(mon_copy_q))
  `TKS_ASSERT(a_copy_hold_from_reset, clk_i, rst_por_ni,
              sys_up_q && !rst_ni |=> mon_hold_q && $stable(mon_copy_q))
  `TKS_ASSERT(a_copy_follows, clk_i, rst_por_ni, !mon_hold_d |=> mon_copy_q == $past(mon_live))
  `TKS_ASSERT(a_copy_hold_ends, clk_i, rst_por_ni,
              mon_hold_q && mon_locked_i && rst_ni |=> !mon_hold_q)
  `TKS_ASSERT(a_readback_quiet_in_reset, clk_i, rst_por_ni, !rst_ni |-> !readback_q)
  `TKS_ASSERT(a_nmi_on_armed_fall, clk_i, rst_pin_ni, armed_seen_q && !armed_i |=> nmi_q)
  `TKS_ASSERT_KNOWN(a_pins_known, clk_i, rst_pin_ni, {brake_q, chain_q, nmi_q})

  `TKS_ASSERT(a_pin_flops_held, clk_i, rst_pin_ni,
              pin_hold |-> !(|brake_q) && !(|chain_q) && !nmi_q && !armed_seen_q)

endmodule
