# =============================================================================
# kept_lift.tcl : lift dont_touch from kept cells for one step
# =============================================================================

# Clock tree synthesis reconnects the clock pin of every flop and aborts on a
# dont_touch cell, and the global connection skips one. The mark is lifted for
# the step and set again by kept_restore.tcl.
set ::tks_kept {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[$inst isDoNotTouch]} {
    lappend ::tks_kept [$inst getName]
    $inst setDoNotTouch 0
  }
}
puts "kept_lift: dont_touch lifted from [llength $::tks_kept] cells"
