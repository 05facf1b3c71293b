# =============================================================================
# test_top_random.py : pytest entry for the constrained-random top-level test
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

DEFAULT = (18, 1, 1, 1)
WIDE = (24, 1, 1, 1)

# Four seeds on the default build, one at W = 24 where the latency limit is specified, and
# seed 204, whose reference reset follows a stage entry in mid-traffic
RUNS = [(DEFAULT, 0x1C0FFEE), (DEFAULT, 0x2BADD1E), (DEFAULT, 0x3F00D5), (DEFAULT, 0x4C0DE),
        (WIDE, 0x5EED24), (DEFAULT, 204)]

# Other seeds and a build can be given for exploration, e.g. TKS_RANDOM_SEEDS=11,12,13
# and TKS_RANDOM_BUILD=24,1,1,1
if os.environ.get("TKS_RANDOM_SEEDS"):
    build = DEFAULT
    if os.environ.get("TKS_RANDOM_BUILD"):
        build = tuple(int(value) for value in os.environ["TKS_RANDOM_BUILD"].split(","))
    RUNS = [(build, int(seed, 0)) for seed in os.environ["TKS_RANDOM_SEEDS"].split(",")]


def build_name(build):
    width, diverse, chal, enc1 = build
    return f"top_w{width}_d{diverse}_c{chal}_e{enc1}"


@pytest.mark.parametrize("build,seed", RUNS,
                         ids=[f"{build_name(build)}-seed{seed:x}" for build, seed in RUNS])
def test_random(build, seed):
    width, diverse, chal, enc1 = build
    name = build_name(build)
    tks_sim.run(
        toplevel="tks_scu",
        sources=tks_sim.read_filelist("rtl/scu/tks_scu.f"),
        test_module="tb_random",
        build_name=name,
        parameters={"SAMPLE_W": width, "HAS_DIVERSE": diverse, "HAS_CHAL_RESP": chal,
                    "HAS_ENC1": enc1},
        testcase=["test_random"],
        seed=seed,
        test_dir=tks_sim.BUILD_ROOT / name / f"random_{seed:x}",
    )
