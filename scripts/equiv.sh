#!/usr/bin/env bash
# =============================================================================
# equiv.sh : equivalence proofs of surviving mutants
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

for tool in eqy sby yosys; do
  command -v "$tool" > /dev/null || { echo "equiv: $tool not found" >&2; exit 1; }
done

[ "${1:-}" = --block ] || { echo "usage: scripts/equiv.sh --block BLOCK [ID...]" >&2; exit 2; }
block=${2:?usage: scripts/equiv.sh --block BLOCK [ID...]}
shift 2
source scripts/block.sh

table=dv/mutants/$block.tsv
[ -f "$table" ] || { echo "equiv: no mutant table $table" >&2; exit 1; }
proved=$(awk -F '\t' 'NR > 1 && $9 ~ /^proved/' "$table" | wc -l)

out="${TKS_BUILD:-build}/equiv/$block"
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Every row proved equivalent needs its proof, and a table without such rows
# has nothing to prove
shopt -s nullglob
folder=formal/$block/equiv
proofs=("$folder"/mutant_*.eqy "$folder"/mutant_*.sby)
if [ "${#proofs[@]}" -eq 0 ] && [ "$proved" -eq 0 ]; then
  echo "equiv: no mutant of $table is proved equivalent"
  exit 0
fi
[ "${#proofs[@]}" -ge "$proved" ] ||
  { echo "equiv: $proved rows of $table proved equivalent, ${#proofs[@]} proofs in $folder" >&2; exit 1; }
if [ "$#" -gt 0 ]; then
  selected=()
  for id in "$@"; do
    matches=("$folder"/mutant_"$id".[es][qb]y)
    [ "${#matches[@]}" -eq 1 ] || { echo "equiv: no single proof for mutant $id" >&2; exit 1; }
    selected+=("${matches[@]}")
  done
  proofs=("${selected[@]}")
fi

# Gold and mutated source trees
prepare() {
  local id=$1 work=$2 rename=$3
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r rtl "$work/gold/rtl"
  cp -r rtl "$work/gate/rtl"
  python3 - "$id" "$work/gate" "$rename" "$block" << 'PYTHON'
import sys
from pathlib import Path

sys.path.insert(0, "scripts")
import mutants

ident, root, rename, block = sys.argv[1], Path(sys.argv[2]), sys.argv[3] == "yes", sys.argv[4]
rows = [row for row in mutants.read_table(block) if row["id"] == ident]
if len(rows) != 1:
    sys.exit(f"equiv: mutant {ident} not in {mutants.table_path(block)}")
mutants.apply(rows[0], root)

# A miter holds both versions, so the mutated module takes a new name
if rename:
    path = root / rows[0]["file"]
    module = path.stem
    text = path.read_text()
    if f"module {module}\n" not in text:
        sys.exit(f"equiv: module {module} not found in {path}")
    path.write_text(text.replace(f"module {module}\n", f"module {module}_mutant\n", 1))
PYTHON
}

# -----------------------------------------------------------------------------
# Proofs, each eqy with two workers, up to JOBS / 2 at a time
# -----------------------------------------------------------------------------

prove() {
  local proof=$1 name id work start result
  name=$(basename "$proof")
  id=${name#mutant_}
  id=${id%%[._]*}
  work="$out/m$id"
  start=$(date +%s)

  case "$proof" in
    *.eqy)
      prepare "$id" "$work" no
      cp "$proof" "$work/"
      (cd "$work" && timeout --foreground "${EQUIV_TIMEOUT:-3600}" eqy -j 2 -f -d eqy "$name") > "$work/run.log" 2>&1 || true
      result=ERROR
      for state in PASS FAIL UNKNOWN TIMEOUT; do
        if [ -e "$work/eqy/$state" ]; then
          result=$state
        fi
      done
      ;;
    *.sby)
      prepare "$id" "$work" yes
      # Every miter of the block goes along, because proofs can share one
      cp "$proof" "$folder"/*_miter.sv "$work/"
      (cd "$work" && timeout --foreground "${EQUIV_TIMEOUT:-3600}" sby -f -d sby "$name") > "$work/run.log" 2>&1 || true
      result=$(awk '{print $1}' "$work/sby/status" 2> /dev/null || echo ERROR)
      ;;
  esac
  echo "${result:-ERROR} $(($(date +%s) - start))" > "$out/m$id.result"
}

slots=$(( ${JOBS:-$(nproc)} / 2 ))
[ "$slots" -ge 1 ] || slots=1
for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n || true
  done
  name=$(basename "$proof")
  id=${name#mutant_}
  rm -f "$out/m${id%%[._]*}.result"
  prove "$proof" > "$out/m${id%%[._]*}.prepare.log" 2>&1 &
done
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

status=0
for proof in "${proofs[@]}"; do
  name=$(basename "$proof")
  id=${name#mutant_}
  id=${id%%[._]*}
  read -r result seconds 2> /dev/null < "$out/m$id.result" || { result=ERROR; seconds=0; }
  if [ "$result" = "PASS" ]; then
    echo "equiv: mutant $id PASS (${seconds} s)"
  else
    echo "equiv: mutant $id ${result} (${seconds} s), see $out/m$id/run.log and $out/m$id.prepare.log" >&2
    status=1
  fi
done
exit $status
