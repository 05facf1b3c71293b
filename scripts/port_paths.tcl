# =============================================================================
# port_paths.tcl : worst setup slack of every port-to-port pair
# =============================================================================

# -----------------------------------------------------------------------------
# Paths through the block
# -----------------------------------------------------------------------------

# Each port-to-port pair is listed with its worst setup slack at WC, so that
# a new path through the block shows in the summary
set pairs [dict create]
foreach input [all_inputs -no_clocks] {
  set ends [find_timing_paths -path_delay max -scenes WC -from $input -to [all_outputs] \
              -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach path_end $ends {
    set from [regsub {\[\d+\]$} [get_full_name $input] ""]
    set to [regsub {\[\d+\]$} [get_full_name [get_property $path_end endpoint]] ""]
    set slack [get_property $path_end slack]
    if {![dict exists $pairs $from $to] || [dict get $pairs $from $to] > $slack} {
      dict set pairs $from $to $slack
    }
  }
}
dict for {from ends} $pairs {
  dict for {to slack} $ends {
    utl::metric_float "tks__port_path__slack__from:${from}__to:$to" $slack
  }
}
utl::metric_integer "tks__port_path__count" [llength [dict keys $pairs]]
