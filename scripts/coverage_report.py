#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL coverage figures from lcov, waivers, cover points
# =============================================================================

import argparse
import json
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90
WAIVER = re.compile(r'(?P<file>[\w.]+)\s+"(?P<first>[^"]+)"(?:\s+to\s+"(?P<last>[^"]+)")?'
                    r'\s+#\s*(?P<reason>\S.*)')
SUMMARY = re.compile(r"^\s*(?P<kind>lines|branches)\.+:\s*(?P<percent>[\d.]+)% "
                     r"\((?P<hit>\d+) of (?P<total>\d+) ", re.MULTILINE)
COVER = re.compile(r"`TKS_COVER\(\s*(\w+)")
COVER_LOOKBACK = 5


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Input
# -----------------------------------------------------------------------------

def read_info(path):
    """Line and branch points of an lcov file, as {source: {line: [counts]}}."""
    points = defaultdict(lambda: defaultdict(list))
    source = None
    for raw in Path(path).read_text().splitlines():
        tag, _, value = raw.partition(":")
        if tag == "SF":
            source = Path(value).name
        elif tag == "DA":
            line, count = value.split(",")[:2]
            points[source][int(line)].append(int(count))
        elif tag == "BRDA":
            line, _, _, count = value.split(",")
            points[source][int(line)].append(0 if count == "-" else int(count))
    return points


def read_waivers(path, rtl):
    """Waived spans as (file, first, last, reason), checked against the RTL."""
    waivers = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = WAIVER.fullmatch(text)
        if not match:
            raise CoverageError(f'{where}: expected \'file "first text" [to "last text"]  # reason\'')
        source = rtl.get(match["file"])
        if source is None:
            raise CoverageError(f"{where}: no file {match['file']} in the RTL folders")
        lines = source.read_text().splitlines()
        starts = [index for index, line in enumerate(lines, 1) if match["first"] in line]
        if len(starts) != 1:
            raise CoverageError(f'{where}: "{match["first"]}" is on {len(starts)} lines of '
                                f'{match["file"]}, expected exactly one')
        first = last = starts[0]
        if match["last"]:
            ends = [index for index, line in enumerate(lines[first:], first + 1)
                    if match["last"] in line]
            if not ends:
                raise CoverageError(f'{where}: no "{match["last"]}" after line {first}')
            last = ends[0]
        waivers.append((match["file"], first, last, match["reason"], where))

    spans = sorted(waivers)
    for before, after in zip(spans, spans[1:]):
        if before[0] == after[0] and after[1] <= before[2]:
            raise CoverageError(f"{after[4]}: overlaps the waiver at {before[4]}")
    return waivers


def read_events(root):
    """Random test event counts, summed over every random_events.json."""
    files = sorted(Path(root).rglob("random_events.json"))
    if not files:
        raise CoverageError(f"no random_events.json under {root}")
    totals = defaultdict(int)
    for path in files:
        try:
            record = json.loads(path.read_text())
            for name, count in record["events"].items():
                totals[name] += int(count)
        except (ValueError, KeyError, TypeError, AttributeError) as error:
            raise CoverageError(f"{path}: not a random event record ({error})") from error
    if not totals:
        raise CoverageError(f"no events in {len(files)} random_events.json files")
    return files, totals


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def marked_sources(rtl, waivers, folder):
    """Copies of the RTL with lcov exclusion markers on the waived spans."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    marks = defaultdict(dict)
    for name, first, last, _, _ in waivers:
        if first == last:
            marks[name][first] = "LCOV_EXCL_LINE"
        else:
            marks[name][first] = "LCOV_EXCL_START"
            marks[name][last] = "LCOV_EXCL_STOP"
    for source in rtl.values():
        lines = source.read_text().splitlines()
        for line, marker in marks[source.name].items():
            lines[line - 1] += f"  // {marker}"
        (folder / source.name).write_text("".join(line + "\n" for line in lines))


def lcov(*args):
    result = subprocess.run(["lcov", "--branch-coverage", *args], capture_output=True, text=True)
    return result.returncode, result.stdout + result.stderr


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def cover_points(user_info, rtl):
    """Hit counts of the TKS_COVER points, named from the source text."""
    points = []
    for name, lines in sorted(read_info(user_info).items()):
        text = rtl[name].read_text().splitlines()
        for line, counts in sorted(lines.items()):
            label = f"line {line}"
            for index in range(line - 1, max(line - 1 - COVER_LOOKBACK, -1), -1):
                found = COVER.search(text[index])
                if found:
                    label = found[1]
                    break
            points.append((name, label, sum(counts)))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True, help="line and branch lcov file")
    parser.add_argument("--user", required=True, help="cover point lcov file")
    parser.add_argument("--rtl", required=True, nargs="+", help="RTL source folders")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--events", required=True, help="folder searched for random_events.json")
    parser.add_argument("--work", required=True, help="folder for marked sources and lcov files")
    args = parser.parse_args()

    folders = [Path(folder).resolve() for folder in args.rtl]
    rtl = {source.name: source for folder in folders for source in sorted(folder.iterdir())
           if source.is_file()}
    work = Path(args.work).resolve()
    failed = False
    try:
        points = read_info(args.info)
        if not points:
            raise CoverageError(f"{args.info} holds no points")
        waivers = read_waivers(args.waivers, rtl)

        print("waivers:")
        for name, first, last, reason, where in waivers:
            waived = [count for line, counts in points[name].items() if first <= line <= last
                      for count in counts]
            if not waived:
                raise CoverageError(f"{where}: {name}:{first}-{last} holds no line or branch point")
            print(f"  {name}:{first}-{last}  {len(waived)} points, {sum(c > 0 for c in waived)} hit"
                  f"  ({reason})")

        # lcov applies its region filter only to C-like files, so the RTL
        # extensions are declared as such.
        marked_sources(rtl, waivers, work / "src")
        filtered = work / "filtered.info"
        status, output = lcov("--rc", "c_file_extensions=sv,svh", "--filter", "region,branch_region",
                              *(option for folder in folders for option in
                                ("--substitute", f"s#^\\Q{folder}/\\E#{work / 'src'}/#")),
                              "--add-tracefile", args.info, "--output-file", str(filtered))
        if status != 0:
            raise CoverageError(f"lcov could not apply the waivers:\n{output}")
        status, output = lcov("--list", str(filtered))
        print(output.split("Message summary")[0].rstrip())
        status, output = lcov("--summary", str(filtered), "--fail-under-lines", str(TARGET),
                              "--fail-under-branches", str(TARGET))
        figures = {match["kind"]: match for match in SUMMARY.finditer(output)}
        if set(figures) != {"lines", "branches"}:
            raise CoverageError(f"no line and branch summary from lcov:\n{output}")
        print("\nsummary after waivers (lcov --summary):")
        for kind in ("lines", "branches"):
            match = figures[kind]
            print(f"  {kind:9s} {match['percent']:>5s}%  {match['hit']} of {match['total']}"
                  f"  target {TARGET}%")
        if status != 0:
            print(f"coverage: below the {TARGET}% target", file=sys.stderr)
            failed = True

        print("\ncover points:")
        covers = cover_points(args.user, rtl)
        for name, label, count in covers:
            print(f"  {name:24s} {label:28s} {count:>9d}{'' if count else '  never hit'}")
        print(f"  {sum(count > 0 for _, _, count in covers)} of {len(covers)} hit")

        files, events = read_events(args.events)
        print(f"\nrandom test events ({len(files)} runs):")
        for name, count in sorted(events.items()):
            print(f"  {name:53s} {count:>9d}{'' if count else '  never seen'}")
        missing = [name for name, count in events.items() if count == 0]
        if missing:
            print(f"coverage: random test events never seen: {' '.join(sorted(missing))}",
                  file=sys.stderr)
            failed = True
    except (CoverageError, OSError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
