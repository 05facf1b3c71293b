# =============================================================================
# driver_flops.tcl : the four driver output flops stay separate cells
# =============================================================================

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

set system_flops {}
foreach cell [all_registers -clock clk_sys -cells] {
  lappend system_flops [get_full_name $cell]
}

# One system flop behind each pin, none shared
set taken {}
foreach port {brake_en_o[0] brake_en_o[1] chain_en_o[0] chain_en_o[1]} {
  set drivers {}
  foreach cell [get_fanin -to [get_ports $port] -startpoints_only -only_cells] {
    set name [get_full_name $cell]
    if {[lsearch -exact $system_flops $name] >= 0} {
      lappend drivers $name
    }
  }
  puts [format "driver\t%s\t%s" $port [join $drivers " "]]
  if {[llength $drivers] != 1} {
    error "$port is driven by [llength $drivers] clk_sys flops, expected 1"
  }
  if {[lsearch -exact $taken $drivers] >= 0} {
    error "$port shares its flop $drivers with another pin"
  }
  lappend taken $drivers
}
puts "driver flops: [llength $taken] distinct"
