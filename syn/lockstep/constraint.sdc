# =============================================================================
# constraint.sdc : clock and port delays of tks_lockstep
# =============================================================================

current_design tks_lockstep

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

# The flow takes the delay target of technology mapping from clk_period
set clk_period 3000

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Registered ports, rst_ni among them, get 40 % of the period outside the
# block. Ports on a path through the block get 30 % on each side, so the
# logic between them keeps 40 % of the period. The fetch request from the
# lead core to the system, the system fetch ready back to it and the system
# responses to the lead core pass one gating level. The netlist also has
# port-to-port paths from the system data response valid to the next data
# request, from irq_i and aux_i to the lead core and from the APB select and
# enable to pslverr_o, and those ports get the same budget.
set port_max    [expr {$clk_period * 0.40}]
set through_max [expr {$clk_period * 0.30}]
set port_min    [expr {$clk_period * 0.05}]

set through_inputs  [get_ports {lead_fetch_req_valid_i lead_fetch_req_addr_i*
                                sys_fetch_req_ready_i
                                sys_fetch_rsp_valid_i sys_fetch_rsp_data_i* sys_fetch_rsp_error_i
                                sys_data_rsp_valid_i sys_data_rsp_rdata_i* sys_data_rsp_error_i
                                irq_i* aux_i* psel_i penable_i}]
set through_outputs [get_ports {sys_fetch_req_valid_o sys_fetch_req_addr_o*
                                lead_fetch_req_ready_o
                                lead_fetch_rsp_valid_o lead_fetch_rsp_data_o* lead_fetch_rsp_error_o
                                lead_data_rsp_valid_o lead_data_rsp_rdata_o* lead_data_rsp_error_o
                                sys_data_req_valid_o sys_data_req_addr_o* sys_data_req_write_o
                                sys_data_req_be_o* sys_data_req_wdata_o*
                                lead_irq_o* lead_aux_in_o* pslverr_o}]

set_input_delay  -max $port_max    -clock clk_i [all_inputs -no_clocks]
set_input_delay  -max $through_max -clock clk_i $through_inputs
set_input_delay  -min $port_min    -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $port_max    -clock clk_i [all_outputs]
set_output_delay -max $through_max -clock clk_i $through_outputs
set_output_delay -min $port_min    -clock clk_i [all_outputs]
