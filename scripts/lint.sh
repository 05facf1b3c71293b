#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of one build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

IFS=: read -r block build <<< "$1"
source scripts/block.sh
build_params "$build"

for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "lint: $tool not found" >&2; exit 1; }
done

# Waivers of the common primitives and of the block, each file where present
waivers=()
for file in rtl/common/lint.vlt "rtl/$block/lint.vlt"; do
  [[ -f $file ]] && waivers+=("$file")
done

echo "lint: $block build $build"
verilator --lint-only -Wall --top-module "$top" "${waivers[@]}" -f "$filelist" \
  "${build_names[@]/#/-G}"

slang_params=()
for name in "${build_names[@]}"; do
  slang_params+=(-G "$name")
done
slang --quiet --top "$top" -f "$filelist" "${slang_params[@]}"
