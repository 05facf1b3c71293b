#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

IFS=: read -r block build <<< "$1"
source scripts/block.sh
build_params "$build"

out="${TKS_BUILD:-build}/elab"
mkdir -p "$out"
log="$out/elab_${block}_$build.log"

command -v yosys > /dev/null || { echo "elab: yosys not found" >&2; exit 1; }

echo "elab: $block build $build"
# check -assert fails on combinational loops, undriven and multiply driven
# nets; the select fails on any latch left after proc.
script="read_slang -f $filelist --top $top -D SYNTHESIS ${build_names[*]/#/-G };"
script+=" hierarchy -check -top $top; proc; flatten; opt_clean; check -assert;"
script+=' select -assert-none t:$dlatch t:$adlatch t:$dlatchsr; stat'
yosys -q -l "$log" -p "$script" > /dev/null || { echo "elab: build $1 failed, see $log" >&2; exit 1; }
