#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of one build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

IFS=- read -r width diverse chal enc1 <<< "$1"
params=(-GSAMPLE_W="$width" -GHAS_DIVERSE="$diverse" -GHAS_CHAL_RESP="$chal" -GHAS_ENC1="$enc1")

for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "lint: $tool not found" >&2; exit 1; }
done

echo "lint: build $1"
verilator --lint-only -Wall --top-module tks_scu rtl/scu/lint.vlt -f rtl/scu/tks_scu.f "${params[@]}"

slang --quiet --top tks_scu -f rtl/scu/tks_scu.f \
  -G SAMPLE_W="$width" -G HAS_DIVERSE="$diverse" -G HAS_CHAL_RESP="$chal" -G HAS_ENC1="$enc1"
