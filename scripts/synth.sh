#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and timing of the default build
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
build=${TKS_SYN_DIR:-/work/build/syn}
cores=${NUM_CORES:-4}
((cores > 4)) && cores=4

fail() {
  echo "synth: $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

for tool in make yosys openroad python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -f $FLOW_HOME/Makefile ]] || fail "no OpenROAD flow at $FLOW_HOME"

mkdir -p "$build"
build=$(cd "$build" && pwd)
case "$build/" in
  "$root"/*) fail "build folder $build lies inside the repository" ;;
esac

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/scu/config.mk"
      "NUM_CORES=$cores" "SYNTH_CANONICALIZE_TCL=$build/canonicalize.tcl")
timing=$build/timing
rm -rf "$timing"
mkdir -p "$timing"

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# OpenROAD reads a dont_touch attribute as an integer and aborts on the
# string value that the RTL carries, so the value is rewritten to 1 before
# synthesis.
cat > "$build/canonicalize.tcl" << 'EOF'
setattr -set dont_touch 1 a:dont_touch
setattr -mod -set dont_touch 1 A:dont_touch
EOF

# --timing-only times the previous netlist again, for example after an SDC
# change
cd "$build"
if [[ ${1:-} != --timing-only ]]; then
  "${flow[@]}" clean_synth > /dev/null
  echo "synth: yosys and OpenROAD synthesis in $build"
  "${flow[@]}" synth > "$build/synth.log" 2>&1 || fail "synthesis failed, see $build/synth.log"
fi
[[ -f $build/results/asap7/tks_scu/base/1_synth.odb ]] || fail "no synthesized netlist in $build"

# -----------------------------------------------------------------------------
# Static timing
# -----------------------------------------------------------------------------

cat > "$build/timing.tcl" << 'EOF'
source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

set out $::env(TKS_TIMING_DIR)
set records [open $out/records.txt w]

# Before placement
# Resets are still unbuffered, so recovery and removal are not checked and
# paths leaving the reset synchronizers are left to the placed design.
set sta_recovery_removal_checks_enabled 0
set reset_flops [get_cells {*u_rst_sys?stage_q?1?* *u_rst_por_sys?stage_q?1?*
                            *u_rst_ref?stage_q?1?* *u_ref_up_sys?stage_q?1?*}]
if {[llength $reset_flops] != 4} {
  error "expected 4 reset synchronizer outputs, found [llength $reset_flops]"
}
set_false_path -from $reset_flops

# Data pins fed by a reset synchronizer lose their only path with it, so the
# report accepts them as unconstrained and lists them
set reset_data [open $out/reset_data_pins.txt w]
set reset_pins [get_pins -of_objects $reset_flops -filter "direction == output"]
foreach pin [get_fanout -from $reset_pins -endpoints_only -flat] {
  set name [get_full_name $pin]
  if {![regexp {/(RESETN|SETN)$} $name]} {
    puts $reset_data $name
  }
}
close $reset_data

# Kept wrappers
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
  puts $records [format "wrapper\t%s\t%d\t%d" $wrapper $flops $gates]
}

# Crossings without a max delay
foreach {from to} {clk_sys clk_ref clk_ref clk_sys} {
  set ends [find_timing_paths -path_delay max -scenes WC -from [get_clocks $from] \
              -to [get_clocks $to] -group_path_count 100000 -endpoint_path_count 1]
  foreach path_end $ends {
    if {![$path_end is_path_delay]} {
      puts $records [format "unlisted\t%s\t%s" \
                       [get_full_name [get_property $path_end startpoint]] \
                       [get_full_name [get_property $path_end endpoint]]]
    }
  }
  puts $records [format "crossing\t%s\t%s\t%d" $from $to [llength $ends]]
}

# Worst paths per clock, check and corner
proc path_records {records kind check corner clock count} {
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set ends [find_timing_paths -path_delay $delay -scenes $corner \
              -to [get_clocks $clock] -group_path_count $count \
              -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    puts $records [format "none\t%s\t%s\t%s" $check $corner $clock]
  }
  foreach path_end $ends {
    puts $records [format "%s\t%s\t%s\t%s\t%.1f\t%s\t%s" $kind $check $corner $clock \
                     [get_property $path_end slack] \
                     [get_full_name [get_property $path_end startpoint]] \
                     [get_full_name [get_property $path_end endpoint]]]
  }
}

foreach clock {clk_sys clk_ref} {
  foreach corner {WC BC} {
    path_records $records worst setup $corner $clock 1
    path_records $records worst hold $corner $clock 1
  }
  path_records $records path setup WC $clock 5000
}

# Readable reports
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew} -digits 1 > $out/setup_WC.rpt
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -digits 1 > $out/hold_BC.rpt
check_setup -verbose > $out/check_setup.rpt

puts $records "end"
close $records
EOF

echo "synth: static timing at WC and BC"
TKS_TIMING_DIR=$timing "${flow[@]}" run RUN_SCRIPT="$build/timing.tcl" \
  RUN_LOG_NAME_STEM=tks_timing > "$build/timing.log" 2>&1 ||
  fail "static timing failed, see $build/timing.log"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

python3 "$root/scripts/flow_report.py" --synth "$build" | tee "$build/summary.txt"
