# =============================================================================
# test_foc_rotate.py : builds and runs the rotator unit testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import tks_sim  # noqa: E402

SOURCES = ["rtl/foc/tks_foc_pkg.sv", "rtl/foc/tks_foc_rotate.sv"]
BUILD_NAME = "foc_rotate"

SEEDS = [1, 2]


def run_rotator(monkeypatch, testcase, seed, vectors=None):
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join(
        [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))
    monkeypatch.setenv("TKS_ROTATE_SEED", str(seed))
    if vectors is not None:
        monkeypatch.setenv("TKS_ROTATE_VECTORS", str(vectors))
    test_dir = tks_sim.BUILD_ROOT / BUILD_NAME / f"{testcase}_{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    tks_sim.run(
        toplevel="tks_foc_rotate",
        sources=[str(tks_sim.SRC_ROOT / source) for source in SOURCES],
        includes=[str(tks_sim.SRC_ROOT / "rtl" / "common")],
        test_module="tb_foc_rotate",
        build_name=BUILD_NAME,
        testcase=testcase,
        seed=seed,
        test_dir=test_dir,
    )


def test_rotator_back_to_back(monkeypatch):
    run_rotator(monkeypatch, "test_back_to_back", SEEDS[0])


@pytest.mark.parametrize("seed", SEEDS[1:])
def test_rotator_random_gaps(monkeypatch, seed):
    run_rotator(monkeypatch, "test_random_gaps", seed, vectors=8000)


def test_rotator_flush(monkeypatch):
    run_rotator(monkeypatch, "test_flush", SEEDS[0])


def test_rotator_corners(monkeypatch):
    run_rotator(monkeypatch, "test_corners", SEEDS[0])
