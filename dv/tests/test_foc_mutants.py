# =============================================================================
# test_foc_mutants.py : pytest entry for the foc mutant and meeting checks
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from test_foc_top import DEFAULT_WIDTH, build_name, run_foc  # noqa: E402

import tks_sim  # noqa: E402

# One cocotb testcase per entry, so a mutant run pays for its own check only
MUTANT_CASES = [
    "reset_quiet",
    "ctrl_refusals",
    "duty_updates_and_stop",
    "overcurrent_bounds",
    "hardware_trip_restart",
    "glitch_release",
    "voltage_compares",
    "decouple_off_rounding",
    "integrator_saturation",
]

MEET_CASES = [
    "enable_write_meets_trip",
    "two_causes_first_cycle",
]


def run_case(module, testcase):
    folder = tks_sim.BUILD_ROOT / build_name(DEFAULT_WIDTH) / f"{module}_{testcase}"
    run_foc(DEFAULT_WIDTH, module, testcase=testcase, test_dir=folder)


@pytest.mark.parametrize("testcase", MUTANT_CASES)
def test_foc_mutants(testcase):
    run_case("tb_foc_mutants", testcase)


@pytest.mark.parametrize("testcase", MEET_CASES)
def test_foc_meet(testcase):
    run_case("tb_foc_meet", testcase)
