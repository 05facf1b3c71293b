# =============================================================================
# test_run_atan2.py : builds and runs the atan2 unit testbench
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path.insert(0, str(DV))

import tks_sim  # noqa: E402
from model.scu import atan2_model as model  # noqa: E402

RTL = tks_sim.SRC_ROOT / "rtl" / "scu"
FILELIST = "rtl/scu/tks_atan2.f"

LATENCY_VARIABLE = "TKS_ATAN2_LATENCY"

TOPLEVELS = {
    "cordic": "tks_cordic_atan2",
    "rma": "tks_rma_atan2",
}


def channel_sources(channel):
    """Sources of one channel, from the file list once it exists."""
    if (tks_sim.SRC_ROOT / FILELIST).exists():
        return tks_sim.read_filelist(FILELIST)

    cordic_stages = sorted(path.name for path in RTL.glob("tks_cordic_*.sv")
                           if path.name not in ("tks_cordic_pkg.sv", "tks_cordic_atan2.sv"))
    if channel == "cordic":
        names = ["tks_cordic_pkg.sv", *cordic_stages, "tks_cordic_atan2.sv"]
    else:
        names = ["tks_cordic_pkg.sv", "tks_rma_pkg.sv", "tks_tblpoly.sv"]
        if (RTL / "tks_delay.sv").exists():
            names.append("tks_delay.sv")
        names.append("tks_rma_atan2.sv")

    missing = [name for name in names if not (RTL / name).exists()]
    assert not missing, f"missing sources: {', '.join(missing)}"
    return [str(RTL / name) for name in names]


def prepare_environment(monkeypatch):
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join(
        [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))


@pytest.mark.parametrize("width", model.WIDTHS)
@pytest.mark.parametrize("channel", sorted(TOPLEVELS))
def test_atan2_unit(channel, width, monkeypatch):
    prepare_environment(monkeypatch)
    parameters = {"SAMPLE_W": width}
    if channel == "rma":
        parameters["LATENCY"] = model.cordic_latency(width)

    tks_sim.run(
        toplevel=TOPLEVELS[channel],
        sources=channel_sources(channel),
        test_module="test_atan2_unit",
        build_name=f"atan2_{channel}_w{width}",
        parameters=parameters,
    )


@pytest.mark.parametrize("width, padding", [(16, 0), (18, 1)])
def test_rma_short_delay(width, padding, monkeypatch):
    """RMA channel with the delay line empty or one stage long."""
    prepare_environment(monkeypatch)
    latency = model.rma_params(width).raw_latency + padding
    monkeypatch.setenv(LATENCY_VARIABLE, str(latency))

    tks_sim.run(
        toplevel=TOPLEVELS["rma"],
        sources=channel_sources("rma"),
        test_module="test_atan2_unit",
        build_name=f"atan2_rma_w{width}_l{latency}",
        parameters={"SAMPLE_W": width, "LATENCY": latency},
        testcase=["random_with_gaps", "reset_under_traffic"],
    )
