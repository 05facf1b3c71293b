#!/usr/bin/env bash
# =============================================================================
# test.sh : pytest selection of one block
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

block=${1:?usage: scripts/test.sh BLOCK TEST...}
shift
source scripts/block.sh
(($# > 0)) || { echo "test: no tests selected for $block" >&2; exit 1; }

python3 -m pytest -q -n "${JOBS:-$(nproc)}" -p no:cacheprovider "$@"
