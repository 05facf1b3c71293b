# =============================================================================
# timing.tcl : tks_foc checks before the static timing of synthesis
# =============================================================================

# The hardware trip reaches the gate pins through the cut flop and the AND
# cells, so it shows among the port-to-port paths
source [file join [file dirname [info script]] .. .. scripts port_paths.tcl]
