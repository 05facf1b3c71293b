#!/usr/bin/env python3
# =============================================================================
# run_gls.py : Icarus run of the gate-level test
# =============================================================================

import argparse
import json
import os
import sys
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
TEST_MODULE = "tb_gls"
TOPLEVEL = "tks_scu"
BUILD_NAME = "top_w18_d1_c1_e1"
SEED = 12345


def environment():
    """The runner hands its own sys.path to the simulator as PYTHONPATH."""
    for path in (REPO / "dv" / "gls", REPO / "dv" / "tests", REPO / "dv"):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    return {"TKS_TOP_BUILD": BUILD_NAME}


def run_netlist(netlist, models, build):
    """Zero-delay Icarus run of the netlist, every flop starting from X."""
    # The netlist comes first so that it takes the picosecond default time
    # scale, before the cell models set their own.
    sources = [Path(netlist).resolve()] + [Path(model).resolve() for model in models]
    runner = get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel=TOPLEVEL,
        build_dir=build,
        timescale=("1ps", "1ps"),
        always=True,
        log_file=build / "build.log",
    )
    return runner.test(
        test_module=TEST_MODULE,
        hdl_toplevel=TOPLEVEL,
        seed=SEED,
        build_dir=build,
        test_dir=build,
        extra_env=environment(),
        results_xml=str(build / "results_gls.xml"),
        log_file=build / "sim.log",
    )


def run_rtl(build, test_dir):
    """The same test on the RTL with Verilator, for comparison with the netlist."""
    os.environ.update(environment())
    os.environ["TKS_BUILD"] = str(build)
    import tks_sim

    tks_sim.run(
        toplevel=TOPLEVEL,
        sources=tks_sim.read_filelist("rtl/scu/tks_scu.f"),
        test_module=TEST_MODULE,
        build_name=BUILD_NAME,
        test_dir=test_dir,
        seed=SEED,
    )


def main():
    parser = argparse.ArgumentParser(description="Run the gate-level test.")
    parser.add_argument("--netlist", help="flat Verilog netlist of tks_scu")
    parser.add_argument("--models", nargs="+", default=[], help="cell Verilog models")
    parser.add_argument("--rtl", action="store_true", help="run the RTL with Verilator instead")
    parser.add_argument("--build", required=True, help="build and run folder")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    run_dir = build / "rtl_run" if args.rtl else build
    summary_path = run_dir / "gls_summary.json"
    summary_path.unlink(missing_ok=True)

    if args.rtl:
        run_rtl(build, run_dir)
    else:
        missing = [path for path in [args.netlist] + args.models
                   if not path or not Path(path).is_file()]
        if missing or not args.models:
            raise SystemExit(f"run_gls: missing netlist or cell models {missing}")
        results = run_netlist(args.netlist, args.models, build)
        total, failed = get_results(results)
        if total == 0:
            raise SystemExit("run_gls: no test ran")
        if failed:
            raise SystemExit(f"run_gls: {failed} of {total} tests failed, see {build / 'sim.log'}")

    if not summary_path.is_file():
        raise SystemExit(f"run_gls: the test wrote no summary at {summary_path}")
    summary = json.loads(summary_path.read_text())
    if summary.get("unknown_after_reset") != 0 or not summary.get("checked_edges"):
        raise SystemExit(f"run_gls: unknown outputs or no output checks in {summary_path}")
    print(json.dumps(summary, indent=2))
    print(f"run_gls: {summary['clk_sys_cycles']} clk_sys cycles "
          f"({summary['clk_sys_cycles_after_reset']} after reset), "
          f"{summary['clk_ref_cycles']} clk_ref cycles, {summary['checked_edges']} clk_sys edges "
          f"checked for unknown outputs, none found")
    return 0


if __name__ == "__main__":
    sys.exit(main())
