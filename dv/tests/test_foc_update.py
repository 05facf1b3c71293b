# =============================================================================
# test_foc_update.py : pytest entry for the tks_foc update test
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

FILELIST = "rtl/foc/tks_foc.f"
WIDTHS = [12, 10, 16]


def build_name(width):
    return f"foc_w{width}"


@pytest.mark.parametrize("width", WIDTHS)
def test_foc_update(width):
    name = build_name(width)
    tks_sim.run(
        toplevel="tks_foc",
        sources=tks_sim.read_filelist(FILELIST),
        includes=tks_sim.read_incdirs(FILELIST),
        test_module="tb_foc_update",
        build_name=name,
        parameters={"ADC_W": width},
        seed=0xF0C0 + width,
        test_dir=tks_sim.BUILD_ROOT / name / "tb_foc_update",
    )
