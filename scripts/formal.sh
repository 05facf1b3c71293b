#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof, fail on anything but PASS
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

block=${1:?usage: scripts/formal.sh BLOCK}
source scripts/block.sh

command -v sby > /dev/null || { echo "formal: sby not found" >&2; exit 1; }
out="${TKS_BUILD:-build}/formal/$block"
mkdir -p "$out"

shopt -s nullglob
proofs=(formal/"$block"/*.sby)
[ "${#proofs[@]}" -gt 0 ] || { echo "formal: no proofs in formal/$block" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Proofs, up to JOBS at a time
# -----------------------------------------------------------------------------

prove() {
  local name
  name=$(basename "$1" .sby)
  rm -f "$out/$name.result"
  if sby -f -d "$out/$name" "$1" > "$out/$name.log" 2>&1 && grep -q "DONE (PASS" "$out/$name.log"; then
    echo PASS > "$out/$name.result"
  else
    echo FAILED > "$out/$name.result"
  fi
}

for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "${JOBS:-$(nproc)}" ]; do
    wait -n || true
  done
  prove "$proof" &
done
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

status=0
for proof in "${proofs[@]}"; do
  name=$(basename "$proof" .sby)
  result=$(cat "$out/$name.result" 2> /dev/null || echo FAILED)
  if [ "$result" = PASS ]; then
    echo "formal: $name PASS"
  else
    echo "formal: $name FAILED, see $out/$name.log" >&2
    status=1
  fi
done
exit $status
