`verilator_config
// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

// Assertions are disabled by the reset of their domain, so every reset net
// feeds both an asynchronous reset and the assertion's disable condition.
lint_off -rule SYNCASYNCNET

// The package names every register offset for reference, while the register
// files decode the covered configuration words as indexed blocks.
lint_off -rule UNUSEDPARAM -file "*rtl/scu/tks_pkg.sv"

// The reset synchronizers with asynchronous assertion have no pending window,
// so their pending outputs are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/scu/tks_scu.sv" -match "*'pending_o'"
