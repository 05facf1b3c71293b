// ============================================================================
// tks_safe_or.sv : kept OR cell for the reset request
// ============================================================================

(* keep_hierarchy = 1 *)
module tks_safe_or (
    input  logic a_i,
    input  logic b_i,
    output logic y_o
);

  (* keep = 1 *) logic y;

  assign y   = a_i | b_i;
  assign y_o = y;

endmodule
