# =============================================================================
# test_top_safety.py : pytest entry for the top-level safety tests
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import tks_sim  # noqa: E402

DEFAULT = (18, 1, 1, 1)
WIDE = (24, 1, 1, 1)

# -----------------------------------------------------------------------------
# Test groups, one pytest item each
# -----------------------------------------------------------------------------

GROUPS = {
    "registers": ["test_register_reset_values", "test_register_access_types", "test_write_keys",
                  "test_lock_rules", "test_reference_write_value_rules",
                  "test_reference_access_refused_in_reference_reset"],
    "arming": ["test_arm_trip_recover_rearm", "test_arm_refused_for_each_missing_condition",
               "test_trip_then_clear_while_armed", "test_system_reset_while_armed_then_command",
               "test_configure_lock_arm_back_to_back",
               "test_lock_rewrite_while_armed_keeps_pins"],
    "latency": ["test_latency_software_trip", "test_latency_readback_mismatch",
                "test_latency_wrong_token", "test_latency_repeated_token",
                "test_latency_out_of_order_token", "test_latency_late_kick",
                "test_latency_system_config_upset", "test_latency_reference_config_upset",
                "test_latency_reference_clock_stopped", "test_latency_system_clock_stopped"],
    "clock_range": ["test_latency_reference_clock_too_fast", "test_latency_reference_clock_too_slow",
                    "test_latency_system_clock_too_fast", "test_latency_system_clock_too_slow"],
    "watchdog": ["test_watchdog_edges_prescale_0", "test_watchdog_edges_prescale_255",
                 "test_watchdog_edges_prescale_random"],
    "long_window": ["test_watchdog_window_of_2_20_ticks"],
    "challenge": ["test_challenge_response_rules", "test_requests_meeting_at_window_start"],
    "stage_two": ["test_stage_two_delay_prescale_0", "test_stage_two_delay_prescale_255",
                  "test_stage_two_delay_prescale_random"],
    "escalation": ["test_recover_against_stage_two_tick",
                   "test_escalation_ignores_kick_cause_and_system_reset",
                   "test_watchdog_count_and_escalation_timer"],
    "bridge": ["test_system_reset_alone_mid_traffic", "test_reference_reset_alone_mid_traffic",
               "test_system_reset_in_each_bridge_phase",
               "test_reference_clock_stopped_in_each_bridge_phase",
               "test_system_reset_around_kick_in_stage_two"],
    "backup": ["test_backup_reset_pulse_on_reference_clock_loss",
               "test_reference_clock_stop_in_stage_two",
               "test_reference_clock_pause_cancels_backup",
               "test_backup_timer_survives_system_reset"],
    "system_reset": ["test_system_reset_keeps_clock_meters", "test_nmi_cleared_by_system_reset"],
}

OPTION_BUILDS = [(18, d, c, e) for d in (0, 1) for c in (0, 1) for e in (0, 1)]
OPTION_BUILDS += [(10, 1, 1, 1), (16, 1, 1, 1), (24, 1, 1, 1)]

RUNS = [(group, DEFAULT) for group in GROUPS]
RUNS += [("latency", WIDE), ("clock_range", WIDE)]


def build_name(build):
    width, diverse, chal, enc1 = build
    return f"top_w{width}_d{diverse}_c{chal}_e{enc1}"


def run_safety(build, tests, folder):
    width, diverse, chal, enc1 = build
    name = build_name(build)
    tks_sim.run(
        toplevel="tks_scu",
        sources=tks_sim.read_filelist("rtl/scu/tks_scu.f"),
        test_module="tb_safety",
        build_name=name,
        parameters={"SAMPLE_W": width, "HAS_DIVERSE": diverse, "HAS_CHAL_RESP": chal,
                    "HAS_ENC1": enc1},
        testcase=tests,
        test_dir=tks_sim.BUILD_ROOT / name / folder,
    )


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("group,build", RUNS, ids=[f"{g}-{build_name(b)}" for g, b in RUNS])
def test_safety(group, build):
    run_safety(build, GROUPS[group], f"safety_{group}")


@pytest.mark.parametrize("build", OPTION_BUILDS, ids=[build_name(b) for b in OPTION_BUILDS])
def test_safety_smoke(build):
    run_safety(build, ["test_smoke"], "safety_smoke")
