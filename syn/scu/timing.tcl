# =============================================================================
# timing.tcl : tks_scu checks before the static timing of synthesis
# =============================================================================

# -----------------------------------------------------------------------------
# Reset synchronizers
# -----------------------------------------------------------------------------

# The paths leaving the reset synchronizers are left to the placed design,
# where the resets are buffered
set reset_flops [get_cells {*u_rst_sys?stage_q?1?* *u_rst_por_sys?stage_q?1?*
                            *u_rst_ref?stage_q?1?* *u_ref_up_sys?stage_q?1?*}]
if {[llength $reset_flops] != 4} {
  error "expected 4 reset synchronizer outputs, found [llength $reset_flops]"
}
set_false_path -from $reset_flops

# Data pins fed by a reset synchronizer lose their only path with it, so they
# are accepted as unconstrained and listed
set reset_pins [get_pins -of_objects $reset_flops -filter "direction == output"]
foreach pin [get_fanout -from $reset_pins -endpoints_only -flat] {
  set name [get_full_name $pin]
  if {![regexp {/(RESETN|SETN)$} $name]} {
    lappend tks_accepted $name
  }
}

# -----------------------------------------------------------------------------
# Kept wrappers
# -----------------------------------------------------------------------------

set wrappers {
  u_rst_sys u_rst_por_sys u_rst_ref u_ref_up_sys
  u_sync_pins u_sync_to_ref u_sync_to_sys
  u_bridge?u_sync_ack u_bridge?u_sync_req
  u_refclk_meter?u_sync_rise u_sysclk_meter?u_sync_rise
  u_sysclk_meter?g_dual_edge?u_sync_fall
  g_pins?0??u_brake_and g_pins?0??u_chain_and
  g_pins?1??u_brake_and g_pins?1??u_chain_and
  u_rst_req_and u_rst_req_or
}
foreach wrapper $wrappers {
  set flops 0
  set gates 0
  foreach cell [get_cells -quiet ${wrapper}?*] {
    set master [get_property $cell ref_name]
    if {[string match DFF* $master]} {
      incr flops
    } elseif {[regexp {^(AND|OR)2x} $master]} {
      incr gates
    }
  }
  utl::metric_integer "tks__wrapper__flops__name:$wrapper" $flops
  utl::metric_integer "tks__wrapper__gates__name:$wrapper" $gates
}

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------

# Every path between the clocks must carry a max delay
foreach {from to} {clk_sys clk_ref clk_ref clk_sys} {
  set ends [find_timing_paths -path_delay max -scenes WC -from [get_clocks $from] \
              -to [get_clocks $to] -group_path_count 100000 -endpoint_path_count 1]
  set unlisted 0
  foreach path_end $ends {
    if {![$path_end is_path_delay]} {
      set name "tks__crossing__unlisted__from:${from}__to:${to}__index:$unlisted"
      utl::metric "${name}__start" [get_full_name [get_property $path_end startpoint]]
      utl::metric "${name}__end" [get_full_name [get_property $path_end endpoint]]
      incr unlisted
    }
  }
  utl::metric_integer "tks__crossing__endpoints__from:${from}__to:$to" [llength $ends]
  utl::metric_integer "tks__crossing__unlisted_count__from:${from}__to:$to" $unlisted
}
