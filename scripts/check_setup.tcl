# =============================================================================
# check_setup.tcl : constraint check and clock periods as metrics
# =============================================================================

# Every line of check_setup is an issue, except the count of unconstrained
# endpoints and the endpoints listed in accepted, each of which is still
# reported on a line of its own
proc tks_check_setup {accepted} {
  utl::redirectStringBegin
  check_setup -verbose
  set text [utl::redirectStringEnd]
  set issues 0
  set kept 0
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [regexp {^Warning: There (is|are) \d+ unconstrained endpoints?\.$} $line]} {
      continue
    }
    if {$line in $accepted} {
      utl::metric "tks__check_setup__accepted__index:$kept" $line
      incr kept
    } else {
      utl::metric "tks__check_setup__issue__index:$issues" $line
      incr issues
    }
  }
  utl::metric_integer "tks__check_setup__issue_count" $issues
  utl::metric_integer "tks__check_setup__accepted_count" $kept
  return $text
}

# Period of every clock, held against the specified clocks by flow_report.py
proc tks_clock_periods {} {
  foreach clock [all_clocks] {
    utl::metric_float "tks__clock__period__clock:[get_name $clock]" [get_property $clock period]
  }
}

# Worst slack per clock, check and corner, and over every constrained path as
# clock "any", so that a path captured by no clock (a max delay between ports)
# counts as well
proc tks_worst_slack {corners} {
  set clocks {}
  foreach clock [all_clocks] {
    lappend clocks [get_name $clock]
  }
  foreach clock [concat $clocks any] {
    set to {}
    if {$clock ne "any"} {
      set to [list -to [get_clocks $clock]]
    }
    foreach corner $corners {
      foreach {check delay} {setup max hold min} {
        set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
                    {*}$to -group_path_count 1 -endpoint_path_count 1]
        set name "tks__timing__${check}__ws__corner:${corner}__clock:$clock"
        if {[llength $ends] == 0} {
          utl::metric $name none
        } else {
          utl::metric_float $name [get_property [lindex $ends 0] slack]
        }
      }
    }
  }
}

# Every data input and every output must carry a minimum and a maximum delay
# against each clock it refers to, for both transitions, with the minimum
# below the maximum. The delays are read back from the SDC that the timing
# engine writes, because it has no query for them.
proc tks_port_delays {file} {
  write_sdc -no_timestamp $file
  set channel [open $file r]
  set text [read $channel]
  close $channel

  # Values per port, then per clock edge, then per transition and bound
  set delays [dict create]
  set pattern {^set_(input|output)_delay (\S+) (.*)\[get_ports \{([^\}]+)\}\]$}
  foreach line [split $text "\n"] {
    if {![regexp $pattern $line -> kind value options port]} {
      continue
    }
    set clock ""
    regexp {\-clock \[get_clocks \{([^\}]+)\}\]} $options -> clock
    set edge rise
    if {[regexp {(^|\s)-clock_fall(\s|$)} $options]} {
      set edge fall
    }
    set transitions {rise fall}
    if {[regexp {(^|\s)-rise(\s|$)} $options]} {
      set transitions rise
    } elseif {[regexp {(^|\s)-fall(\s|$)} $options]} {
      set transitions fall
    }
    set bounds {min max}
    if {[regexp {(^|\s)-min(\s|$)} $options]} {
      set bounds min
    } elseif {[regexp {(^|\s)-max(\s|$)} $options]} {
      set bounds max
    }
    foreach transition $transitions {
      foreach bound $bounds {
        dict lappend delays "$kind $port" [list $clock $edge $transition $bound] $value
      }
    }
  }

  set issues 0
  set ports 0
  foreach {kind list} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $list {
      set name [get_full_name $port]
      incr ports
      set problem "has no delay"
      if {[dict exists $delays "$kind $name"]} {
        set found [dict get $delays "$kind $name"]
        set problem ""
        set references {}
        foreach key [dict keys $found] {
          lappend references [lrange $key 0 1]
        }
        foreach reference [lsort -unique $references] {
          lassign $reference clock edge
          set against "the $edge of [expr {$clock eq {} ? {no clock} : $clock}]"
          foreach transition {rise fall} {
            set min [concat $reference $transition min]
            set max [concat $reference $transition max]
            if {![dict exists $found $min] || ![dict exists $found $max]} {
              set problem "lacks a minimum or maximum $transition delay against $against"
            } elseif {[tcl::mathfunc::max {*}[dict get $found $min]] >=
                      [tcl::mathfunc::min {*}[dict get $found $max]]} {
              set problem "has no minimum $transition delay below its maximum against $against"
            }
          }
        }
      }
      if {$problem ne ""} {
        utl::metric "tks__port_delay__issue__index:$issues" "$kind $name $problem"
        incr issues
      }
    }
  }
  utl::metric_integer "tks__port_delay__ports" $ports
  utl::metric_integer "tks__port_delay__issue_count" $issues
}
