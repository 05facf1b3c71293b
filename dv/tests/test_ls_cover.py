# =============================================================================
# test_ls_cover.py : pytest entry for the directed lockstep coverage tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_ls_checks import BUILDS, build_name, run_checks  # noqa: E402


# The default build with forceable diff vectors, shared with the forced
# comparator tests of the checks entry
def test_lockstep_cover():
    run_checks(BUILDS[0], "tb_ls_cover", forceable=True)


# Each build has its own counter saturation branch
@pytest.mark.parametrize("build", BUILDS[1:], ids=build_name)
def test_lockstep_counter_limits(build):
    run_checks(build, "tb_ls_cover", "test_counters_saturate_and_wrap")
