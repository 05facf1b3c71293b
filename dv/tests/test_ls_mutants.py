# =============================================================================
# test_ls_mutants.py : pytest entry for the lockstep checks added for mutants
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_ls_checks import BUILDS, build_name, run_checks  # noqa: E402

import pytest  # noqa: E402

MODULES = ["tb_ls_mutants"]


# The default build only, shared with the register and ordering checks
@pytest.mark.parametrize("module", MODULES)
@pytest.mark.parametrize("build", BUILDS[:1], ids=build_name)
def test_lockstep_mutants(build, module):
    run_checks(build, module)
