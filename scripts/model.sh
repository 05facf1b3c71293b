#!/usr/bin/env bash
# =============================================================================
# model.sh : check the lockstep data port Murphi models
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

for tool in rumur cc timeout; do
  command -v "$tool" > /dev/null || { echo "model: $tool not found" >&2; exit 1; }
done

out="${TKS_BUILD:-build}/model"
mkdir -p "$out"

models=(formal/lockstep/murphi/ls_message.m formal/lockstep/murphi/ls_dport_pipe.m)
limit=300

# -----------------------------------------------------------------------------
# Output check
# -----------------------------------------------------------------------------

# Every line of the verifier's report must be one of these, so a new message
# fails the run instead of passing unread.
known='^(Memory usage:|Progress Report:|Status:|State Space Explored:|=+'
known+='|	\* The size of each state is [0-9]+ bits \(rounded up to [0-9]+ bytes\)\.'
known+='|	\* The size of the hash table is [0-9]+ slots\.'
known+='|	 (thread [0-9]+: )?[0-9]+ states explored in [0-9]+s, with [0-9]+ rules fired and [0-9]+ states in the queue\.'
known+='|trying to prove remaining liveness constraints\.\.\.'
known+='|	 [0-9]+ constraints remaining'
known+='|	 [0-9]+ further liveness constraints proved in [0-9]+s, with [0-9]+ remaining'
known+='|	cover "[^"]+" hit [0-9]+ times'
known+='|	No error found\.'
known+='|	[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.'
known+='|)$'

check() {
  local name=$1 rc=$2 log=$3
  if [ "$rc" -eq 124 ]; then
    echo "model: $name timed out after ${limit}s, see $log" >&2
    return 1
  fi
  if [ "$rc" -ne 0 ]; then
    echo "model: $name FAILED (exit $rc), see $log" >&2
    return 1
  fi
  if grep -Evq "$known" "$log"; then
    echo "model: $name has unparsed output, see $log" >&2
    grep -Ev "$known" "$log" | head -5 >&2
    return 1
  fi
  if ! grep -q '^	No error found\.$' "$log"; then
    echo "model: $name reports no result, see $log" >&2
    return 1
  fi
  if ! grep -Eq '^	[0-9]+ states, [0-9]+ rules fired' "$log"; then
    echo "model: $name reports no state count, see $log" >&2
    return 1
  fi
}

# -----------------------------------------------------------------------------
# Models, one after the other
# -----------------------------------------------------------------------------

status=0
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  log="$out/$name.log"
  rm -f "$log" "$out/$name" "$out/$name.c"

  if ! rumur --deadlock-detection stuck --colour off --threads 2 \
    --output "$out/$name.c" "$model" > "$out/$name.rumur.log" 2>&1; then
    echo "model: rumur failed on $model, see $out/$name.rumur.log" >&2
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "model: cc failed on $name, see $out/$name.cc.log" >&2
    status=1
    continue
  fi

  start=$(date +%s.%N)
  rc=0
  timeout "$limit" "$out/$name" > "$log" 2>&1 || rc=$?
  end=$(date +%s.%N)

  if check "$name" "$rc" "$log"; then
    counts=$(grep -E '^	[0-9]+ states, [0-9]+ rules fired' "$log" | sed -E 's/^	([0-9]+) states, ([0-9]+) rules fired.*/\1 states, \2 rules/')
    covers=$(grep -c '^	cover ' "$log" || true)
    printf 'model: %s PASS, %s, %d covers hit, %.1f s\n' "$name" "$counts" "$covers" \
      "$(awk -v a="$start" -v b="$end" 'BEGIN { print b - a }')"
  else
    status=1
  fi
done
exit $status
