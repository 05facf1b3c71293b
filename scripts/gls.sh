#!/usr/bin/env bash
# =============================================================================
# gls.sh : gate-level simulation of the flat default build
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
script_start=$(date +%s)
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
build=${TKS_GLS_DIR:-/work/build/gls}
time_limit=${TKS_GLS_TIMEOUT:-3600}
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=(
  "$stdcell/asap7sc7p5t_AO_RVT_TT_201020.v"
  "$stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v"
  "$stdcell/asap7sc7p5t_OA_RVT_TT_201020.v"
  "$stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v"
  "$stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
  "$stdcell/empty.v"
)

fail() {
  echo "gls: $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

for tool in iverilog vvp openroad python3 timeout; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
python3 -c "import cocotb, cocotb_tools.runner, cocotbext.apb, numpy" 2> /dev/null ||
  fail "python packages of dv/requirements.txt missing"
for model in "${models[@]}"; do
  [[ -f $model ]] || fail "no cell model $model"
done

mkdir -p "$build"
build=$(cd "$build" && pwd)
case "$build/" in
  "$root"/*) fail "build folder $build lies inside the repository" ;;
esac

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

# TKS_GLS_SYN_DIR names a flat synthesis to reuse. Without it the netlist is
# synthesized here, and again whenever a source is newer than it.
sources=("$root/syn/scu/config.mk" "$root/syn/scu/constraint.sdc" "$root/rtl/scu/tks_scu.f"
         "$root/rtl/common/tks_common.f")
mapfile -t files < <("$root/scripts/filelist.py" rtl/scu/tks_scu.f)
((${#files[@]} > 0)) || fail "no sources in rtl/scu/tks_scu.f"
sources+=("${files[@]/#/$root/}")

# The RTL is read at the start of synthesis, so a source edited during the
# run makes it stale as well.
stale() {
  local results=$1 file
  [[ -f $results/1_synth.odb && -f $results/1_1_yosys_canonicalize.rtlil ]] || return 0
  for file in "${sources[@]}"; do
    [[ $file -nt $results/1_1_yosys_canonicalize.rtlil ]] && return 0
  done
  return 1
}

if [[ -n ${TKS_GLS_SYN_DIR:-} ]]; then
  syn_dir=$TKS_GLS_SYN_DIR
  results=$syn_dir/results/asap7/tks_scu/base
  [[ -f $results/1_synth.odb ]] || fail "no synthesized netlist in $results"
  stale "$results" && fail "the netlist in $results is older than the sources"
  echo "gls: synthesis in $TKS_GLS_SYN_DIR reused, its own checks are not repeated here"
else
  # A synthesis whose checks failed leaves a netlist behind, so only a
  # passing run is marked for reuse.
  syn_dir=$build/syn
  results=$syn_dir/results/asap7/tks_scu/base
  passed=$build/syn/gls_synth_passed
  if stale "$results" || [[ ! -f $passed ]]; then
    command -v yosys > /dev/null || fail "yosys not found"
    rm -f "$passed"
    TKS_SYN_DIR=$build/syn SYNTH_HIERARCHICAL=0 "$root/scripts/synth.sh" scu ||
      fail "flat synthesis failed, see $build/syn"
    touch "$passed"
  fi
fi
odb=$results/1_synth.odb
echo "gls: netlist from $odb"

netlist=$build/tks_scu_flat.v
rm -f "$netlist"
cat > "$build/write_netlist.tcl" << EOF
read_db $odb
write_verilog $netlist
EOF
openroad -no_init -no_splash -exit "$build/write_netlist.tcl" > "$build/write_netlist.log" 2>&1 ||
  fail "openroad could not write the netlist, see $build/write_netlist.log"
[[ -s $netlist ]] || fail "openroad wrote no netlist"

# -----------------------------------------------------------------------------
# Driver flops
# -----------------------------------------------------------------------------

(cd "$syn_dir" && make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/scu/config.mk" \
  SYNTH_HIERARCHICAL=0 run RUN_SCRIPT="$root/dv/gls/driver_flops.tcl" \
  RUN_LOG_NAME_STEM=driver_flops) > "$build/driver_flops.log" 2>&1 ||
  fail "driver flop check failed, see $build/driver_flops.log"
grep -E '^driver' "$build/driver_flops.log" > "$build/netlist_check.txt"
grep -q '^driver flops: 4 distinct$' "$build/netlist_check.txt" ||
  fail "driver flop check printed no result, see $build/driver_flops.log"

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

start=$(date +%s)
status=0
timeout -k 30 "$time_limit" python3 "$root/dv/gls/run_gls.py" --netlist "$netlist" \
  --models "${models[@]}" --build "$build/sim" > "$build/run.log" 2>&1 || status=$?
wall=$(($(date +%s) - start))
grep -E '^run_gls' "$build/run.log" || tail -n 20 "$build/run.log"
((status == 124 || status == 137)) && fail "simulation timed out after ${time_limit} s"
if ((status != 0)); then
  grep -E 'Error|FAIL' "$build/sim/sim.log" 2> /dev/null | head -n 20 || true
  fail "gate-level test failed after ${wall} s, see $build/sim/sim.log"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

{
  cat "$build/netlist_check.txt"
  grep '^LATENCY' "$build/sim/sim.log"
  grep '^run_gls:' "$build/run.log"
  echo "gls: gate-level test passed, ${wall} s wall time for build and run"
  echo "gls: $(($(date +%s) - script_start)) s wall time in all"
} | tee "$build/summary.txt"
