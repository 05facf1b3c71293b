# =============================================================================
# test_compare.py : builds and runs the compare unit testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import tks_sim  # noqa: E402

RTL = tks_sim.SRC_ROOT / "rtl" / "lockstep"
SOURCES = [str(RTL / name) for name in
           ("tks_ls_pkg.sv", "tks_ls_comparator.sv", "tks_ls_compare.sv")]

# Default aux width and both ends of its range
AUX_WIDTHS = (8, 1, 32)


@pytest.mark.parametrize("aux_width", AUX_WIDTHS)
def test_compare_unit(aux_width, monkeypatch):
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join(
        [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))
    tks_sim.run(
        toplevel="tks_ls_compare",
        sources=SOURCES,
        test_module="tb_compare",
        build_name=f"ls_compare_aux{aux_width}",
        parameters={"AUX_OUT_W": aux_width},
        includes=[str(tks_sim.SRC_ROOT / "rtl" / "common")],
    )
