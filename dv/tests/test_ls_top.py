# =============================================================================
# test_ls_top.py : pytest entry for the tks_lockstep top-level tests
# =============================================================================

import json
import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402
from model.lockstep import progen  # noqa: E402

FILELIST = "rtl/lockstep/tks_lockstep.f"

# Shipped builds as SKEW, NSTATE, QUEUE_DEPTH, the other parameters at their defaults
BUILDS = [(2, 64, 12), (1, 32, 4), (4, 64, 12)]

MODULES = ["tb_ls_run", "tb_ls_faults"]


def build_name(build):
    skew, nstate, depth = build
    return f"ls_s{skew}_n{nstate}_q{depth}"


def parameters(build):
    """Verilator parameters of a build, with the nonzero STATE_RESET of the tests."""
    skew, nstate, depth = build
    return {"SKEW": skew, "NSTATE": nstate, "QUEUE_DEPTH": depth,
            "STATE_RESET": progen.state_reset_literal(progen.build_state_reset(nstate))}


def run_lockstep(build, module, testcase=None, seed=0x15C0DE, test_dir=None):
    """Build the lockstep top once per build and run one cocotb module on it.

    The parameters reach the testbench in TKS_LS_PARAMS, which it checks
    against HWCFG.
    """
    skew, nstate, depth = build
    name = build_name(build)
    os.environ["TKS_LS_PARAMS"] = json.dumps({"SKEW": skew, "NSTATE": nstate,
                                              "QUEUE_DEPTH": depth})
    tks_sim.run(
        toplevel="tks_lockstep",
        sources=tks_sim.read_filelist(FILELIST),
        includes=tks_sim.read_incdirs(FILELIST),
        test_module=module,
        build_name=name,
        parameters=parameters(build),
        testcase=testcase,
        seed=seed,
        test_dir=test_dir or tks_sim.BUILD_ROOT / name / module,
    )


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("build", BUILDS, ids=build_name)
def test_lockstep(build, module):
    run_lockstep(build, module)
