# =============================================================================
# test_foc_deadband.py : builds and runs the dead-band unit testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import tks_sim  # noqa: E402

SOURCES = ["rtl/foc/tks_foc_pkg.sv", "rtl/foc/tks_foc_deadband.sv"]
SEEDS = [1, 2]


def run_deadband(monkeypatch, seed, testcase=None):
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join(
        [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))
    monkeypatch.setenv("TKS_DEADBAND_SEED", str(seed))
    test_dir = tks_sim.BUILD_ROOT / "foc_deadband" / f"run_{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    tks_sim.run(
        toplevel="tks_foc_deadband",
        sources=[str(tks_sim.SRC_ROOT / source) for source in SOURCES],
        includes=[str(tks_sim.SRC_ROOT / "rtl" / "common")],
        test_module="tb_foc_deadband",
        build_name="foc_deadband",
        testcase=testcase,
        seed=seed,
        test_dir=test_dir,
    )


@pytest.mark.parametrize("seed", SEEDS)
def test_foc_deadband(seed, monkeypatch):
    run_deadband(monkeypatch, seed)
