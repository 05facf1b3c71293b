#!/usr/bin/env bash
# =============================================================================
# gls.sh : gate-level simulation of a block's flat default build
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
block=${1:?usage: scripts/gls.sh BLOCK}
script_start=$(date +%s)
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
build=$(realpath -m "${TKS_GLS_DIR:-${TKS_BUILD:-$root/build}/gls/$block}")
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

cd "$root"
source scripts/block.sh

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

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

# TKS_GLS_SYN_DIR names a flat synthesis to reuse. Without it the netlist is
# synthesized here, and again whenever a source is newer than it.
sources=("$root/syn/$block/config.mk" "$root/syn/$block/constraint.sdc" "$root/$filelist"
         "$root/rtl/common/tks_common.f")
mapfile -t files < <("$root/scripts/filelist.py" "$filelist")
((${#files[@]} > 0)) || fail "no sources in $filelist"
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
  results=$syn_dir/results/asap7/$top/base
  [[ -f $results/1_synth.odb ]] || fail "no synthesized netlist in $results"
  stale "$results" && fail "the netlist in $results is older than the sources"
  echo "gls: synthesis in $TKS_GLS_SYN_DIR reused, its own checks are not repeated here"
else
  # A synthesis whose checks failed leaves a netlist behind, so only a
  # passing run is marked for reuse.
  syn_dir=$build/syn
  results=$syn_dir/results/asap7/$top/base
  passed=$build/syn/gls_synth_passed
  if stale "$results" || [[ ! -f $passed ]]; then
    command -v yosys > /dev/null || fail "yosys not found"
    rm -f "$passed"
    TKS_SYN_DIR=$build/syn SYNTH_HIERARCHICAL=0 "$root/scripts/synth.sh" "$block" ||
      fail "flat synthesis failed, see $build/syn"
    touch "$passed"
  fi
fi
odb=$results/1_synth.odb
echo "gls: netlist from $odb"

netlist=$build/${top}_flat.v
rm -f "$netlist"
cat > "$build/write_netlist.tcl" << EOF
read_db $odb
write_verilog $netlist
EOF
openroad -no_init -no_splash -exit "$build/write_netlist.tcl" > "$build/write_netlist.log" 2>&1 ||
  fail "openroad could not write the netlist, see $build/write_netlist.log"
[[ -s $netlist ]] || fail "openroad wrote no netlist"

# -----------------------------------------------------------------------------
# Netlist checks
# -----------------------------------------------------------------------------

# The four driver pins of the supervisor each have a flop of their own
: > "$build/netlist_check.txt"
if [[ $block == scu ]]; then
  (cd "$syn_dir" && make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/scu/config.mk" \
    SYNTH_HIERARCHICAL=0 run RUN_SCRIPT="$root/dv/gls/driver_flops.tcl" \
    RUN_LOG_NAME_STEM=driver_flops) > "$build/driver_flops.log" 2>&1 ||
    fail "driver flop check failed, see $build/driver_flops.log"
  grep -E '^driver' "$build/driver_flops.log" > "$build/netlist_check.txt"
  grep -q '^driver flops: 4 distinct$' "$build/netlist_check.txt" ||
    fail "driver flop check printed no result, see $build/driver_flops.log"
fi

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

# The RTL run comes first, and the netlist run must match it
run_test() {
  local name=$1 status=0 start
  shift
  start=$(date +%s)
  timeout -k 30 "$time_limit" python3 "$root/dv/gls/run_gls.py" --block "$block" \
    --build "$build/sim" "$@" > "$build/$name.log" 2>&1 || status=$?
  wall=$(($(date +%s) - start))
  grep -E '^run_gls' "$build/$name.log" || tail -n 20 "$build/$name.log"
  ((status == 124 || status == 137)) && fail "$name run timed out after ${time_limit} s"
  if ((status != 0)); then
    grep -E 'Error|FAIL' "$build/sim/sim.log" "$build/sim/rtl_run"/*.log 2> /dev/null |
      head -n 20 || true
    fail "$name run failed after ${wall} s, see $build/$name.log"
  fi
  echo "gls: $name run passed, ${wall} s wall time for build and run"
}

run_test rtl --rtl
rtl_wall=$wall
run_test run --netlist "$netlist" --models "${models[@]}"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

{
  cat "$build/netlist_check.txt"
  grep '^LATENCY' "$build/sim/sim.log" || true
  grep '^run_gls:' "$build/rtl.log" "$build/run.log" | cut -d: -f2-
  echo "gls: RTL run ${rtl_wall} s, gate-level run ${wall} s wall time for build and run"
  echo "gls: $(($(date +%s) - script_start)) s wall time in all"
} | tee "$build/summary.txt"
