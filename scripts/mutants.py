#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Deliberate test bugs.

draw: picks lines with shuf (half control, half datapath) and appends rows to
      the table of the block, dv/mutants/BLOCK.tsv. Existing rows are never
      redrawn.
run:  applies each row whose unit is enabled to a copy of the sources and runs
      its catching test. A mutant is killed only when its build succeeded and
      the test failed. A build error or a wall-clock time-out is no kill.
relocate: sets the line column of every row to where its old text is now, in
      the table of the block or, without --block, in every table.

A row is found by its old text, the stripped line, and where that text occurs
more than once the occurrence nearest the recorded line is taken.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import filelist

REPO = Path(__file__).resolve().parents[1]
TABLES = REPO / "dv" / "mutants"
BUILD = Path(os.environ.get("TKS_BUILD", REPO / "build")) / "mutants"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "ci", "waiver"]
TIMEOUT_S = 900
MAX_WAIVED = 2

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("'0", "'1"),
]

ASSERTION = re.compile(r"`TKS_(ASSERT|COVER)|\bassert\s+property|\bcover\s+property")
CONTROL = re.compile(
    r"\bif\b|\bcase\b|state|valid|ready|enable|fault|cause|kick|armed|lock|key|"
    r"count|toggle|req|ack|err|tick|window|stage|refuse|timeout")
SKIP = re.compile(
    r"^\s*(//|`|localparam|parameter|input|output|logic|import|module|endmodule|"
    r"typedef|function|endfunction|task|assert|cover|\w+:\s*(assert|cover))|TKS_ASSERT|TKS_COVER|"
    r"\$error|\$fatal|\$display")


def table_path(block):
    return TABLES / f"{block}.tsv"


def unit_files(block):
    sources, _ = filelist.read(f"rtl/{block}/tks_{block}.f", REPO)
    return [name for name in sources if name.endswith(".sv") and not name.endswith("_pkg.sv")]


def first_operator(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old in code:
            return old, new
    return None


def candidates(block):
    pools = {"control": [], "data": []}
    for name in unit_files(block):
        depth = 0
        for number, text in enumerate((REPO / name).read_text().splitlines(), start=1):
            # Assertion macros may span lines; none of their lines is logic
            if depth or ASSERTION.search(text):
                start = ASSERTION.search(text).start() if not depth else 0
                depth += text[start:].count("(") - text[start:].count(")")
                depth = max(depth, 0)
                continue
            if SKIP.search(text) or not text.strip():
                continue
            if first_operator(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pools[kind].append(f"{name}:{number}")
    return pools


def read_table(block):
    table = table_path(block)
    if not table.exists():
        return []
    with table.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(block, rows):
    table = table_path(block)
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(block, count, tests):
    rows = read_table(block)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pools = candidates(block)
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for kind in ("control", "data"):
        pool = [item for item in pools[kind] if item not in taken]
        picked = subprocess.run(
            ["shuf", "-n", str(count // 2)], input="\n".join(pool) + "\n",
            capture_output=True, text=True, check=True).stdout.split()
        for item in picked:
            name, number = item.rsplit(":", 1)
            text = (REPO / name).read_text().splitlines()[int(number) - 1]
            old, new = first_operator(text)
            unit = Path(name).stem
            rows.append({
                "id": str(next_id), "file": name, "line": number, "kind": kind,
                "old": text.strip(), "new": text.replace(old, new, 1).strip(),
                "test": tests.get(unit, ""), "ci": "no", "waiver": "",
            })
            next_id += 1
    write_table(block, rows)


def locate(row, lines):
    """Index of the row's old text in lines, nearest the recorded line."""
    recorded = int(row["line"]) - 1
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        raise RuntimeError(f"mutant {row['id']}: text of {row['file']}:{row['line']} is gone")
    return min(found, key=lambda index: (abs(index - recorded), index))


def apply(row, root):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def relocate(block):
    rows = read_table(block)
    lost = 0
    for row in rows:
        try:
            line = locate(row, (REPO / row["file"]).read_text().splitlines()) + 1
        except RuntimeError as error:
            print(error, file=sys.stderr)
            lost += 1
            continue
        if line != int(row["line"]):
            print(f"mutant {row['id']:>2} {row['file']}:{row['line']} moved to line {line}")
            row["line"] = str(line)
    write_table(block, rows)
    return 1 if lost else 0


def run_one(block, row):
    work = BUILD / block / f"m{int(row['id']):02d}"
    shutil.rmtree(work, ignore_errors=True)
    source = work / "src"
    shutil.copytree(REPO / "rtl", source / "rtl")
    try:
        line = apply(row, source)
    except RuntimeError as error:
        print(error, file=sys.stderr)
        return "text-gone"
    if line != int(row["line"]):
        print(f"mutant {row['id']:>2} found at {row['file']}:{line}, "
              f"table says {row['line']}", flush=True)

    # Every mutant build shares one compiler cache, so only the model files
    # that the mutation changed are compiled again.
    env = dict(os.environ, TKS_SRC_ROOT=str(source), TKS_BUILD=str(work / "build"))
    env.setdefault("CCACHE_DIR", str(BUILD.parent / "ccache"))
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
            cwd=REPO, env=env, capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout"
    (work / "pytest.log").write_text(result.stdout + result.stderr)
    built = any((work / "build").glob("*/build.ok"))
    if not built:
        return "build-error"
    # Exit status 1 is pytest's for failed tests, the others are errors
    if result.returncode == 1:
        return "killed"
    return "survived" if result.returncode == 0 else f"pytest-status-{result.returncode}"


def run(block, only_ci=True):
    rows = read_table(block)
    if not rows:
        print(f"mutants: no rows in {table_path(block)}", file=sys.stderr)
        return 1
    waived = [row for row in rows if row["waiver"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived, at most {MAX_WAIVED} allowed", file=sys.stderr)
        return 1
    failures = 0
    # Rows proved equivalent are checked by scripts/equiv.sh instead
    selected = [row for row in rows if (row["ci"] == "yes" or not only_ci)
                and not row["waiver"].startswith("proved")]
    jobs = int(os.environ.get("JOBS") or len(os.sched_getaffinity(0)))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(block, row), selected))
    for row, outcome in zip(selected, outcomes):
        waived = row["waiver"].startswith("waived")
        print(f"mutant {row['id']:>2} {row['file']}:{row['line']} {outcome}"
              + (" (waived)" if waived and outcome != "killed" else ""))
        if outcome != "killed" and not waived:
            failures += 1
    proved = sum(row["waiver"].startswith("proved") for row in rows)
    pending = len(rows) - len(selected) - proved
    print(f"mutants: {len(selected)} run, {failures} not killed, {proved} proved equivalent, "
          f"{pending} not yet in CI")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("draw", "run", "relocate"))
    parser.add_argument("--block", help="block whose table is used")
    parser.add_argument("--all", action="store_true", help="run rows not yet in CI as well")
    parser.add_argument("--count", type=int, help="rows to draw")
    parser.add_argument("tests", nargs="*", metavar="UNIT=TEST", help="catching test of a unit")
    args = parser.parse_args()

    if args.command == "relocate":
        blocks = [args.block] if args.block else sorted(path.stem for path in TABLES.glob("*.tsv"))
        return max((relocate(block) for block in blocks), default=0)
    if not args.block:
        parser.error(f"{args.command} needs --block")
    if not (REPO / "rtl" / args.block / f"tks_{args.block}.f").exists():
        print(f"mutants: no file list of block {args.block}", file=sys.stderr)
        return 1
    if args.command == "run":
        return run(args.block, only_ci=not args.all)
    if not args.count:
        parser.error("draw needs --count")
    draw(args.block, args.count, dict(item.split("=", 1) for item in args.tests))
    return 0


if __name__ == "__main__":
    sys.exit(main())
