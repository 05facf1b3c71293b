# =============================================================================
# synth_timing.tcl : static timing of a synthesized netlist at WC and BC
# =============================================================================

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
source $::env(TKS_SCRIPTS)/check_setup.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

set out $::env(TKS_TIMING_DIR)
utl::open_metrics $out/timing.json

# Before placement the resets are unbuffered, so recovery and removal are
# left to the placed design
set sta_recovery_removal_checks_enabled 0

# Block checks, which may add to the endpoints accepted as unconstrained
set tks_accepted {}
if {[file exists $::env(TKS_BLOCK_TIMING)]} {
  source $::env(TKS_BLOCK_TIMING)
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

set loaded {}
foreach library [get_libs *] {
  lappend loaded [get_property $library filename]
}
foreach corner $::env(CORNERS) {
  foreach file $::env(${corner}_LIB_FILES) {
    if {$file ni $loaded} {
      error "$file of corner $corner was not loaded"
    }
  }
  utl::metric "tks__liberty__corner:$corner" $::env(${corner}_LIB_FILES)
}

# -----------------------------------------------------------------------------
# Worst slack and setup paths
# -----------------------------------------------------------------------------

tks_clock_periods
tks_worst_slack $::env(CORNERS)

foreach clock [all_clocks] {
  set clock [get_name $clock]
  set ends [find_timing_paths -path_delay max -scenes WC -to [get_clocks $clock] \
              -group_path_count 5000 -endpoint_path_count 1 -sort_by_slack]
  set index 0
  foreach path_end $ends {
    set name "tks__timing__setup__path__clock:${clock}__index:$index"
    utl::metric_float "${name}__slack" [get_property $path_end slack]
    utl::metric "${name}__from" [get_full_name [get_property $path_end startpoint]]
    utl::metric "${name}__to" [get_full_name [get_property $path_end endpoint]]
    incr index
  }
  utl::metric_integer "tks__timing__setup__path_count__clock:$clock" $index
}

# -----------------------------------------------------------------------------
# Constraint check
# -----------------------------------------------------------------------------

tks_check_setup $tks_accepted
tks_port_delays $out/port_delays.sdc

# -----------------------------------------------------------------------------
# Readable reports
# -----------------------------------------------------------------------------

report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew} -digits 1 > $out/setup_WC.rpt
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -digits 1 > $out/hold_BC.rpt

# Late block checks, which may change the exceptions, so they come last
if {[file exists $::env(TKS_BLOCK_LATE)]} {
  set tks_report_prefix $out/
  source $::env(TKS_BLOCK_LATE)
}

utl::metric_integer "tks__timing__complete" 1
utl::close_metrics $out/timing.json
