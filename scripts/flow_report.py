#!/usr/bin/env python3
# =============================================================================
# flow_report.py : synthesis and layout summary of the OpenROAD flow
# =============================================================================

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

WRAPPERS = ("tks_sync2", "tks_rst_sync", "tks_safe_and", "tks_safe_or")
CHECKS = [(check, corner) for check in ("setup", "hold") for corner in ("WC", "BC")]
SYNTH_SIGNOFF = {("setup", "WC"), ("hold", "BC")}
RUNS = ("tks_cordic_atan2", "tks_rma_atan2", "tks_motion", "tks_enc_frontend",
        "tks_regfile", "top")
WORST_COUNT = 10


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Yosys statistics
# -----------------------------------------------------------------------------

STAT_SKIP = [
    re.compile(r"^$"),
    re.compile(r"^Found gzip magic in file .*"),
    re.compile(r"^\d+\. Printing statistics\.$"),
    re.compile(r"^\s+\+-+(Local )?Count(, excluding| including) submodules\.$"),
    re.compile(r"^\s+\|\s+\+-(Local )?Area(, excluding| including) submodules\.$"),
    re.compile(r"^\s+\|\s+\|\s*$"),
    re.compile(r"^\s+Chip area for (top )?module '.*': [\d.]+$"),
    re.compile(r"^\s+of which used for sequential elements: [\d.]+ \([\d.]+%\)$"),
]
STAT_SECTION = re.compile(r"^=== (.+) ===$")
STAT_ROW = re.compile(r"^\s+(\d+|-)\s+(-|[\d.]+(?:E[+-]\d+)?)\s+(\S.*)$")


def read_stat(path):
    local = {}
    total = None
    section = None
    with open(path) as stat:
        for number, line in enumerate(stat, 1):
            line = line.rstrip("\n")
            match = STAT_SECTION.match(line)
            if match:
                section = match.group(1)
                continue
            match = STAT_ROW.match(line)
            if match and section is not None:
                count, label = match.group(1), match.group(3).strip()
                if count == "-":
                    continue
                if section == "design hierarchy":
                    if total is None:
                        total = (label, int(count))
                elif label == "cells":
                    local[section] = int(count)
                continue
            if any(pattern.match(line) for pattern in STAT_SKIP):
                continue
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if not local:
        raise ReportError(f"{path}: no cell statistics found")
    # A flat netlist has no hierarchy section
    if total is None:
        if len(local) != 1:
            raise ReportError(f"{path}: several modules but no hierarchy total")
        total = next(iter(local.items()))
    if sum(local.values()) != total[1]:
        raise ReportError(f"{path}: module counts add up to {sum(local.values())}, "
                          f"hierarchy total is {total[1]}")
    return local, total


def unit_of(module, top):
    if module.lstrip("\\") == top.lstrip("\\"):
        return "top level"
    base, _, path = module.partition("$")
    scopes = [scope for scope in path.split(".")[1:] if not scope.startswith("g_")]
    if not scopes:
        raise ReportError(f"module {module} carries no instance path")
    if len(scopes) == 1 and base in WRAPPERS:
        return base
    return scopes[0]


# -----------------------------------------------------------------------------
# Timing records of synth.sh and pnr.sh
# -----------------------------------------------------------------------------

def read_records(path):
    records = defaultdict(list)
    ended = False
    with open(path) as lines:
        for number, line in enumerate(lines, 1):
            fields = line.rstrip("\n").split("\t")
            kind = fields[0]
            if ended:
                raise ReportError(f"{path}:{number}: line after end: {line.strip()}")
            if kind == "end" and len(fields) == 1:
                ended = True
            elif kind == "wrapper" and len(fields) == 4:
                records[kind].append((fields[1], int(fields[2]), int(fields[3])))
            elif kind == "crossing" and len(fields) == 4:
                records[kind].append((fields[1], fields[2], int(fields[3])))
            elif kind == "unlisted" and len(fields) == 3:
                records[kind].append((fields[1], fields[2]))
            elif kind == "none" and len(fields) == 4:
                records["worst"].append((*fields[1:4], None))
            elif kind == "worst" and len(fields) in (5, 7):
                records[kind].append((*fields[1:4], float(fields[4])))
            elif kind == "path" and len(fields) == 7:
                records[kind].append((fields[3], float(fields[4]), fields[5], fields[6]))
            elif kind in ("cells", "unrouted") and len(fields) == 2:
                records[kind] = int(fields[1])
            elif kind in ("area", "utilization") and len(fields) == 2:
                records[kind] = float(fields[1])
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
    if not ended:
        raise ReportError(f"{path}: truncated, static timing did not finish")
    return records


def worst_table(records, signoff, problems):
    worst = {(check, corner, clock): slack for check, corner, clock, slack in records["worst"]}
    clocks = list(dict.fromkeys(clock for _, _, clock in worst))
    if not clocks:
        problems.append("no worst slack records")
    rows = []
    for clock in clocks:
        row = []
        for check, corner in CHECKS:
            if (check, corner, clock) not in worst:
                problems.append(f"no {check} result for {clock} at {corner}")
                row.append(f"{'missing':>10}")
                continue
            slack = worst[(check, corner, clock)]
            row.append(f"{'no paths':>10}" if slack is None else f"{slack:>10.1f}")
            if slack is not None and slack < 0 and (check, corner) in signoff:
                problems.append(f"{check} fails on {clock} at {corner} ({slack:.1f} ps)")
        rows.append(f"  {clock:<8} " + " ".join(row))
    return rows


def rtl_name(point):
    # A netlist pin such as u_bridge/req_q[3]$_DFFE_PN0P_/QN becomes
    # u_bridge.req_q[3]. Ports keep their name.
    if "/" not in point:
        return point
    cell = point.rsplit("/", 1)[0]
    cell = re.sub(r"\$_[A-Z0-9_]+_$", "", cell)
    return cell.replace("/", ".")


def register(point):
    return re.sub(r"(\[\d+\])+$", "", rtl_name(point))


def print_pairs(paths):
    pairs = {}
    for clock, slack, start, end in sorted(paths, key=lambda path: path[1]):
        key = (register(start), register(end))
        if key not in pairs:
            pairs[key] = [slack, 0, clock]
        pairs[key][1] += 1
    for (start, end), (slack, count, clock) in list(pairs.items())[:WORST_COUNT]:
        bits = "bit " if count == 1 else "bits"
        print(f"  {slack:>8.1f}  {clock:<7} {count:>4} {bits}  {start} -> {end}")
    return pairs


# -----------------------------------------------------------------------------
# Synthesis summary
# -----------------------------------------------------------------------------

def synth_summary(build, problems):
    stat = build / "reports/asap7/tks_scu/base/synth_stat.txt"
    local, (top, total) = read_stat(stat)
    records = read_records(build / "timing/records.txt")
    reset_data = set(open(build / "timing/reset_data_pins.txt").read().split())
    setup_issues = []
    for line in open(build / "timing/check_setup.rpt"):
        line = line.strip()
        if line.startswith("u_") and line in reset_data:
            print(f"Left to the placed design, fed only by a reset synchronizer: {line}")
        elif line and not re.match(r"Warning: There (is|are) \d+ unconstrained endpoints?\.$", line):
            setup_issues.append(line)
    problems += [f"check_setup: {line}" for line in setup_issues]

    units = defaultdict(int)
    modules = defaultdict(set)
    for module, count in local.items():
        unit = unit_of(module, top)
        units[unit] += count
        modules[unit].add(module.partition("$")[0])

    # Cells per unit
    kept = [unit for unit in units if unit != "top level" and unit not in WRAPPERS]
    print(f"Cells, {'hierarchical' if kept else 'flat'} synthesis: {total}")
    print(f"  {'Unit':<16} {'Modules':<48} {'Cells':>7} {'Share':>6}")
    for unit, count in sorted(units.items(), key=lambda item: -item[1]):
        names = ", ".join(sorted(modules[unit]))
        print(f"  {unit:<16} {names:<48} {count:>7} {100.0 * count / total:>5.1f}%")

    # Kept wrappers
    if not records["wrapper"]:
        problems.append("no wrapper records")
    for name, flops, gates in records["wrapper"]:
        survived = gates >= 1 if name.endswith(("_and", "_or")) else flops >= 2
        if not survived:
            problems.append(f"wrapper {name} did not survive synthesis")
    print(f"\nKept wrappers: {len(records['wrapper'])} checked")

    # Crossings
    crossings = {(start, end): count for start, end, count in records["crossing"]}
    for pair in (("clk_sys", "clk_ref"), ("clk_ref", "clk_sys")):
        if pair not in crossings:
            problems.append(f"no crossing record from {pair[0]} to {pair[1]}")
        else:
            print(f"Crossing endpoints from {pair[0]} to {pair[1]}: {crossings[pair]}")
    for start, end in records["unlisted"]:
        problems.append(f"crossing without max delay: {rtl_name(start)} -> {rtl_name(end)}")

    print("\nWorst slack (ps)")
    print(f"  {'Clock':<8} " + " ".join(f"{check + ' ' + corner:>10}" for check, corner in CHECKS))
    print("\n".join(worst_table(records, SYNTH_SIGNOFF, problems)))

    # Worst setup paths, one per start and end register
    for clock in ("clk_sys", "clk_ref"):
        print(f"\nWorst setup paths at WC, {clock}, one per register pair")
        print_pairs(path for path in records["path"] if path[0] == clock)
    failing = [path for path in records["path"] if path[1] < 0]
    print(f"\nFailing setup endpoints at WC: {len(failing)}")
    print_pairs(failing)


# -----------------------------------------------------------------------------
# Layout summary
# -----------------------------------------------------------------------------

LOG_TIME = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                      r"Peak memory: (\d+)KB")


def run_usage(logs):
    seconds = 0.0
    peak = 0
    for log in logs.glob("*.log"):
        for match in LOG_TIME.finditer(log.read_text(errors="replace")):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
    return seconds, peak


def pnr_summary(build, runs, problems):
    print(f"Layout runs in {build}")
    header = (f"  {'Run':<18} {'Cells':>7} {'Area um2':>10} {'Util %':>7} "
              + " ".join(f"{check + ' ' + corner:>10}" for check, corner in CHECKS)
              + f" {'DRC':>5} {'Unrouted':>8} {'Minutes':>8} {'Peak GB':>8}")
    print(header)
    for run in runs:
        nickname = "tks_scu" if run == "top" else f"tks_scu_{run}"
        try:
            records = read_records(build / f"{run}.records")
            route = build / f"logs/asap7/{nickname}/base/5_2_route.json"
            drc = json.loads(route.read_text()).get("detailedroute__route__drc_errors")
            if drc is None:
                raise ReportError(f"{route}: no DRC count")
        except (OSError, ValueError, ReportError) as error:
            problems.append(f"{run}: {error}")
            print(f"  {run:<18} missing")
            continue
        for kind in ("cells", "area", "utilization", "unrouted"):
            if kind not in records:
                problems.append(f"{run}: no {kind} record")
                records[kind] = 0
        worst = {(check, corner): None for check, corner in CHECKS}
        run_problems = []
        worst_table(records, set(CHECKS), run_problems)
        problems += [f"{run}: {problem}" for problem in run_problems]
        for check, corner, _, slack in records["worst"]:
            if slack is not None and (worst[(check, corner)] is None
                                      or slack < worst[(check, corner)]):
                worst[(check, corner)] = slack
        if drc:
            problems.append(f"{run}: {drc} router DRC violations")
        if records["unrouted"]:
            problems.append(f"{run}: {records['unrouted']} unrouted nets")
        seconds, peak = run_usage(build / f"logs/asap7/{nickname}/base")
        slacks = " ".join(f"{'-':>10}" if slack is None else f"{slack:>10.1f}"
                          for slack in worst.values())
        print(f"  {run:<18} {records['cells']:>7} {records['area']:>10.1f} "
              f"{records['utilization']:>7.1f} {slacks} {drc:>5} {records['unrouted']:>8} "
              f"{seconds / 60:>8.1f} {peak / 2**20:>8.2f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", type=Path, help="build folder of synth.sh")
    parser.add_argument("--pnr", type=Path, help="build folder of pnr.sh")
    parser.add_argument("--runs", nargs="+", default=RUNS)
    args = parser.parse_args()
    if not (args.synth or args.pnr):
        parser.error("give --synth, --pnr or both")

    problems = []
    try:
        if args.synth:
            synth_summary(args.synth, problems)
        if args.pnr:
            if args.synth:
                print()
            pnr_summary(args.pnr, args.runs, problems)
    except (OSError, ValueError, ReportError) as error:
        print(f"flow_report: {error}", file=sys.stderr)
        return 2

    if problems:
        print("\nflow_report: " + "\nflow_report: ".join(problems), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
