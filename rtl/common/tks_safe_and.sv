// ============================================================================
// tks_safe_and.sv : kept AND cell for the output pins
// ============================================================================

// Synthesis must keep this gate as one cell so that a falling input always
// gives a falling output and its inputs never merge into shared logic.
(* keep_hierarchy = 1 *)
module tks_safe_and (
    input  logic a_i,
    input  logic b_i,
    output logic y_o
);

  (* keep = 1 *) logic y;

  assign y   = a_i & b_i;
  assign y_o = y;

endmodule
