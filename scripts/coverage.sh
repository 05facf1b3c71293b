#!/usr/bin/env bash
# =============================================================================
# coverage.sh : RTL coverage over the simulation suite
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

usage="usage: scripts/coverage.sh BLOCK [--report-only | TEST...]"
block=${1:?$usage}
shift
source scripts/block.sh

repo=$PWD
build=${TKS_BUILD:-$repo/build}
out=$build/coverage/$block
sim=$out/sim
jobs=${JOBS:-$(nproc)}

if [ "${1:-}" = --report-only ]; then
    run_suite=0
elif [ "$#" -gt 0 ]; then
    run_suite=1
else
    echo "coverage: no tests selected for $block" >&2
    exit 1
fi

for tool in verilator verilator_coverage lcov python3; do
    command -v "$tool" > /dev/null || { echo "coverage: $tool not found" >&2; exit 1; }
done

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

# Builds are kept between runs to save compile time, but every old data file
# is removed first because a test that fails early writes none.
if [ "$run_suite" = 1 ]; then
    mkdir -p "$sim"
    find "$sim" \( -name 'coverage*.dat' -o -name random_events.json \) -delete
    rm -f "$out"/merged.dat "$out"/*.info "$out"/pytest.* "$out"/rtl.*
    find rtl/common "rtl/$block" -type f | sort | xargs sha1sum > "$out/rtl.before"

    start=$(date +%s)
    set +e
    TKS_COVERAGE=1 TKS_BUILD="$sim" python3 -m pytest -q -n "$jobs" -p no:cacheprovider \
        --junitxml="$out/pytest.xml" "$@" 2>&1 | tee "$out/pytest.log"
    status=${PIPESTATUS[0]}
    set -e
    echo "$status" > "$out/pytest.status"
    find rtl/common "rtl/$block" -type f | sort | xargs sha1sum > "$out/rtl.after"
    echo "coverage: suite took $(( $(date +%s) - start )) s with $jobs workers"
fi

[ -f "$out/pytest.status" ] || { echo "coverage: no suite result in $out" >&2; exit 1; }
status=$(cat "$out/pytest.status")
if [ "$status" -gt 1 ]; then
    echo "coverage: pytest stopped with status $status, see $out/pytest.log" >&2
    exit 1
fi

# A build is redone when its sources change, so an RTL edit during the suite
# leaves data from two versions of a file with lines that no longer match.
for fingerprint in "$out/rtl.before" "$out/rtl.after"; do
    [ -f "$fingerprint" ] || { echo "coverage: $fingerprint missing" >&2; exit 1; }
done
changed=$(diff "$out/rtl.before" "$out/rtl.after" \
    | sed -n 's|^[<>] [0-9a-f]*  rtl/||p' | sort -u | tr '\n' ' ' || true)

# -----------------------------------------------------------------------------
# Merge
# -----------------------------------------------------------------------------

# cocotb writes coverage.dat in the directory each simulation runs in, which
# is the test folder when a test names one and the build folder otherwise.
mapfile -t data < <(find "$sim" -name 'coverage.dat' -type f | sort)
[ "${#data[@]}" -gt 0 ] || { echo "coverage: no coverage.dat under $sim" >&2; exit 1; }

# Only builds made by this suite are checked, so a build left from a removed
# configuration does not count as missing data.
missing=0
while IFS= read -r stamp; do
    dir=$(dirname "$stamp")
    if [ -z "$(find "$dir" -name coverage.dat -type f -print -quit)" ]; then
        echo "coverage: build $(basename "$dir") ran no simulation to the end" >&2
        missing=1
    fi
done < <(find "$sim" -name build.ok -newer "$out/rtl.before" | sort)

verilator_coverage --write "$out/merged.dat" "${data[@]}"

# The filter takes a single wildcard, and '*n*' keeps the line and branch
# types while dropping the user points, which go to a file of their own.
verilator_coverage --filter-type '*n*' --write-info "$out/coverage.info" "$out/merged.dat"
verilator_coverage --filter-type user --write-info "$out/user.info" "$out/merged.dat"

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

# Only the supervisor has a constrained-random test with event counts
events=()
[ "$block" = scu ] && events=(--events "$sim")

echo "coverage: merged ${#data[@]} data files of $block"
report=0
python3 scripts/coverage_report.py \
    --block "$block" \
    --info "$out/coverage.info" \
    --user "$out/user.info" \
    --waivers dv/coverage_waivers.txt \
    "${events[@]}" \
    --work "$out/report" || report=$?

if [ "$status" -ne 0 ]; then
    echo "coverage: figures exclude what the failing tests did not reach" >&2
    grep -E '^(FAILED|ERROR) dv/' "$out/pytest.log" | cut -c1-160 >&2 || true
fi
if [ -n "$changed" ]; then
    echo "coverage: RTL changed during the suite, figures mix versions of:" $changed >&2
fi
if [ "$missing" -ne 0 ] || [ "$status" -ne 0 ] || [ "$report" -ne 0 ] || [ -n "$changed" ]; then
    exit 1
fi
