# =============================================================================
# test_foc_trigger.py : pytest entry for the tks_foc trigger test
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

FILELIST = "rtl/foc/tks_foc.f"
WIDTH = 12


def build_name(width):
    return f"foc_w{width}"


def test_trigger_period_changes():
    name = build_name(WIDTH)
    tks_sim.run(
        toplevel="tks_foc",
        sources=tks_sim.read_filelist(FILELIST),
        includes=tks_sim.read_incdirs(FILELIST),
        test_module="tb_foc_trigger",
        build_name=name,
        parameters={"ADC_W": WIDTH},
        testcase="test_trigger_period_changes",
        seed=0xF0C7,
        test_dir=tks_sim.BUILD_ROOT / name / "tb_foc_trigger",
    )
