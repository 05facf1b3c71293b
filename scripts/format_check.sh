#!/usr/bin/env bash
# =============================================================================
# format_check.sh : Verible format check of a block and the common files
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

block=${1:?usage: scripts/format_check.sh BLOCK}
source scripts/block.sh

command -v verible-verilog-format > /dev/null ||
  { echo "format: verible-verilog-format not found" >&2; exit 1; }

shopt -s nullglob
files=(rtl/common/*.sv rtl/common/*.svh "rtl/$block"/*.sv "rtl/$block"/*.svh)
((${#files[@]} > 0)) || { echo "format: no RTL files for $block" >&2; exit 1; }

unformatted=()
for file in "${files[@]}"; do
  verible-verilog-format --verify "$file" > /dev/null 2>&1 || unformatted+=("$file")
done
if ((${#unformatted[@]} > 0)); then
  printf 'format: not Verible-formatted: %s\n' "${unformatted[@]}" >&2
  exit 1
fi
echo "format: ${#files[@]} files of $block and rtl/common are Verible-formatted"
