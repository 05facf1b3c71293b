# =============================================================================
# reset_pin.tcl : rst_sys_ni fall and rise paths of the system reset
# =============================================================================

# The fall of rst_sys_ni clears the flops on the raw pin at once, and reaches
# their D pins only through the set arc of the reset request flop. The D pins
# must hold the reset values before a pulse of the minimum low time ends, or a
# clock edge after the release reloads the old value. Timing follows a set arc
# only with preset and clear arcs enabled, so the path is measured here alone,
# after every other check of the run, and the exceptions of the pin are
# replaced for it.
set min_low_time 1000

# -----------------------------------------------------------------------------
# Flops on the raw pin
# -----------------------------------------------------------------------------

set held {}
foreach pin [get_fanout -from [get_ports rst_sys_ni] -endpoints_only -flat] {
  set name [get_full_name $pin]
  if {[regexp {^(.*u_fault_mgr.*)/RESETN$} $name -> cell]} {
    lappend held [get_cells $cell]
  }
}
if {[llength $held] != 6} {
  error "reset_pin.tcl: expected 6 flops cleared by rst_sys_ni, found [llength $held]"
}
set held_d [get_pins -of_objects $held -filter "direction == input && name == D"]

# -----------------------------------------------------------------------------
# Fall to the D pins, worst slack per corner
# -----------------------------------------------------------------------------

set sta_preset_clear_arcs_enabled 1
unset_path_exceptions -from [get_ports rst_sys_ni]
set_input_delay 0 -clock clk_sys [get_ports rst_sys_ni]
set_max_delay $min_low_time -ignore_clock_latency -from [get_ports rst_sys_ni] -to $held_d

utl::metric_integer "tks__reset_pin__flops" [llength $held]
foreach corner {WC BC} {
  set ends [find_timing_paths -path_delay max -scenes $corner -fall_from [get_ports rst_sys_ni] \
              -to $held_d -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    error "reset_pin.tcl: no path from the fall of rst_sys_ni to the held D pins at $corner"
  }
  utl::metric_float "tks__reset_pin__slack__corner:$corner" [get_property [lindex $ends 0] slack]
  report_checks -path_delay max -scenes $corner -fall_from [get_ports rst_sys_ni] -to $held_d \
    -digits 1 > ${tks_report_prefix}reset_pin_$corner.rpt
}

# -----------------------------------------------------------------------------
# Rise at the request flop before the first stage
# -----------------------------------------------------------------------------

# The request flop can be released with D different from Q only while both
# synchronizer stages are low, and a first stage that loads the rise at an
# edge must find the request already released. The rise must therefore reach
# the request flop's set pin no later than the first stage's D pin.
set sta_recovery_removal_checks_enabled 1
set request_set [get_pins -hierarchical *u_rst_sys*request_q*/SETN]
set first_stage [get_pins -hierarchical {*u_rst_sys*stage_q*0*/D}]
if {[llength $request_set] != 1 || [llength $first_stage] != 1} {
  error "reset_pin.tcl: request set pin or first stage D pin of u_rst_sys not found"
}
set_max_delay $min_low_time -ignore_clock_latency -from [get_ports rst_sys_ni] -to $request_set
set_min_delay 0 -ignore_clock_latency -from [get_ports rst_sys_ni] -to $first_stage

proc rise_arrival {pin delay corner} {
  set ends [find_timing_paths -path_delay $delay -scenes $corner \
              -rise_from [get_ports rst_sys_ni] -to $pin]
  if {[llength $ends] == 0} {
    error "reset_pin.tcl: no $delay path from the rise of rst_sys_ni to [get_full_name $pin]"
  }
  return [get_property [lindex [get_property [lindex $ends 0] points] end] arrival]
}

foreach corner {WC BC} {
  set skew [expr {[rise_arrival $request_set max $corner] - [rise_arrival $first_stage min $corner]}]
  utl::metric_float "tks__reset_pin__rise_skew__corner:$corner" $skew
}
