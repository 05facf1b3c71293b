# =============================================================================
# connect_kept.tcl : supply pins of cells kept with dont_touch
# =============================================================================

source [file join [file dirname [info script]] kept_lift.tcl]
global_connect
source [file join [file dirname [info script]] kept_restore.tcl]
