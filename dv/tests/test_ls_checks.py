# =============================================================================
# test_ls_checks.py : pytest entry for the lockstep register and ordering checks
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

# Shipped builds as SKEW, NSTATE, QUEUE_DEPTH. The names and parameters are those
# of the other lockstep entry, so both share one Verilator build per configuration.
BUILDS = [(2, 64, 12), (1, 32, 4), (4, 64, 12)]

MODULES = ["tb_ls_regs", "tb_ls_order", "tb_ls_protect", "tb_ls_reset", "tb_ls_budget"]


def build_name(build):
    skew, nstate, depth = build
    return f"ls_s{skew}_n{nstate}_q{depth}"


def parameters(build):
    skew, nstate, depth = build
    return {"SKEW": skew, "NSTATE": nstate, "QUEUE_DEPTH": depth,
            "STATE_RESET": progen.state_reset_literal(progen.build_state_reset(nstate))}


FORCEABLE = """`verilator_config
forceable -module "tks_ls_comparator" -var "diff"
"""


def forceable_config(folder):
    """Verilator configuration that makes the comparators' diff vectors forceable."""
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / "forceable.vlt"
    path.write_text(FORCEABLE)
    return str(path)


def run_checks(build, module, testcase=None, forceable=False):
    skew, nstate, depth = build
    name = build_name(build) + ("_force" if forceable else "")
    os.environ["TKS_LS_PARAMS"] = json.dumps({"SKEW": skew, "NSTATE": nstate,
                                              "QUEUE_DEPTH": depth})
    os.environ["TKS_LS_FORCEABLE"] = "1" if forceable else "0"
    sources = tks_sim.read_filelist(FILELIST)
    if forceable:
        sources.insert(0, forceable_config(tks_sim.BUILD_ROOT / name))
    tks_sim.run(
        toplevel="tks_lockstep",
        sources=sources,
        includes=tks_sim.read_incdirs(FILELIST),
        test_module=module,
        build_name=name,
        parameters=parameters(build),
        testcase=testcase,
        seed=0x15C4EC,
        test_dir=tks_sim.BUILD_ROOT / name / module,
    )


@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("build", BUILDS, ids=build_name)
def test_lockstep_checks(build, module):
    run_checks(build, module)


# Forced comparator bits need a build with forceable diff vectors, so these tests
# run on a build of their own at the default parameters
FORCED = ["test_selftest_fails_on_stuck_comparator", "test_comparators_disagree"]


def test_lockstep_forced_comparators():
    run_checks(BUILDS[0], "tb_ls_protect", FORCED, forceable=True)
