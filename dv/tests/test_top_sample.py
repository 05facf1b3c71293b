# =============================================================================
# test_top_sample.py : builds and runs the sample-path top-level tests
# =============================================================================

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
sys.path[:0] = [str(DV), str(HERE)]

import tks_sim  # noqa: E402

DEFAULT = (18, 1, 1, 1)
WIDE = (24, 1, 1, 1)
SINGLE_ENCODER = (18, 1, 1, 0)

# -----------------------------------------------------------------------------
# Test items, one simulation each
# -----------------------------------------------------------------------------

ITEMS = [
    (DEFAULT, "test_ready_follows_reset"),
    (DEFAULT, "test_throughput_back_to_back"),
    (DEFAULT, "test_throughput_random_gaps"),
    (DEFAULT, "test_angle_wrap_both_directions"),
    (DEFAULT, "test_trim_and_amplitude_window"),
    (DEFAULT, "test_top_level_corners"),
    (DEFAULT, "test_speed_filter_limit_k0_forward"),
    (DEFAULT, "test_speed_filter_limit_k0_reverse"),
    (DEFAULT, "test_speed_filter_limit_k15_forward"),
    (DEFAULT, "test_speed_filter_limit_k15_reverse"),
    (DEFAULT, "test_slow_speed_k15_forward"),
    (DEFAULT, "test_slow_speed_k15_reverse"),
    (DEFAULT, "test_ratio_creep_and_align"),
    (DEFAULT, "test_injected_disagreement_trips"),
    (DEFAULT, "test_align_refused_on_saturated_difference"),
    (DEFAULT, "test_stale_gap_then_resume"),
    (DEFAULT, "test_stale_limit_boundary"),
    (DEFAULT, "test_invalid_limit_boundary"),
    (DEFAULT, "test_invalid_samples_do_not_restart_stale"),
    (DEFAULT, "test_position_overflow_edges"),
    (DEFAULT, "test_commands_read_back"),
    (DEFAULT, "test_encoder_disable_and_enable"),
    (DEFAULT, "test_reference_lost_on_system_clock_cause"),
    (DEFAULT, "test_door_zone_edges"),
    (DEFAULT, "test_zone_center_moves_between_landings"),
    (DEFAULT, "test_zone_center_complement_upset"),
    (DEFAULT, "test_align_while_armed_then_upset"),
    (DEFAULT, "test_system_reset_mid_stream"),
    (DEFAULT, "test_reference_reset_mid_stream"),
    (WIDE, "test_top_level_corners"),
    (WIDE, "test_trip_latency_amplitude"),
    (WIDE, "test_trip_latency_stale"),
    (WIDE, "test_trip_latency_overspeed_forward"),
    (WIDE, "test_trip_latency_overspeed_reverse"),
    (WIDE, "test_trip_latency_door_zone"),
    (WIDE, "test_trip_latency_position_overflow"),
    (WIDE, "test_trip_latency_disagreement"),
    (SINGLE_ENCODER, "test_ready_follows_reset"),
    (SINGLE_ENCODER, "test_injected_disagreement_trips"),
    (SINGLE_ENCODER, "test_same_encoder_random_pairs"),

    # same-encoder check at other widths (builds outside the shipped list)
    ((10, 1, 1, 0), "test_same_encoder_random_pairs"),
    ((16, 1, 1, 0), "test_same_encoder_random_pairs"),
    ((24, 1, 1, 0), "test_same_encoder_random_pairs"),
]


def build_name(build):
    width, diverse, chal, enc1 = build
    return f"top_w{width}_d{diverse}_c{chal}_e{enc1}"


@pytest.mark.parametrize("build,testcase", ITEMS,
                         ids=[f"{build_name(build)}-{name}" for build, name in ITEMS])
def test_top_sample(build, testcase, monkeypatch):
    # The cocotb runner exits the process on a failed test while PYTEST_CURRENT_TEST
    # is set, so the variable is cleared and tks_sim.run reports the failure.
    monkeypatch.delenv("PYTEST_CURRENT_TEST", raising=False)
    name = build_name(build)
    monkeypatch.setenv("TKS_TOP_BUILD", name)
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join(
        [str(HERE), str(DV), os.environ.get("PYTHONPATH", "")]))

    width, diverse, chal, enc1 = build
    tks_sim.run(
        toplevel="tks_scu",
        sources=tks_sim.read_filelist("rtl/scu/tks_scu.f"),
        test_module="tb_sample",
        build_name=name,
        parameters={
            "SAMPLE_W": width,
            "HAS_DIVERSE": diverse,
            "HAS_CHAL_RESP": chal,
            "HAS_ENC1": enc1,
        },
        testcase=testcase,
        test_dir=tks_sim.BUILD_ROOT / name / f"sample_{testcase}",
    )
