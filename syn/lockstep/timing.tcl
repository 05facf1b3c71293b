# =============================================================================
# timing.tcl : tks_lockstep checks before the static timing of synthesis
# =============================================================================

# Paths through the block show among the port-to-port pairs
source [file join [file dirname [info script]] .. .. scripts port_paths.tcl]
