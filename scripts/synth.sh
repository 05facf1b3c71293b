#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and timing of a block's default build
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
block=${1:?usage: scripts/synth.sh BLOCK [--timing-only]}
source scripts/block.sh

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
build=${TKS_SYN_DIR:-${TKS_BUILD:-$root/build}/syn/$block}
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
config=$root/syn/$block/config.mk
[[ -f $config ]] || fail "no synthesis set-up $config"

mkdir -p "$build"
build=$(cd "$build" && pwd)

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config"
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
cat > "$build/canonicalize.tcl" << 'TCL'
setattr -set dont_touch 1 a:dont_touch
setattr -mod -set dont_touch 1 A:dont_touch
TCL

cd "$build"
nickname=$("${flow[@]}" print-DESIGN_NICKNAME | sed -n 's/^DESIGN_NICKNAME: //p')
results=$build/results/asap7/$nickname/base

# --timing-only times the previous netlist again, for example after an SDC
# change
if [[ ${2:-} != --timing-only ]]; then
  "${flow[@]}" clean_synth > /dev/null
  echo "synth: $block, yosys and OpenROAD synthesis in $build"
  "${flow[@]}" synth > "$build/synth.log" 2>&1 || fail "synthesis failed, see $build/synth.log"
fi
[[ -f $results/1_synth.odb ]] || fail "no synthesized netlist in $results"

# Technology mapping must have had the clock period as its delay target
period=$(cat "$results/clock_period.txt" 2> /dev/null || true)
[[ $period =~ ^[0-9.]+$ ]] || fail "no clock period for technology mapping in $results"

# -----------------------------------------------------------------------------
# Cell statistics
# -----------------------------------------------------------------------------

libs=$("${flow[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
[[ -n $libs ]] || fail "the flow names no Liberty files"
script=""
for lib in $libs; do
  script+="read_liberty -lib $lib; "
done
script+="read_verilog $results/1_2_yosys.v; hierarchy -top $top;"
script+=" tee -q -o $timing/stat.json stat -json -top $top"
yosys -q -p "$script" > "$timing/stat.log" 2>&1 || fail "yosys stat failed, see $timing/stat.log"

# The two comparators of every lockstep group must stay separate modules, so
# that synthesis cannot merge them
if [[ $block == lockstep ]]; then
  kept=$(grep -c '^module \\tks_ls_comparator' "$results/1_2_yosys.v" || true)
  ((kept == 8)) || fail "$kept comparator modules in the netlist, 8 expected"
  echo "synth: the 8 comparators are separate modules in the netlist"
fi

# -----------------------------------------------------------------------------
# Static timing
# -----------------------------------------------------------------------------

echo "synth: static timing at WC and BC"
TKS_TIMING_DIR=$timing TKS_BLOCK_TIMING=$root/syn/$block/timing.tcl \
  TKS_BLOCK_LATE=$root/syn/$block/reset_pin.tcl TKS_SCRIPTS=$root/scripts \
  "${flow[@]}" run RUN_SCRIPT="$root/scripts/synth_timing.tcl" RUN_LOG_NAME_STEM=tks_timing \
  > "$build/timing.log" 2>&1 || fail "static timing failed, see $build/timing.log"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

python3 "$root/scripts/flow_report.py" --block "$block" --synth "$build" | tee "$build/summary.txt"
