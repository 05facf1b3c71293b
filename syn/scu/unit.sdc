# =============================================================================
# unit.sdc : clock and port delays of a unit laid out alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

# Every unit runs on clk_sys alone, at the period of the top. The flow takes
# the delay target of technology mapping from clk_period.
set clk_period 3000
set sys_period $clk_period

create_clock -name clk_sys -period $sys_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# Every port is referenced to clk_sys. The maximum delay is 30 % of the
# period on both sides, so a path through a unit from port to port keeps 40 %
# of the period, enough for the comparisons that some units place between a
# configuration input and a fault output. The minimum is 5 %, as at the top.
# The paths between units are timed again in the top run against the timing
# models of the units.
set unit_in_max  [expr {$sys_period * 0.30}]
set unit_in_min  [expr {$sys_period * 0.05}]
set unit_out_max [expr {$sys_period * 0.30}]
set unit_out_min [expr {$sys_period * 0.05}]

set unit_inputs  [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay  -max $unit_in_max  -clock clk_sys $unit_inputs
set_input_delay  -min $unit_in_min  -clock clk_sys $unit_inputs
set_output_delay -max $unit_out_max -clock clk_sys $unit_outputs
set_output_delay -min $unit_out_min -clock clk_sys $unit_outputs
