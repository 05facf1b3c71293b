#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of a block's default build
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
block=${1:?usage: scripts/pnr.sh BLOCK [--signoff] [RUN...]}
shift
signoff=0
if [[ ${1:-} == --signoff ]]; then
  signoff=1
  shift
fi
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
build=$(realpath -m "${TKS_PNR_DIR:-${TKS_BUILD:-$root/build}/pnr/$block}")
cores=${NUM_CORES:-$(nproc)}
unit_jobs=${PNR_UNIT_JOBS:-}

cd "$root"
source scripts/block.sh

failure=""
fail() {
  failure=$*
  echo "pnr: $*" >&2
  exit 1
}

# Table of every run, with the problems found
report() {
  python3 -u "$root/scripts/flow_report.py" --block "$block" --pnr "$build" \
    --runs "${units[@]}" top 2>&1
}

nickname_of() {
  if [[ $1 == top ]]; then
    echo "tks_$block"
  else
    echo "tks_${block}_$1"
  fi
}

# -----------------------------------------------------------------------------
# Layout plan
# -----------------------------------------------------------------------------

# The supervisor passes 40,000 cells, so its large units are laid out alone
# and placed as macros in the top run. Every other block is laid out whole
# from syn/BLOCK/config.mk.
units=()
macros=()
if [[ $block == scu ]]; then
  units=(tks_cordic_atan2 tks_rma_atan2 tks_motion tks_enc_frontend tks_regfile)

  # The register file drives an unpacked array port, which a macro cell
  # cannot carry, so the top lays it out again among its own cells.
  macros=(tks_cordic_atan2 tks_rma_atan2 tks_motion tks_enc_frontend)
fi
config_top=$root/syn/$block/config.mk

# Without PNR_UNIT_JOBS the units run side by side on two cores and 7 GiB
# of memory each, because detailed routing of one unit takes up to 5 GiB
if [[ -z $unit_jobs ]]; then
  memory=$(awk '$1 == "MemTotal:" { print int($2 / 1048576) }' /proc/meminfo)
  unit_jobs=$((cores / 2))
  ((unit_jobs <= memory / 7)) || unit_jobs=$((memory / 7))
  ((unit_jobs <= ${#units[@]})) || unit_jobs=${#units[@]}
  ((unit_jobs > 0)) || unit_jobs=1
fi
[[ $unit_jobs =~ ^[1-9][0-9]*$ ]] || fail "PNR_UNIT_JOBS must be a positive count"
[[ -f $config_top ]] || fail "no layout set-up $config_top"

# The foc hardware trip runs from trip_ni through the clear pin of the cut
# flop, and is timed only while the clear arcs are enabled. Each stage reads
# the SDC that the stage before it wrote, so every one of them must keep the
# variable and the trip exceptions, and signoff must still find the path at
# both corners.
sdc_keeps=()
port_paths=""
if [[ $block == foc ]]; then
  sdc_keeps=("set sta_preset_clear_arcs_enabled 1" "set_max_delay:-from [get_ports {trip_ni}]"
             "set_false_path:-from [get_ports {trip_ni}]")
  port_paths=$root/scripts/port_paths.tcl
fi

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

for tool in make yosys openroad klayout python3 flock; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -f $FLOW_HOME/Makefile ]] || fail "no OpenROAD flow at $FLOW_HOME"

runs=("$@")
for run in "${runs[@]}"; do
  [[ $run == top || " ${units[*]} " == *" $run "* ]] || fail "no run $run in the $block layout"
done

# -----------------------------------------------------------------------------
# Lock
# -----------------------------------------------------------------------------

# The lock file sits beside the build folder, because a full run moves the
# folder aside. The flow's processes inherit the descriptor, so the lock is
# held until the last of them ends, even when the script itself was killed.
lock=$build.lock
mkdir -p "$(dirname "$build")"
exec {lock_fd}>> "$lock"
if ! flock -n "$lock_fd"; then
  owner=$(cat "$lock" 2> /dev/null || true)
  fail "a $block layout (process ${owner:-unknown} or its flow jobs) is running in $build," \
    "try again when it has ended"
fi
echo "$$" > "$lock"

# -----------------------------------------------------------------------------
# Signoff alone
# -----------------------------------------------------------------------------

# With --signoff the flow results are kept, and only the checks and the
# signoff timing that follow the flow are redone, for the named runs or for
# all of them. Every run must have finished its flow, which is checked before
# anything in the build folder is changed.
if ((signoff)); then
  ((${#runs[@]} > 0)) || runs=("${units[@]}" top)
  for run in "${runs[@]}"; do
    nickname=$(nickname_of "$run")
    flow_results=(results/asap7/$nickname/base/6_final.{odb,sdc,spef}
                  logs/asap7/$nickname/base/5_2_route.json)
    for file in "${flow_results[@]}"; do
      [[ -f $build/$file ]] ||
        fail "$run: no $build/$file, the flow of $run has not finished, lay it out again"
    done
  done
fi

# -----------------------------------------------------------------------------
# Build folder
# -----------------------------------------------------------------------------

# With no arguments everything is laid out again in an empty build folder,
# and the earlier run is kept whole beside it (foc.previous beside foc). An
# older copy is replaced only if it carries its summary, so that no run is
# lost unread.
# Named runs (units or top) are redone alone and keep the other results. The
# summary of the call before them is kept as summary.previous.txt, and is
# written there first if that call was killed before it could write its own.
previous=$build.previous
if ((${#runs[@]} == 0)); then
  runs=("${units[@]}" top)
  rmdir "$build" 2> /dev/null || true
  if [[ -e $build ]]; then
    if [[ -e $previous ]]; then
      [[ -f $previous/summary.txt ]] ||
        fail "$previous holds a run without a summary, read it and remove it before a full run"
      rm -rf "$previous"
    fi
    mv "$build" "$previous"
    echo "pnr: earlier run kept in $previous"
  fi
elif [[ -f $build/summary.txt ]]; then
  mv "$build/summary.txt" "$build/summary.previous.txt"
elif [[ -n $(ls -A "$build" 2> /dev/null) ]]; then
  report > "$build/summary.previous.txt" || true
  echo "pnr: the last call in $build left no summary, summary.previous.txt written"
fi
mkdir -p "$build"

# -----------------------------------------------------------------------------
# Flow scripts
# -----------------------------------------------------------------------------

# Same rewrite of the dont_touch value as in synth.sh
cat > "$build/canonicalize.tcl" << 'EOF'
setattr -set dont_touch 1 a:dont_touch
setattr -mod -set dont_touch 1 A:dont_touch
EOF

# Signoff figures of a finished run as metrics, read back by flow_report.py
cat > "$build/final_timing.tcl" << 'EOF'
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(TKS_SCRIPTS)/check_setup.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
utl::open_metrics $::env(TKS_METRICS)
set block [ord::get_db_block]

# Cells, area and utilization without fill and tap cells
set physical [find_physical_only_masters]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] *
                  [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
utl::metric_integer "tks__design__instance__count" $cells
utl::metric_float "tks__design__instance__area" $area
utl::metric_float "tks__design__utilization" [expr {100.0 * $area / $core_area}]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
utl::metric_integer "tks__design__unrouted" $unrouted

# Liberty files of each corner, each one checked against the loaded libraries
set loaded {}
foreach library [get_libs *] {
  lappend loaded [get_property $library filename]
}
foreach corner {WC BC} {
  foreach file $::env(${corner}_LIB_FILES) {
    if {$file ni $loaded} {
      error "$file of corner $corner was not loaded"
    }
  }
  utl::metric "tks__liberty__corner:$corner" $::env(${corner}_LIB_FILES)
}

# Clock periods and worst slack per clock, check and corner
tks_clock_periods
tks_worst_slack {WC BC}

# Port-to-port pairs per check and corner, worst slack of each
if {$::env(TKS_PORT_PATHS) ne ""} {
  set tks_port_path_corners {WC BC}
  source $::env(TKS_PORT_PATHS)
  foreach corner $tks_port_path_corners {
    foreach {check delay} {setup max hold min} {
      report_checks -path_delay $delay -scenes $corner -from [all_inputs -no_clocks] \
        -to [all_outputs] -group_path_count 20 -endpoint_path_count 1 -digits 1 \
        > $::env(REPORTS_DIR)/tks_port_${check}_$corner.rpt
    }
  }
}

report_checks -path_delay max -scenes WC -group_path_count 5 -digits 1 \
  > $::env(REPORTS_DIR)/tks_setup_WC.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -digits 1 \
  > $::env(REPORTS_DIR)/tks_hold_BC.rpt
set text [tks_check_setup {}]
set report [open $::env(REPORTS_DIR)/tks_check_setup.rpt w]
puts -nonewline $report $text
close $report
tks_port_delays $::env(REPORTS_DIR)/tks_port_delays.sdc

# Late block checks, which may change the exceptions, so they come last
if {$::env(TKS_BLOCK_LATE) ne ""} {
  set tks_report_prefix $::env(REPORTS_DIR)/tks_
  source $::env(TKS_BLOCK_LATE)
}

utl::close_metrics $::env(TKS_METRICS)
EOF

flow=(make -f "$FLOW_HOME/Makefile" "WORK_HOME=$build" "NUM_CORES=$cores"
      "SYNTH_CANONICALIZE_TCL=$build/canonicalize.tcl")

# Units laid out side by side share the cores
if ((unit_jobs > 1)); then
  unit_cores=$((cores / unit_jobs))
  ((unit_cores > 0)) || unit_cores=1
  unit_flow=("${flow[@]/#NUM_CORES=*/NUM_CORES=$unit_cores}")
else
  unit_flow=("${flow[@]}")
fi

clean_run() {
  local nickname=$1
  for folder in logs objects reports results; do
    rm -rf "${build:?}/$folder/asap7/$nickname"
  done
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# Every call that reaches the runs leaves summary.txt, also when it fails or
# is stopped. The file is written before it is shown, so that it is complete
# even when the terminal or the pipe has gone.
finished=0
summarize() {
  local status=$? outcome
  set +e
  trap - EXIT
  {
    echo "pnr: wall time $(($(date +%s) - started)) s"
    ((finished)) || echo "pnr: stopped before the end of the runs${failure:+, $failure}"
    report
  } > "$build/summary.txt"
  outcome=$?
  cat "$build/summary.txt"
  ((finished)) || exit $((status ? status : 1))
  exit "$outcome"
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

lay_out() {
  local run=$1 start nickname results logs config flow_run period seconds
  local flow_seconds sdc keep model unit late
  start=$(date +%s)
  nickname=$(nickname_of "$run")
  results=$build/results/asap7/$nickname/base
  logs=$build/logs/asap7/$nickname/base
  if [[ $run == top ]]; then
    flow_run=("${flow[@]}")
    config=("DESIGN_CONFIG=$config_top")
    ((${#macros[@]} == 0)) || config+=("BLOCKS=${macros[*]}")
    for unit in "${macros[@]}"; do
      model=$build/results/asap7/tks_${block}_$unit/base/${unit}_WC.lib
      [[ -f $model ]] || fail "no timing model of $unit, lay out the unit first"
    done
  else
    flow_run=("${unit_flow[@]}")
    [[ -f $root/syn/$block/$run/config.mk ]] || fail "no config for unit $run"
    config=("DESIGN_CONFIG=$root/syn/$block/$run/config.mk")
  fi
  rm -f "$build/$run.json" "$build/$run.wall.json" "$build/$run.timing.log" \
    "$logs/tks_final.log" "$build"/reports/asap7/"$nickname"/base/tks_*.rpt

  # Flow
  if ((signoff)); then
    echo "pnr: signoff of $run"
  elif [[ $run == top ]]; then
    clean_run "$nickname"
    if ((${#macros[@]} > 0)); then
      echo "pnr: $block top with ${#macros[@]} units as macros"
    else
      echo "pnr: $block laid out whole"
    fi
    "${flow_run[@]}" "${config[@]}" finish > "$build/top.log" 2>&1 ||
      fail "top failed, see $build/top.log"
  else
    clean_run "$nickname"
    echo "pnr: unit $run"
    "${flow_run[@]}" "${config[@]}" generate_abstract > "$build/$run.log" 2>&1 ||
      fail "$run failed, see $build/$run.log"

    # Both corner models of a unit carry the unit name as library name, and
    # OpenROAD warns about the second one. Each gets the corner in its name,
    # so that the libraries of the top run can be told apart.
    for corner in WC BC; do
      sed -i -E "s/^library \(\"?$run\"?\)/library (${run}_$corner)/" "$results/${run}_$corner.lib"
      grep -q "^library (${run}_$corner)" "$results/${run}_$corner.lib" ||
        fail "no library name to rename in ${run}_$corner.lib"
    done

    # The flow names a unit model by corner, but its own macro rules and the
    # synthesis of the top look for a typical one. The slow model stands in.
    cp "$results/${run}_WC.lib" "$results/${run}_typ.lib"
  fi

  # Technology mapping must have had the clock period as its delay target
  period=$(cat "$results/clock_period.txt" 2> /dev/null || true)
  [[ $period =~ ^[0-9.]+$ ]] || fail "$run: no clock period for technology mapping"
  grep -q "STA-1140" "$logs"/*.log &&
    fail "$run: a Liberty library was read twice under one name"

  # Lines that every stage's SDC must carry, after the input copy of synthesis
  if ((${#sdc_keeps[@]} > 0)); then
    [[ -f $results/6_final.sdc ]] || fail "$run: no final SDC in $results"
    for sdc in "$results"/[1-9]_*.sdc; do
      [[ $sdc == */1_2_yosys.sdc ]] && continue
      for keep in "${sdc_keeps[@]}"; do
        if [[ $keep == *:* ]]; then
          grep -A1 -F "${keep%%:*}" "$sdc" | grep -qF -- "${keep#*:}"
        else
          grep -qxF -- "$keep" "$sdc"
        fi || fail "$run: $(basename "$sdc") lost '${keep/:/ }'"
      done
    done
    echo "pnr: $run, every stage SDC keeps the clear arcs and the trip exceptions"
  fi

  # Signoff timing, with the block's late checks in the top run
  late=""
  [[ $run == top && -f $root/syn/$block/reset_pin.tcl ]] && late=$root/syn/$block/reset_pin.tcl
  TKS_BLOCK_LATE=$late TKS_PORT_PATHS=$port_paths TKS_METRICS=$build/$run.json \
    TKS_SCRIPTS=$root/scripts \
    "${flow_run[@]}" "${config[@]}" run \
    RUN_SCRIPT="$build/final_timing.tcl" RUN_LOG_NAME_STEM=tks_final \
    > "$build/$run.timing.log" 2>&1 || fail "signoff timing of $run failed, see $build/$run.timing.log"

  # The wall time of the earlier flow is not kept, so a signoff alone adds
  # its own time to the total that the flow logged for its steps.
  seconds=$(($(date +%s) - start))
  echo "pnr: $run took $seconds s"
  if ((signoff)); then
    flow_seconds=$(python3 "$FLOW_HOME/util/genElapsedTime.py" --noHeader -d "$logs" 2> /dev/null |
                   awk '$1 == "Total" { print $2 }')
    [[ $flow_seconds =~ ^[0-9]+$ ]] || fail "$run: no elapsed time in the flow logs of $logs"
    seconds=$((seconds + flow_seconds))
  fi
  echo "{\"seconds\": $seconds}" > "$build/$run.wall.json"
}

# Units side by side, each in a subshell of its own, then the top alone. A
# unit has finished when it has written its wall time, and a failed one stops
# the call once the units running beside it have ended.
cd "$build"
started=$(date +%s)
trap summarize EXIT
side_by_side=()
if ((unit_jobs > 1)) && ((!signoff)); then
  for run in "${runs[@]}"; do
    [[ $run == top ]] || side_by_side+=("$run")
  done
fi
if ((${#side_by_side[@]} > 0)); then
  echo "pnr: ${#side_by_side[@]} units, $unit_jobs at once with NUM_CORES=$unit_cores each"
  for run in "${side_by_side[@]}"; do
    while (($(jobs -rp | wc -l) >= unit_jobs)); do
      wait -n || true
    done
    lay_out "$run" &
  done
  wait
  failed_units=()
  for run in "${side_by_side[@]}"; do
    [[ -f $build/$run.wall.json ]] || failed_units+=("$run")
  done
  ((${#failed_units[@]} == 0)) || fail "units failed: ${failed_units[*]}, see their logs in $build"
fi
for run in "${runs[@]}"; do
  [[ " ${side_by_side[*]} " == *" $run "* ]] && continue
  lay_out "$run"
done
finished=1
