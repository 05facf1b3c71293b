#!/usr/bin/env python3
# =============================================================================
# flow_report.py : synthesis and layout summary from the flow's JSON output
# =============================================================================

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

CHECKS = [(check, corner) for check in ("setup", "hold") for corner in ("WC", "BC")]
SYNTH_SIGNOFF = {("setup", "WC"), ("hold", "BC")}
WRAPPERS = ("tks_sync2", "tks_rst_sync", "tks_safe_and", "tks_safe_or")
FLOP = re.compile(r"^(DFF|SDF|DHL|DLL|ICG)")
WORST_COUNT = 10

# Sections that the timing scripts of a block must have written
REQUIRED = {
    "scu": ("tks__wrapper__flops__name:", "tks__crossing__endpoints__from:",
            "tks__reset_pin__slack__corner:"),
    "lockstep": ("tks__port_path__count",),
    "foc": ("tks__port_path__count",),
}
# Port-to-port paths that the layout must still time at both corners
LAYOUT_PATHS = {
    "foc": (("trip_ni", "pwm_high_o"), ("trip_ni", "pwm_low_o")),
}
# Clocks of the specification and their periods (ps): 333 MHz for the system
# clock of every block and 25 MHz for the supervisor's watchdog reference
CLOCKS = {
    "scu": {"clk_sys": 3000.0, "clk_ref": 40000.0},
    "lockstep": {"clk_i": 3000.0},
    "foc": {"clk_i": 3000.0},
}
# Runs whose late checks time the fall and rise of rst_sys_ni
RESET_PIN_RUNS = {"scu": ("top",)}
RUNS = {
    "scu": ("tks_cordic_atan2", "tks_rma_atan2", "tks_motion", "tks_enc_frontend",
            "tks_regfile", "top"),
}


class ReportError(Exception):
    pass


def load(path):
    try:
        return json.loads(Path(path).read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"{path}: {error}") from error


def fields(metrics, prefix, leaf=None):
    """Metrics under a prefix, keyed by their name:value fields. A leaf picks
    the metrics whose name ends in that plain part."""
    found = {}
    for name, value in metrics.items():
        if not name.startswith(prefix):
            continue
        parts = name[len(prefix):].split("__")
        if (leaf is None) == (":" not in parts[-1]) or (leaf and parts[-1] != leaf):
            continue
        found[tuple(part.split(":", 1)[1] for part in parts if ":" in part)] = value
    return found


def worst_rows(metrics, signoff, problems):
    """Worst slack per clock, with the failing signoff checks as problems."""
    worst = defaultdict(dict)
    for check, corner in CHECKS:
        for (found_corner, clock), slack in fields(metrics, f"tks__timing__{check}__ws__").items():
            if found_corner == corner:
                worst[clock][(check, corner)] = None if slack == "none" else float(slack)
    if not worst:
        problems.append("no worst slack metrics")
    rows = {}
    for clock, slacks in worst.items():
        for key in CHECKS:
            if key not in slacks:
                problems.append(f"no {key[0]} result for {clock} at {key[1]}")
            elif slacks[key] is not None and slacks[key] < 0 and key in signoff:
                problems.append(f"{key[0]} fails on {clock} at {key[1]} ({slacks[key]:.1f} ps)")
        rows[clock] = [slacks.get(key, "missing") for key in CHECKS]
    return rows


def print_worst(rows):
    print(f"  {'Clock':<8} " + " ".join(f"{check + ' ' + corner:>10}" for check, corner in CHECKS))
    for clock, slacks in rows.items():
        cells = [f"{'no paths' if slack is None else slack:>10}" if not isinstance(slack, float)
                 else f"{slack:>10.1f}" for slack in slacks]
        print(f"  {clock:<8} " + " ".join(cells))


def print_liberty(metrics, problems):
    libraries = fields(metrics, "tks__liberty__")
    if not libraries:
        problems.append("no Liberty metrics")
    for (corner,), files in sorted(libraries.items()):
        print(f"  {corner}")
        for name in files.split():
            print(f"    {name}")


def rtl_name(point):
    # A netlist pin such as u_bridge/req_q[3]$_DFFE_PN0P_/QN becomes
    # u_bridge.req_q[3]. Ports keep their name.
    if "/" not in point:
        return point
    cell = re.sub(r"\$_[A-Z0-9_]+_$", "", point.rsplit("/", 1)[0])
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


# -----------------------------------------------------------------------------
# Synthesis summary
# -----------------------------------------------------------------------------

def unit_of(module, top):
    if module.lstrip("\\") == top:
        return "top level"
    base, _, path = module.lstrip("\\").partition("$")
    scopes = [scope for scope in path.split(".")[1:] if not scope.startswith("g_")]
    if not scopes:
        raise ReportError(f"module {module} carries no instance path")
    return base if len(scopes) == 1 and base in WRAPPERS else scopes[0]


def check_clocks(block, metrics, problems, label, whole=True):
    """Every clock at its specified period, and in a whole design every
    specified clock present."""
    periods = {clock: float(period) for (clock,), period in
               fields(metrics, "tks__clock__period__").items()}
    if not periods:
        problems.append(f"{label}: no clock period metrics")
    for clock, period in sorted(periods.items()):
        if clock not in CLOCKS[block]:
            problems.append(f"{label}: clock {clock} is not a clock of the specification")
        elif abs(period - CLOCKS[block][clock]) > 0.5:
            problems.append(f"{label}: {clock} has a period of {period:.1f} ps, the "
                            f"specification's is {CLOCKS[block][clock]:.1f} ps")
    if whole:
        for clock in sorted(set(CLOCKS[block]) - set(periods)):
            problems.append(f"{label}: no clock {clock}")
        for clock in sorted(set(CLOCKS[block]) & set(periods)):
            if metrics.get(f"tks__timing__setup__ws__corner:WC__clock:{clock}", "none") == "none":
                problems.append(f"{label}: no timed setup path to {clock} at WC")


def check_constraints(metrics, problems, label):
    if "tks__check_setup__issue_count" not in metrics:
        problems.append(f"{label}: no check_setup result")
    problems += [f"{label}: check_setup: {line}" for _, line in
                 sorted(fields(metrics, "tks__check_setup__issue__").items())]
    if not metrics.get("tks__port_delay__ports"):
        problems.append(f"{label}: no port delay check")
    problems += [f"{label}: {line}" for _, line in
                 sorted(fields(metrics, "tks__port_delay__issue__").items())]


def print_reset_pin(metrics, problems, label):
    slacks = fields(metrics, "tks__reset_pin__slack__")
    if set(slacks) != {("WC",), ("BC",)}:
        problems.append(f"{label}: no rst_sys_ni fall check at both corners")
        return
    skews = fields(metrics, "tks__reset_pin__rise_skew__")
    if set(skews) != {("WC",), ("BC",)}:
        problems.append(f"{label}: no rst_sys_ni rise check at both corners")
        return
    print(f"rst_sys_ni fall to the D pins of the {metrics['tks__reset_pin__flops']} flops it "
          f"clears, slack against the minimum low time (ps): "
          f"WC {slacks[('WC',)]:.1f}, BC {slacks[('BC',)]:.1f}")
    print(f"rst_sys_ni rise at the request flop's set pin after the first stage's D pin "
          f"(ps, at most 0): WC {skews[('WC',)]:.1f}, BC {skews[('BC',)]:.1f}")
    for (corner,), slack in slacks.items():
        if slack < 0:
            problems.append(f"{label}: rst_sys_ni fall misses the minimum low time at {corner}")
    for (corner,), skew in skews.items():
        if skew > 0:
            problems.append(f"{label}: rst_sys_ni rise reaches the request flop after the first "
                            f"stage at {corner}")


def synth_summary(block, build, problems):
    stat = load(build / "timing/stat.json")
    metrics = load(build / "timing/timing.json")
    if metrics.get("tks__timing__complete") != 1:
        raise ReportError(f"{build / 'timing/timing.json'}: static timing did not finish")
    for prefix in REQUIRED[block]:
        if not any(name.startswith(prefix) for name in metrics):
            problems.append(f"no {prefix.strip('_:')} metrics")

    # Cells per unit, from Yosys stat -json
    top = f"tks_{block}"
    total = stat["design"]["num_cells"]
    local = {name: module["num_cells"] for name, module in stat["modules"].items()}
    if len(local) > 1 and sum(local.values()) != total:
        raise ReportError(f"module counts add up to {sum(local.values())}, design total is {total}")
    flops = sum(count for cell, count in stat["design"].get("num_cells_by_type", {}).items()
                if FLOP.match(cell))
    units = defaultdict(int)
    for module, count in local.items():
        units[unit_of(module, top) if len(local) > 1 else "top level"] += count
    print(f"Cells, {'hierarchical' if len(local) > 1 else 'flat'} synthesis: {total}, "
          f"flops: {flops}")
    for unit, count in sorted(units.items(), key=lambda item: -item[1]):
        print(f"  {unit:<24} {count:>7} {100.0 * count / total:>5.1f}%")

    # Kept wrappers
    wrappers = fields(metrics, "tks__wrapper__flops__")
    for (name,), count in wrappers.items():
        gates = metrics[f"tks__wrapper__gates__name:{name}"]
        if not (gates >= 1 if name.endswith(("_and", "_or")) else count >= 2):
            problems.append(f"wrapper {name} did not survive synthesis")
    if wrappers:
        print(f"\nKept wrappers: {len(wrappers)} checked")

    # Crossings
    for (start, end), count in fields(metrics, "tks__crossing__endpoints__").items():
        print(f"Crossing endpoints from {start} to {end}: {count}")
    ends = fields(metrics, "tks__crossing__unlisted__", "end")
    for key, start in fields(metrics, "tks__crossing__unlisted__", "start").items():
        problems.append(f"crossing without max delay: {rtl_name(start)} -> {rtl_name(ends[key])}")

    # Paths through the block, port to port
    through = fields(metrics, "tks__port_path__slack__")
    if through:
        print("\nPort-to-port paths, worst setup slack at WC (ps)")
        for (start, end), slack in sorted(through.items()):
            print(f"  {start:<28} {end:<28} {slack:>8.1f}")

    # Constraint check
    for _, name in sorted(fields(metrics, "tks__check_setup__accepted__").items()):
        print(f"Accepted as unconstrained, fed only by a reset synchronizer: {name}")
    check_constraints(metrics, problems, "synthesis")
    check_clocks(block, metrics, problems, "synthesis")

    if any(name.startswith("tks__reset_pin__") for name in metrics):
        print_reset_pin(metrics, problems, "synthesis")

    print("\nLiberty files per corner")
    print_liberty(metrics, problems)
    print("\nWorst slack (ps)")
    print_worst(worst_rows(metrics, SYNTH_SIGNOFF, problems))

    # Worst setup paths, one per start and end register
    starts = fields(metrics, "tks__timing__setup__path__", "from")
    ends = fields(metrics, "tks__timing__setup__path__", "to")
    paths = [(key[0], float(slack), starts[key], ends[key])
             for key, slack in fields(metrics, "tks__timing__setup__path__", "slack").items()]
    for (clock,), count in fields(metrics, "tks__timing__setup__path_count__").items():
        if count != sum(path[0] == clock for path in paths):
            problems.append(f"{count} setup paths of {clock} announced, "
                            f"{sum(path[0] == clock for path in paths)} found")
    for clock in sorted({path[0] for path in paths}):
        print(f"\nWorst setup paths at WC, {clock}, one per register pair")
        print_pairs(path for path in paths if path[0] == clock)
    failing = [path for path in paths if path[1] < 0]
    print(f"\nFailing setup endpoints at WC: {len(failing)}")
    print_pairs(failing)


# -----------------------------------------------------------------------------
# Layout summary
# -----------------------------------------------------------------------------

def nickname_of(block, run):
    return f"tks_{block}" if run == "top" else f"tks_{block}_{run}"


def final_layout(block, build, run):
    return build / f"results/asap7/{nickname_of(block, run)}/base/6_final.gds"


def pnr_summary(block, build, runs, problems):
    print(f"Layout runs in {build}")
    print(f"  {'Run':<18} {'Cells':>7} {'Area um2':>10} {'Util %':>7} "
          + " ".join(f"{check + ' ' + corner:>10}" for check, corner in CHECKS)
          + f" {'DRC':>5} {'Unrouted':>8} {'Minutes':>8}")
    libraries = {}
    for run in runs:
        nickname = nickname_of(block, run)
        try:
            metrics = load(build / f"{run}.json")
            route = load(build / f"logs/asap7/{nickname}/base/5_2_route.json")
            wall = load(build / f"{run}.wall.json")["seconds"]
            values = [metrics[f"tks__design__{name}"]
                      for name in ("instance__count", "instance__area", "utilization", "unrouted")]
            drc = route["detailedroute__route__drc_errors"]
        except (KeyError, ReportError) as error:
            problems.append(f"{run}: {error}")
            print(f"  {run:<18} missing")
            continue
        cells, area, utilization, unrouted = values
        layout = final_layout(block, build, run)
        if not layout.is_file() or not layout.with_suffix(".odb").is_file():
            problems.append(f"{run}: no routed layout {layout} with its database")
        run_problems = []
        rows = worst_rows(metrics, set(CHECKS), run_problems)
        problems += [f"{run}: {problem}" for problem in run_problems]
        worst = []
        for index in range(len(CHECKS)):
            slacks = [row[index] for row in rows.values() if isinstance(row[index], float)]
            worst.append(f"{min(slacks):>10.1f}" if slacks else f"{'-':>10}")
        if drc:
            problems.append(f"{run}: {drc} router DRC violations")
        if unrouted:
            problems.append(f"{run}: {unrouted} unrouted nets")
        print(f"  {run:<18} {cells:>7} {area:>10.1f} {utilization:>7.1f} {' '.join(worst)} "
              f"{drc:>5} {unrouted:>8} {wall / 60:>8.1f}")
        libraries[run] = metrics
        check_constraints(metrics, problems, run)
        check_clocks(block, metrics, problems, run, whole=run == "top")

    for run, metrics in libraries.items():
        print(f"\nWorst slack of {run} (ps)")
        print_worst(worst_rows(metrics, set(), []))
        print(f"Liberty files of {run} per corner")
        print_liberty(metrics, problems)
        if block in LAYOUT_PATHS:
            print_layout_paths(block, run, metrics, problems)
        if run in RESET_PIN_RUNS.get(block, ()):
            print_reset_pin(metrics, problems, run)

    print("\nRouted layouts")
    for run in runs:
        layout = final_layout(block, build, run)
        print(f"  {run:<18} {layout if layout.is_file() else 'none'}")


def print_layout_paths(block, run, metrics, problems):
    slacks = defaultdict(dict)
    for check, corner in CHECKS:
        for (found_corner, start, end), slack in \
                fields(metrics, f"tks__port_path__{check}__").items():
            if found_corner == corner:
                slacks[(start, end)][(check, corner)] = float(slack)
    for pair in LAYOUT_PATHS[block]:
        for key in CHECKS:
            if key not in slacks.get(pair, {}):
                problems.append(f"{run}: no {key[0]} path {pair[0]} -> {pair[1]} at {key[1]}")
    for pair, found in slacks.items():
        for (check, corner), slack in found.items():
            if slack < 0:
                problems.append(f"{run}: {check} fails on {pair[0]} -> {pair[1]} at {corner} "
                                f"({slack:.1f} ps)")
    print(f"Port-to-port paths of {run}, worst slack (ps)")
    print(f"  {'From':<14} {'To':<14} "
          + " ".join(f"{check + ' ' + corner:>10}" for check, corner in CHECKS))
    for (start, end), found in sorted(slacks.items()):
        cells = [f"{found[key]:>10.1f}" if key in found else f"{'-':>10}" for key in CHECKS]
        print(f"  {start:<14} {end:<14} " + " ".join(cells))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True, choices=sorted(REQUIRED))
    parser.add_argument("--synth", type=Path, help="build folder of synth.sh")
    parser.add_argument("--pnr", type=Path, help="build folder of pnr.sh")
    parser.add_argument("--runs", nargs="+")
    args = parser.parse_args()
    if not (args.synth or args.pnr):
        parser.error("give --synth, --pnr or both")

    problems = []
    try:
        if args.synth:
            synth_summary(args.block, args.synth, problems)
        if args.pnr:
            if args.synth:
                print()
            runs = args.runs or RUNS.get(args.block)
            if not runs:
                raise ReportError(f"no layout runs of block {args.block}")
            pnr_summary(args.block, args.pnr, runs, problems)
    except (KeyError, TypeError, ValueError, ReportError) as error:
        print(f"flow_report: {error!r}" if isinstance(error, KeyError) else f"flow_report: {error}",
              file=sys.stderr)
        return 2

    if problems:
        print("\nflow_report: " + "\nflow_report: ".join(problems), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
