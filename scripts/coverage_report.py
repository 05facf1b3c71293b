#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL coverage figures from lcov tracefiles
# =============================================================================

import argparse
import json
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
REPO = Path(__file__).resolve().parents[1]
WAIVER = re.compile(r'(?P<file>[\w./]+)\s+"(?P<first>[^"]+)"(?:\s+to\s+"(?P<last>[^"]+)")?'
                    r'\s+#\s*(?P<reason>\S.*)')
COVER = re.compile(r"`TKS_COVER\(\s*(\w+)")
COVER_LOOKBACK = 5

# Cover points that a block cannot reach, by file and name, with the reason.
# They are listed apart and left out of the count, and a hit fails the report.
UNREACHABLE_COVERS = {
    "lockstep": {
        ("tks_ram_1r1w.sv", "c_collision"):
            "the checkpoint reads the shadow state only in RESTORE, when nothing writes it "
            "(a_restore_no_write in tks_ls_checkpoint.sv)",
    },
}


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Tracefiles
# -----------------------------------------------------------------------------

def read_tracefile(path):
    """Records of an lcov tracefile as {source: {tag: [values]}}."""
    records = defaultdict(lambda: defaultdict(list))
    source = None
    for raw in Path(path).read_text().splitlines():
        tag, _, value = raw.partition(":")
        if tag == "SF":
            source = Path(value).resolve()
        elif tag != "end_of_record" and source is not None:
            records[source][tag].append(value)
    if not records:
        raise CoverageError(f"{path} holds no source records")
    return records


def totals(records):
    """Line and branch totals from the LF, LH, BRF and BRH records."""
    sums = {}
    for tag in ("LF", "LH", "BRF", "BRH"):
        sums[tag] = sum(int(value) for fields in records.values() for value in fields[tag])
    if not sums["LF"]:
        raise CoverageError("the tracefile counts no lines")
    return sums


def points(fields):
    """Hit counts of each line, from its DA and BRDA records."""
    counts = defaultdict(list)
    for value in fields["DA"]:
        line, count = value.split(",")[:2]
        counts[int(line)].append(int(count))
    for value in fields["BRDA"]:
        line, _, _, count = value.split(",")
        counts[int(line)].append(0 if count == "-" else int(count))
    return counts


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------

def read_waivers(path, block, sources):
    """Waived spans of the block's sources, each anchored to source text."""
    waivers = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = WAIVER.fullmatch(text)
        if not match:
            raise CoverageError(f'{where}: expected \'file "first text" [to "last text"]  # reason\'')
        source = (REPO / match["file"]).resolve()
        folder = Path(match["file"]).parts[:2]
        if len(folder) != 2 or folder[0] != "rtl" or not source.is_file():
            raise CoverageError(f"{where}: no RTL file {match['file']}")
        # Waivers of another block, and of common files this block does not use
        if folder[1] not in (block, "common") or source not in sources:
            continue
        lines = source.read_text().splitlines()
        starts = [index for index, line in enumerate(lines, 1) if match["first"] in line]
        if len(starts) != 1:
            raise CoverageError(f'{where}: "{match["first"]}" is on {len(starts)} lines, '
                                f"expected exactly one")
        first = last = starts[0]
        if match["last"]:
            ends = [index for index, line in enumerate(lines[first:], first + 1)
                    if match["last"] in line]
            if not ends:
                raise CoverageError(f'{where}: no "{match["last"]}" after line {first}')
            last = ends[0]
        waived = [count for line, counts in points(sources[source]).items()
                  if first <= line <= last for count in counts]
        if not waived:
            raise CoverageError(f"{where}: lines {first} to {last} hold no line or branch point")
        waivers.append((source, first, last, match["reason"], waived))

    spans = sorted(waivers, key=lambda waiver: waiver[:2])
    for before, after in zip(spans, spans[1:]):
        if before[0] == after[0] and after[1] <= before[2]:
            raise CoverageError(f"{path}: waivers of {after[0].name} overlap at line {after[1]}")
    return waivers


def apply_waivers(info, waivers, work):
    """Tracefile without the waived spans, through lcov's exclusion markers."""
    shutil.rmtree(work / "src", ignore_errors=True)
    substitutes = []
    marks = defaultdict(dict)
    for source, first, last, _, _ in waivers:
        markers = ["LCOV_EXCL_LINE"] if first == last else ["LCOV_EXCL_START", "LCOV_EXCL_STOP"]
        for line, marker in zip((first, last), markers):
            marks[source][line] = marker
    for source, lines_marked in marks.items():
        copy = work / "src" / source.relative_to(REPO)
        copy.parent.mkdir(parents=True, exist_ok=True)
        lines = source.read_text().splitlines()
        for line, marker in lines_marked.items():
            lines[line - 1] += f"  // {marker}"
        copy.write_text("".join(line + "\n" for line in lines))
        substitutes += ["--substitute", f"s#^\\Q{source}\\E$#{copy}#"]

    # lcov applies its region filter only to C-like files, so the RTL
    # extensions are declared as such.
    filtered = work / "filtered.info"
    result = subprocess.run(
        ["lcov", "--branch-coverage", "--rc", "c_file_extensions=sv,svh",
         "--filter", "region,branch_region", *substitutes,
         "--add-tracefile", str(info), "--output-file", str(filtered)],
        capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(f"lcov could not apply the waivers:\n{result.stdout}{result.stderr}")
    return filtered


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def cover_points(user_info):
    """Hit counts of the TKS_COVER points, named from the source text."""
    found = []
    for source, fields in sorted(read_tracefile(user_info).items()):
        text = source.read_text().splitlines()
        for line, counts in sorted(points(fields).items()):
            label = f"line {line}"
            for index in range(line - 1, max(line - 1 - COVER_LOOKBACK, -1), -1):
                match = COVER.search(text[index])
                if match:
                    label = match[1]
                    break
            found.append((source.name, label, sum(counts)))
    return found


def random_events(root):
    """Random test event counts, summed over every random_events.json."""
    files = sorted(Path(root).rglob("random_events.json"))
    if not files:
        raise CoverageError(f"no random_events.json under {root}")
    events = defaultdict(int)
    for path in files:
        try:
            for name, count in json.loads(path.read_text())["events"].items():
                events[name] += int(count)
        except (ValueError, KeyError, TypeError, AttributeError) as error:
            raise CoverageError(f"{path}: not a random event record ({error})") from error
    if not events:
        raise CoverageError(f"no events in {len(files)} random_events.json files")
    return files, events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True)
    parser.add_argument("--info", required=True, type=Path, help="line and branch tracefile")
    parser.add_argument("--user", required=True, type=Path, help="cover point tracefile")
    parser.add_argument("--waivers", required=True, type=Path)
    parser.add_argument("--events", type=Path, help="folder searched for random_events.json")
    parser.add_argument("--work", required=True, type=Path)
    args = parser.parse_args()

    failed = False
    try:
        sources = read_tracefile(args.info)
        waivers = read_waivers(args.waivers, args.block, sources)
        print("waivers:")
        for source, first, last, reason, waived in waivers:
            print(f"  {source.name}:{first}-{last}  {len(waived)} points, "
                  f"{sum(count > 0 for count in waived)} hit  ({reason})")

        args.work.mkdir(parents=True, exist_ok=True)
        figures = totals(read_tracefile(apply_waivers(args.info, waivers, args.work)))
        print("\nsummary after waivers (lcov tracefile):")
        for kind, found, hit in (("lines", "LF", "LH"), ("branches", "BRF", "BRH")):
            percent = 100.0 * figures[hit] / figures[found] if figures[found] else 0.0
            print(f"  {kind:9s} {percent:5.1f}%  {figures[hit]} of {figures[found]}  target {TARGET:.0f}%")
            if percent < TARGET:
                print(f"coverage: {kind} below the {TARGET:.0f}% target", file=sys.stderr)
                failed = True

        print("\ncover points:")
        covers = cover_points(args.user)
        unreachable = UNREACHABLE_COVERS.get(args.block, {})
        missing = sorted(set(unreachable) - {(name, label) for name, label, _ in covers})
        if missing:
            raise CoverageError(f"unreachable cover points not in the tracefile: {missing}")
        counted = [cover for cover in covers if cover[:2] not in unreachable]
        for name, label, count in counted:
            print(f"  {name:24s} {label:28s} {count:>9d}{'' if count else '  never hit'}")
        print(f"  {sum(count > 0 for _, _, count in counted)} of {len(counted)} hit")
        for name, label, count in covers:
            if (name, label) in unreachable:
                print(f"  left out: {name} {label}, {unreachable[name, label]}")
                if count:
                    print(f"coverage: {label} of {name} was hit {count} times, but is listed as "
                          f"unreachable", file=sys.stderr)
                    failed = True

        if args.events:
            files, events = random_events(args.events)
            print(f"\nrandom test events ({len(files)} runs):")
            for name, count in sorted(events.items()):
                print(f"  {name:53s} {count:>9d}{'' if count else '  never seen'}")
            missing = sorted(name for name, count in events.items() if count == 0)
            if missing:
                print(f"coverage: random test events never seen: {' '.join(missing)}",
                      file=sys.stderr)
                failed = True
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
