#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of one build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

IFS=- read -r width diverse chal enc1 <<< "$1"
out="${TKS_BUILD:-build}/elab"
mkdir -p "$out"
log="$out/elab_$1.log"

command -v yosys > /dev/null || { echo "elab: yosys not found" >&2; exit 1; }

echo "elab: build $1"
# check -assert fails on combinational loops, undriven and multiply driven
# nets; the select fails on any latch left after proc.
script="read_slang -f rtl/scu/tks_scu.f --top tks_scu -D SYNTHESIS"
script+=" -G SAMPLE_W=$width -G HAS_DIVERSE=$diverse -G HAS_CHAL_RESP=$chal -G HAS_ENC1=$enc1;"
script+=" hierarchy -check -top tks_scu; proc; flatten; opt_clean; check -assert;"
script+=' select -assert-none t:$dlatch t:$adlatch t:$dlatchsr; stat'
yosys -q -l "$log" -p "$script" > /dev/null || { echo "elab: build $1 failed, see $log" >&2; exit 1; }
