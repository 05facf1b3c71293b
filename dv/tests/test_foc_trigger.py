# =============================================================================
# test_foc_trigger.py : pytest entry for the tks_foc trigger tests
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

FILELIST = "rtl/foc/tks_foc.f"
WIDTH = 12


def build_name(width):
    return f"foc_w{width}"


def run_case(testcase, folder):
    name = build_name(WIDTH)
    tks_sim.run(
        toplevel="tks_foc",
        sources=tks_sim.read_filelist(FILELIST),
        includes=tks_sim.read_incdirs(FILELIST),
        test_module="tb_foc_trigger",
        build_name=name,
        parameters={"ADC_W": WIDTH},
        testcase=testcase,
        seed=0xF0C7,
        test_dir=tks_sim.BUILD_ROOT / name / folder,
    )


def test_trigger_period_changes():
    run_case("test_trigger_period_changes", "tb_foc_trigger")


def test_trigger_delay_lowered():
    run_case("test_trigger_delay_lowered", "tb_foc_trigger_lowered")


def test_stop_at_valley_with_set():
    run_case("test_stop_at_valley_with_set", "tb_foc_trigger_stop")


def test_trigger_write_cutoff():
    run_case("test_trigger_write_cutoff", "tb_foc_trigger_cutoff")


def test_trigger_after_leaving_running():
    run_case("test_trigger_after_leaving_running", "tb_foc_trigger_leave")


def test_restart_after_trip():
    run_case("test_restart_after_trip", "tb_foc_trigger_restart")
