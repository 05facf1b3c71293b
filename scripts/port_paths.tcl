# =============================================================================
# port_paths.tcl : worst slack of every port-to-port pair
# =============================================================================

# -----------------------------------------------------------------------------
# Paths through the block
# -----------------------------------------------------------------------------

# Worst slack of each pair of port names, with the bits of a bus merged
proc tks_port_pairs {delay corner} {
  set pairs [dict create]
  foreach input [all_inputs -no_clocks] {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -from $input \
                -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1 \
                -unique_paths_to_endpoint]
    foreach path_end $ends {
      set from [regsub {\[\d+\]$} [get_full_name $input] ""]
      set to [regsub {\[\d+\]$} [get_full_name [get_property $path_end endpoint]] ""]
      set slack [get_property $path_end slack]
      if {![dict exists $pairs $from $to] || [dict get $pairs $from $to] > $slack} {
        dict set pairs $from $to $slack
      }
    }
  }
  return $pairs
}

# -----------------------------------------------------------------------------
# Metrics
# -----------------------------------------------------------------------------

# The layout sets tks_port_path_corners before it sources this file and gets
# both checks at each of those corners. Synthesis lists the setup slack at WC
# alone, so that a new path through the block shows in the summary.
if {[info exists ::tks_port_path_corners]} {
  foreach corner $::tks_port_path_corners {
    foreach {check delay} {setup max hold min} {
      dict for {from ends} [tks_port_pairs $delay $corner] {
        dict for {to slack} $ends {
          utl::metric_float \
            "tks__port_path__${check}__corner:${corner}__from:${from}__to:$to" $slack
        }
      }
    }
  }
} else {
  set pairs [tks_port_pairs max WC]
  dict for {from ends} $pairs {
    dict for {to slack} $ends {
      utl::metric_float "tks__port_path__slack__from:${from}__to:$to" $slack
    }
  }
  utl::metric_integer "tks__port_path__count" [llength [dict keys $pairs]]
}
