`verilator_config
// ============================================================================
// lint.vlt : Verilator lint waivers of tks_foc, each with its reason
// ============================================================================

// Assertions are disabled by the reset, so the reset net feeds both the
// asynchronous resets and the assertions' disable condition.
lint_off -rule SYNCASYNCNET
