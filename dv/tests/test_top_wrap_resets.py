# =============================================================================
# test_top_wrap_resets.py : pytest entry for the wrap and reset tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

DEFAULT = (18, 1, 1, 1)

GROUPS = {
    "sequence_wrap": ["test_sequence_wrap"],
    "backup_reset": ["test_system_reset_never_delays_backup_reset"],
    "reset_stretch": ["test_reset_stretch_while_clock_stopped"],
    "short_reset": ["test_short_system_reset_while_armed"],
    "reset_pulse_pairs": ["test_reset_pulse_pairs_while_armed"],
}


def build_name(build):
    width, diverse, chal, enc1 = build
    return f"top_w{width}_d{diverse}_c{chal}_e{enc1}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("group", list(GROUPS))
def test_wrap_resets(group):
    width, diverse, chal, enc1 = DEFAULT
    name = build_name(DEFAULT)
    tks_sim.run(
        toplevel="tks_scu",
        sources=tks_sim.read_filelist("rtl/scu/tks_scu.f"),
        test_module="tb_wrap_resets",
        build_name=name,
        parameters={"SAMPLE_W": width, "HAS_DIVERSE": diverse, "HAS_CHAL_RESP": chal,
                    "HAS_ENC1": enc1},
        testcase=GROUPS[group],
        test_dir=tks_sim.BUILD_ROOT / name / f"wrap_{group}",
    )
