# =============================================================================
# constraint.sdc : clock, port delays and trip path of tks_foc
# =============================================================================

current_design tks_foc

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

# The flow takes the delay target of technology mapping from clk_period
set clk_period 3000

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Registered ports get 40 % of the period outside the block. The APB read
# data and error are decoded from the address and controls in the same
# cycle, so those ports get 30 % on each side.
set port_max    [expr {$clk_period * 0.40}]
set through_max [expr {$clk_period * 0.30}]
set port_min    [expr {$clk_period * 0.05}]

set through_inputs  [get_ports {paddr_i* psel_i penable_i pwrite_i pstrb_i* trip_ni}]
set through_outputs [get_ports {prdata_o* pslverr_o}]
set gate_outputs    [get_ports {pwm_high_o* pwm_low_o*}]

set_input_delay  -max $port_max    -clock clk_i [all_inputs -no_clocks]
set_input_delay  -max $through_max -clock clk_i $through_inputs
set_input_delay  -min $port_min    -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $port_max    -clock clk_i [all_outputs]
set_output_delay -max $through_max -clock clk_i $through_outputs
set_output_delay -min $port_min    -clock clk_i [all_outputs]

# -----------------------------------------------------------------------------
# Hardware trip
# -----------------------------------------------------------------------------

# trip_ni is asynchronous. Its synchronizer and the recovery of the cut
# flop's asynchronous clear are not timed, because the cut flop holds its
# value when the clear releases. The cut itself runs from the pin through the
# clear input of the cut flop and the AND cell to every gate pin. The static
# timing engine follows paths through clear pins only when told to, and that
# path gets one period with the port budgets above.
set sta_preset_clear_arcs_enabled 1
set_false_path -from [get_ports trip_ni] -to [all_registers]

# With the clear arcs followed, rst_ni would also start paths through every
# cleared flop. The reset is asserted without a clock and released
# synchronously, so only its recovery and removal checks are kept.
set_false_path -from [get_ports rst_ni] -to [all_outputs]
set_false_path -from [get_ports rst_ni] -to [all_registers -data_pins]
set_max_delay $clk_period -from [get_ports trip_ni] -to $gate_outputs
