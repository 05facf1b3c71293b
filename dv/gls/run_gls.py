#!/usr/bin/env python3
# =============================================================================
# run_gls.py : Icarus run of a block's gate-level test
# =============================================================================

import argparse
import json
import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

from gls_watch import SUMMARY

REPO = Path(__file__).resolve().parents[2]
SEED = 12345


@dataclass
class Block:
    toplevel: str
    test_module: str
    filelist: str
    build_name: str
    environment: dict = field(default_factory=dict)
    # Summary entries that the netlist run must reproduce from the RTL run
    compared: tuple = ()


BLOCKS = {
    "scu": Block("tks_scu", "tb_gls_scu", "rtl/scu/tks_scu.f", "top_w18_d1_c1_e1",
                 {"TKS_TOP_BUILD": "top_w18_d1_c1_e1"}, ("latency", "stage_two")),
    "lockstep": Block("tks_lockstep", "tb_gls_lockstep", "rtl/lockstep/tks_lockstep.f",
                      "gls_lockstep_default", {},
                      ("trace_cycles", "trace_digest", "events", "steps", "registers")),
    "foc": Block("tks_foc", "tb_gls_foc", "rtl/foc/tks_foc.f", "gls_foc_default", {},
                 ("trace_cycles", "trace_digest", "accesses", "triggers", "sets")),
}


def environment(block):
    """The runner hands its own sys.path to the simulator as PYTHONPATH."""
    for path in (REPO / "dv" / "gls", REPO / "dv" / "tests", REPO / "dv"):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    return dict(block.environment)


def run_netlist(block, netlist, models, build):
    """Zero-delay Icarus run of the netlist, every flop starting from X."""
    # The netlist comes first so that it takes the picosecond default time
    # scale, before the cell models set their own.
    sources = [Path(netlist).resolve()] + [Path(model).resolve() for model in models]
    runner = get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel=block.toplevel,
        build_dir=build,
        timescale=("1ps", "1ps"),
        always=True,
        log_file=build / "build.log",
    )
    return runner.test(
        test_module=block.test_module,
        hdl_toplevel=block.toplevel,
        seed=SEED,
        build_dir=build,
        test_dir=build,
        extra_env=environment(block),
        results_xml=str(build / "results_gls.xml"),
        log_file=build / "sim.log",
    )


def run_rtl(block, build, test_dir):
    """The same test on the RTL with Verilator, for comparison with the netlist."""
    os.environ.update(environment(block))
    os.environ["TKS_BUILD"] = str(build)
    import tks_sim

    tks_sim.run(
        toplevel=block.toplevel,
        sources=tks_sim.read_filelist(block.filelist),
        includes=tks_sim.read_incdirs(block.filelist),
        test_module=block.test_module,
        build_name=block.build_name,
        test_dir=test_dir,
        seed=SEED,
    )


def read_summary(path):
    if not path.is_file():
        raise SystemExit(f"run_gls: the test wrote no summary at {path}")
    summary = json.loads(path.read_text())
    if summary.get("unknown_after_reset") != 0 or not summary.get("checked_edges"):
        raise SystemExit(f"run_gls: unknown outputs or no output checks in {path}")
    return summary


def main():
    parser = argparse.ArgumentParser(description="Run the gate-level test of a block.")
    parser.add_argument("--block", required=True, choices=sorted(BLOCKS))
    parser.add_argument("--netlist", help="flat Verilog netlist of the block")
    parser.add_argument("--models", nargs="+", default=[], help="cell Verilog models")
    parser.add_argument("--rtl", action="store_true", help="run the RTL with Verilator instead")
    parser.add_argument("--build", required=True, help="build and run folder")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    run_dir = build / "rtl_run" if args.rtl else build
    summary_path = run_dir / SUMMARY
    summary_path.unlink(missing_ok=True)

    if args.rtl:
        run_rtl(block, build, run_dir)
    else:
        missing = [path for path in [args.netlist] + args.models
                   if not path or not Path(path).is_file()]
        if missing or not args.models:
            raise SystemExit(f"run_gls: missing netlist or cell models {missing}")
        results = run_netlist(block, args.netlist, args.models, build)
        total, failed = get_results(results)
        if total == 0:
            raise SystemExit("run_gls: no test ran")
        if failed:
            raise SystemExit(f"run_gls: {failed} of {total} tests failed, see {build / 'sim.log'}")

    summary = read_summary(summary_path)
    print(json.dumps({key: value for key, value in summary.items() if key != "trace"}, indent=2))
    kind = "RTL" if args.rtl else "netlist"
    print(f"run_gls: {kind} run of {summary['cycles']} clock cycles "
          f"({summary['cycles_after_reset']} after reset), {summary['checked_edges']} edges "
          f"checked for unknown outputs, none found")

    # The RTL run is made first, so the netlist run can be held against it
    if not args.rtl:
        rtl_path = build / "rtl_run" / SUMMARY
        rtl_summary = read_summary(rtl_path)
        differ = [key for key in block.compared
                  if key not in summary or summary.get(key) != rtl_summary.get(key)]
        if differ:
            first = next((number for number, (got, want) in
                          enumerate(zip(summary.get("trace", []), rtl_summary.get("trace", [])))
                          if got != want), None)
            where = f", first trace difference in cycle {first}" if first is not None else ""
            raise SystemExit(f"run_gls: the netlist run differs from the RTL run in "
                             f"{', '.join(differ)}{where}")
        print(f"run_gls: the netlist run matches the RTL run in {', '.join(block.compared)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
