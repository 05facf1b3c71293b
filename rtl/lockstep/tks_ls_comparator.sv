// ============================================================================
// tks_ls_comparator.sv : one comparator of a compared group
// ============================================================================

`include "tks_assert.svh"

// The two comparators of a group must stay separate cells, so the hierarchy
// is kept through flattening and the difference vector is kept as a net.
(* keep_hierarchy *)
module tks_ls_comparator #(
    parameter  int unsigned PAYLOAD_W = 32,
    parameter  bit          HAS_VALID = 1'b1,
    parameter  bit          INVERT    = 1'b0,
    localparam int unsigned DiffW     = PAYLOAD_W + (HAS_VALID ? 1 : 0)
) (
    input  logic [DiffW-1:0] lead_i,
    input  logic [DiffW-1:0] trail_i,
    input  logic             force_i,
    input  logic [DiffW-1:0] force_bit_i,
    output logic             differ_o
);

  `TKS_STATIC_ASSERT(g_payload_width, PAYLOAD_W >= 1, "PAYLOAD_W must be at least 1")

  // ==========================================================================
  // Operands
  // ==========================================================================

  logic [DiffW-1:0] valid_mask;
  logic [DiffW-1:0] lead_operand;
  logic [DiffW-1:0] trail_operand;

  assign valid_mask = HAS_VALID ? {1'b1, {(DiffW - 1) {1'b0}}} : '0;

  // A self-test cycle compares the trail value, valid set, against a copy of
  // itself with one bit flipped, so the only difference is the forced one.
  always_comb begin
    if (force_i) begin
      lead_operand  = trail_i | valid_mask;
      trail_operand = lead_operand ^ force_bit_i;
    end else begin
      lead_operand  = lead_i;
      trail_operand = trail_i;
    end
  end

  // ==========================================================================
  // Difference vector
  // ==========================================================================

  (* keep *)
  logic [DiffW-1:0] diff  /*verilator forceable*/;

  if (INVERT) begin : g_inverted
    logic [DiffW-1:0] lead_inverted;
    logic [DiffW-1:0] trail_inverted;

    assign lead_inverted  = ~lead_operand;
    assign trail_inverted = ~trail_operand;
    assign diff           = lead_inverted ^ trail_inverted;

    if (HAS_VALID) begin : g_valid
      logic payload_active;

      assign payload_active = ~(lead_inverted[DiffW-1] & trail_inverted[DiffW-1]);
      assign differ_o = diff[DiffW-1] | (payload_active & (|diff[DiffW-2:0]));
    end else begin : g_always
      assign differ_o = |diff;
    end
  end else begin : g_direct
    assign diff = lead_operand ^ trail_operand;

    if (HAS_VALID) begin : g_valid
      logic payload_active;

      assign payload_active = lead_operand[DiffW-1] | trail_operand[DiffW-1];
      assign differ_o = diff[DiffW-1] | (payload_active & (|diff[DiffW-2:0]));
    end else begin : g_always
      assign differ_o = |diff;
    end
  end

endmodule
