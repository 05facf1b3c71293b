# =============================================================================
# constraint.sdc : clocks, crossings and port delays of tks_scu
# =============================================================================

current_design tks_scu

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

# The flow takes the delay target of technology mapping from the first
# clk_period setting or clock period option in this file, so clk_period
# comes first and no comment may quote the option
set clk_period 3000
set sys_period $clk_period
set ref_period 40000

create_clock -name clk_sys -period $sys_period [get_ports clk_sys_i]
create_clock -name clk_ref -period $ref_period [get_ports clk_ref_i]

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------

# The clocks come from separate oscillators, but no clock group is declared,
# because it would override the max delays below. Any other path between the
# domains is timed at the closest edge pair (1 ns apart) and make synth fails
# on it, which is the intent for a crossing outside the wrappers. Hold is
# never checked between the domains.
set_false_path -hold -from [get_clocks clk_sys] -to [get_clocks clk_ref]
set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_sys]

# Capturing flops, matched with ? so that flat and hierarchical netlists both
# work
set sync_to_ref     [get_cells -quiet *u_sync_to_ref?meta_q*]
set sync_req        [get_cells -quiet *u_bridge?u_sync_req?meta_q*]
set req_payload     [get_cells -quiet *u_bridge?ref_req_*]
set sysclk_gray     [get_cells -quiet {*u_sysclk_meter?u_sync_rise?meta_q*
                                       *u_sysclk_meter?g_dual_edge?u_sync_fall?meta_q*}]
set sync_to_sys     [get_cells -quiet *u_sync_to_sys?meta_q*]
set sync_ack        [get_cells -quiet *u_bridge?u_sync_ack?meta_q*]
set rsp_payload     [get_cells -quiet *u_bridge?sys_rsp_*]
set refclk_gray     [get_cells -quiet *u_refclk_meter?u_sync_rise?meta_q*]
set ref_up_sync     [get_cells -quiet *u_ref_up_sys?stage_q*]

# An empty list would widen its max delay to every path between the clocks
foreach name {sync_to_ref sync_req req_payload sysclk_gray
              sync_to_sys sync_ack rsp_payload refclk_gray ref_up_sync} {
  if {[llength [set $name]] == 0} {
    error "constraint.sdc: no capturing flops found for $name"
  }
}

# Level synchronizers (fault summary and system ready into the reference
# domain, armed and stage levels back). One system period keeps the added
# latency inside the trip budget and the first stage a full period to settle.
set_max_delay $sys_period -from [get_clocks clk_sys] -to $sync_to_ref
set_max_delay $sys_period -from [get_clocks clk_ref] -to $sync_to_sys

# Bridge toggles. Bounded like their payloads so that the payload can never
# arrive later than the toggle by more than one system period.
set_max_delay $sys_period -from [get_clocks clk_sys] -to $sync_req
set_max_delay $sys_period -from [get_clocks clk_ref] -to $sync_ack

# Bridge payloads. The response copy is read one system cycle after the
# acknowledge toggle can first be captured, so it must settle within one
# system period. The request copy has a whole reference period of margin and
# gets the same bound.
set_max_delay $sys_period -from [get_clocks clk_sys] -to $req_payload
set_max_delay $sys_period -from [get_clocks clk_ref] -to $rsp_payload

# Gray counters of the clock meters. The bits must arrive within one period
# of the counting clock so that a sample is never more than one count off.
# The reference counter gets the tighter system bound as well.
set_max_delay $sys_period -from [get_clocks clk_sys] -to $sysclk_gray
set_max_delay $sys_period -from [get_clocks clk_ref] -to $refclk_gray

# Reference reset status. The reference domain reset clears this synchronizer
# asynchronously and its release is retimed by both stages, so only the
# assertion delay is bounded.
set_max_delay $sys_period -from [get_clocks clk_ref] -to $ref_up_sync

# -----------------------------------------------------------------------------
# System domain ports
# -----------------------------------------------------------------------------

set sys_in_max  [expr {$sys_period * 0.40}]
set sys_in_min  [expr {$sys_period * 0.05}]
set sys_out_max [expr {$sys_period * 0.40}]
set sys_out_min [expr {$sys_period * 0.05}]
set ref_out_max [expr {$ref_period * 0.40}]
set ref_out_min [expr {$ref_period * 0.05}]

set sys_inputs  [get_ports {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*
                            enc0_valid_i enc0_sin_i* enc0_cos_i*
                            enc1_valid_i enc1_sin_i* enc1_cos_i*}]
set sys_outputs [get_ports {pready_o prdata_o* pslverr_o enc0_ready_o enc1_ready_o nmi_o}]

set_input_delay  -max $sys_in_max  -clock clk_sys $sys_inputs
set_input_delay  -min $sys_in_min  -clock clk_sys $sys_inputs
set_output_delay -max $sys_out_max -clock clk_sys $sys_outputs
set_output_delay -min $sys_out_min -clock clk_sys $sys_outputs

# -----------------------------------------------------------------------------
# Asynchronous pins
# -----------------------------------------------------------------------------

# These enter two-flop synchronizers. They are referenced to clk_sys only to
# bound the path to the first stage.
set async_inputs [get_ports {door_open_i brake_fb_i* chain_fb_i*}]

set_input_delay -max $sys_in_max -clock clk_sys $async_inputs
set_input_delay -min $sys_in_min -clock clk_sys $async_inputs

# The system reset sets the request flop and feeds the first stage of the
# system reset synchronizer, and it clears the driver, armed and NMI flops of
# the fault manager. The request flop can meet D different from Q at its
# release only while both synchronizer stages are low, which masks it for a
# cycle if the rise reaches its set pin no later than the first stage's D
# pin, and the cleared flops load their reset values until the internal reset
# has ended, so no clock edge constrains this pin. Its fall must instead reach
# the D pins of the cleared flops, through the request flop's set arc, within
# the minimum low time of 1 ns. syn/scu/reset_pin.tcl times both after the
# other checks. The input delay is kept only because check_setup asks for one
# on every input.
set_input_delay -max $sys_in_max -clock clk_sys [get_ports rst_sys_ni]
set_input_delay -min $sys_in_min -clock clk_sys [get_ports rst_sys_ni]
set_false_path -from [get_ports rst_sys_ni]

# The power-on reset reaches only the clear pins of reset synchronizers in
# both domains. Assertion is asynchronous by design and both stages retime the
# release, so nothing from this pin is timed.
set_input_delay -max $sys_in_max -clock clk_sys [get_ports rst_ref_ni]
set_input_delay -min $sys_in_min -clock clk_sys [get_ports rst_ref_ni]
set_false_path -from [get_ports rst_ref_ni]

# -----------------------------------------------------------------------------
# Driver pins
# -----------------------------------------------------------------------------

# Each driver pin is the kept AND (or OR) of a register in each domain, so it
# is constrained against both clocks. A register is only checked against the
# delay of its own clock.
set pin_outputs [get_ports {brake_en_o* chain_en_o* sys_rst_req_o}]

set_output_delay -max $sys_out_max -clock clk_sys $pin_outputs
set_output_delay -min $sys_out_min -clock clk_sys $pin_outputs
set_output_delay -max $ref_out_max -clock clk_ref -add_delay $pin_outputs
set_output_delay -min $ref_out_min -clock clk_ref -add_delay $pin_outputs

set_false_path -from [get_clocks clk_sys] -through $pin_outputs -to [get_clocks clk_ref]
set_false_path -from [get_clocks clk_ref] -through $pin_outputs -to [get_clocks clk_sys]
