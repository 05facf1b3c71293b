`verilator_config
// ============================================================================
// lint.vlt : Verilator lint waivers of tks_foc, each with its reason
// ============================================================================

// Assertions are disabled by the reset, so the reset net feeds both the
// asynchronous resets and the assertions' disable condition.
lint_off -rule SYNCASYNCNET

// The cut synchronizer asserts with its input and has no pending window, so
// its pending output is left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/foc/tks_foc_trip.sv" -match "*'pending_o'"
