# =============================================================================
# test_foc_system.py : pytest entry for the tks_foc system tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

FILELIST = "rtl/foc/tks_foc.f"
DEFAULT_WIDTH = 12
OTHER_WIDTHS = [10, 16]

MODULES = ["tb_foc_budget", "tb_foc_regs", "tb_foc_modes"]

# Subset run at the other shipped widths
SMOKE = {
    "tb_foc_budget": ["budget_update_latency", "budget_digital_trip", "budget_dead_time"],
    "tb_foc_regs": ["reset_values", "range_checks"],
    "tb_foc_modes": ["every_mode_running"],
}


def build_name(width):
    return f"foc_w{width}"


def run_foc(width, module, testcase=None, seed=0xF0C, folder=None):
    name = build_name(width)
    tks_sim.run(
        toplevel="tks_foc",
        sources=tks_sim.read_filelist(FILELIST),
        includes=tks_sim.read_incdirs(FILELIST),
        test_module=module,
        build_name=name,
        parameters={"ADC_W": width},
        testcase=testcase,
        seed=seed,
        test_dir=tks_sim.BUILD_ROOT / name / (folder or module),
    )


def test_motor():
    run_foc(DEFAULT_WIDTH, "tb_foc_motor")


@pytest.mark.parametrize("module", MODULES)
def test_system(module):
    run_foc(DEFAULT_WIDTH, module)


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("width", OTHER_WIDTHS)
def test_system_smoke(width, module):
    run_foc(width, module, SMOKE[module], 0xF0C + width, f"{module}_smoke")
