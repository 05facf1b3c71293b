# =============================================================================
# test_foc_top.py : pytest entry for the tks_foc top-level tests
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(HERE))

import tks_sim  # noqa: E402

FILELIST = "rtl/foc/tks_foc.f"
DEFAULT_WIDTH = 12
WIDTHS = [12, 10, 16]

# Cocotb modules, each with its smoke subset for the other widths
MODULES = {
    "tb_foc_pwm": ["test_duty_double_256", "test_min_pulse_double"],
    "tb_foc_protect": ["test_trip_overcurrent", "test_trip_hardware",
                       "test_overcurrent_in_stray_set"],
    "tb_foc_reset": ["test_reset_mid_update", "test_first_cycle_access"],
}


def build_name(width):
    return f"foc_w{width}"


def run_foc(width, module, testcase=None, seed=1, test_dir=None):
    """Build the top once per ADC_W and run one cocotb module on it."""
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
        test_dir=test_dir or tks_sim.BUILD_ROOT / name / module,
    )


@pytest.mark.parametrize("module", sorted(MODULES))
def test_foc_full(module):
    run_foc(DEFAULT_WIDTH, module)


@pytest.mark.parametrize("module", sorted(MODULES))
@pytest.mark.parametrize("width", [width for width in WIDTHS if width != DEFAULT_WIDTH])
def test_foc_smoke(width, module):
    run_foc(width, module, testcase=MODULES[module])
