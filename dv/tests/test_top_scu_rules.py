# =============================================================================
# test_top_scu_rules.py : pytest entry for the crossing, reset and APB rule tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

DEFAULT = (18, 1, 1, 1)
WIDE = (24, 1, 1, 1)

GROUPS = {
    "in_flight": ["test_result_before_amplitude_condition",
                  "test_result_with_amplitude_condition",
                  "test_result_before_stale_condition", "test_result_with_stale_condition"],
    "not_ready": ["test_not_ready_with_fault_at_one_edge",
                  "test_not_ready_after_fault_one_edge_later"],
    "nmi": ["test_nmi_reference_reset_after_nmi",
            "test_nmi_reference_reset_with_entry_in_flight",
            "test_nmi_reference_reset_before_entry", "test_nmi_reference_reset_while_armed",
            "test_nmi_reference_reset_after_clear"],
    "nmi_system_reset": ["test_nmi_stage_rise_in_long_system_reset",
                         "test_nmi_stage_rise_after_reset_between_edges",
                         "test_nmi_stage_rise_after_reset_across_edge",
                         "test_nmi_system_reset_after_nmi",
                         "test_nmi_reference_reset_early_in_system_reset",
                         "test_nmi_reference_reset_late_in_system_reset",
                         "test_nmi_reference_reset_after_system_reset"],
    "apb_idle": ["test_prdata_zero_while_idle", "test_prdata_in_system_reads",
                 "test_prdata_zero_in_writes_and_refused_reads", "test_prdata_in_bridged_reads",
                 "test_prdata_back_to_back"],
}

RUNS = [(group, DEFAULT) for group in GROUPS] + [("in_flight", WIDE)]


def build_name(build):
    width, diverse, chal, enc1 = build
    return f"top_w{width}_d{diverse}_c{chal}_e{enc1}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("group,build", RUNS, ids=[f"{g}-{build_name(b)}" for g, b in RUNS])
def test_scu_rules(group, build):
    width, diverse, chal, enc1 = build
    name = build_name(build)
    tks_sim.run(
        toplevel="tks_scu",
        sources=tks_sim.read_filelist("rtl/scu/tks_scu.f"),
        test_module="tb_scu_rules",
        build_name=name,
        parameters={"SAMPLE_W": width, "HAS_DIVERSE": diverse, "HAS_CHAL_RESP": chal,
                    "HAS_ENC1": enc1},
        testcase=GROUPS[group],
        test_dir=tks_sim.BUILD_ROOT / name / f"rules_{group}",
    )
