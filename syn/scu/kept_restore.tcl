# =============================================================================
# kept_restore.tcl : set dont_touch again on the kept cells
# =============================================================================

set block [ord::get_db_block]
foreach name $::tks_kept {
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    error "kept_restore: kept cell $name is gone"
  }
  $inst setDoNotTouch 1
}
puts "kept_restore: dont_touch set again on [llength $::tks_kept] cells"
