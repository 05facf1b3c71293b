# =============================================================================
# tb_foc_meet.py : tks_foc requests that meet a trip cause
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import (CAUSES, CLEAR_KEY, RUN_STATE, FocEnv, SampleSet,  # noqa: E402
                     ctrl, setup_duty, wait_trigger)
from tb_foc_mutants import Checker  # noqa: E402
from tb_foc_regs import wait_state  # noqa: E402

PERIOD = 256
ANSWER_DELAY = 20
TRIP_FILTER = 4
LIMITS = {"OC_LIMIT": 1000, "SUM_LIMIT": 100, "VDC_MIN": 1000, "VDC_MAX": 3500}


def cause_bits(*names):
    return sum(1 << CAUSES[name] for name in names)


async def clear_to_stopped(env, checker, label):
    env.trip_high()
    env.adc.values = None
    await env.wait_cycles(8)
    checker.check(not await env.write("TRIP_CLEAR", CLEAR_KEY), f"{label}: clear refused")
    await wait_state(env, RUN_STATE["STOPPED"], 4)


async def expect_enable_clear(env, checker, access, causes, label):
    """The write of the cause cycle is accepted, the trip wins and ENABLE
    stays clear, so the block does not start after the clear."""
    checker.check(not access.error, f"{label}: CTRL write in the cycle of the cause refused")
    await env.wait_cycles(4)
    checker.equal(int(env.dut.state_o.value), RUN_STATE["TRIPPED"], f"{label}: state_o")
    observed, _ = await env.trip_cause()
    checker.equal(observed, causes, f"{label}: TRIP.CAUSES")
    checker.equal(await env.read_reg("CTRL") & 1, 0, f"{label}: CTRL.ENABLE after the trip")
    await clear_to_stopped(env, checker, label)
    await env.wait_cycles(2 * PERIOD + 4)
    checker.equal(int(env.dut.state_o.value), RUN_STATE["STOPPED"],
                  f"{label}: state_o two half-periods after the clear")


# -----------------------------------------------------------------------------
# ENABLE write in the cycle of a trip cause
# -----------------------------------------------------------------------------

@cocotb.test()
async def enable_write_meets_trip(dut):
    env = FocEnv(dut, seed=201)
    await env.start()
    checker = Checker(env)

    # HARDWARE from the filter while STOPPED
    await setup_duty(env, period=PERIOD, double=True, enable=False, **LIMITS)
    fall = env.cycle + 4
    env.trip_pulse(TRIP_FILTER + 4, at_cycle=fall, offset_ps=500)
    access = await env.write_at("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1),
                                fall + TRIP_FILTER + 1)
    await env.wait_cycles(TRIP_FILTER + 8)
    await expect_enable_clear(env, checker, access, cause_bits("HARDWARE"), "HARDWARE")

    # OVERCURRENT from a set while RUNNING, with a write that keeps ENABLE set
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1))
    await wait_trigger(env)
    env.adc.values = lambda index, trigger: SampleSet(ia=LIMITS["OC_LIMIT"] + 1)
    trigger = await wait_trigger(env)
    access = await env.write_at("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1),
                                trigger + ANSWER_DELAY + 1)
    await expect_enable_clear(env, checker, access, cause_bits("OVERCURRENT"), "OVERCURRENT")
    checker.done()


# -----------------------------------------------------------------------------
# Two causes in the first cycle
# -----------------------------------------------------------------------------

@cocotb.test()
async def two_causes_first_cycle(dut):
    env = FocEnv(dut, seed=202)
    await env.start()
    checker = Checker(env)
    cases = [
        ("over-current below the DC-link window", 0,
         SampleSet(ia=-LIMITS["OC_LIMIT"] - 1, vdc=LIMITS["VDC_MIN"] - 1),
         ("OVERCURRENT", "VDC_LOW")),
        ("phase sum above the window without a position", 1,
         SampleSet(ia=200, ib=100, ic=-199, vdc=LIMITS["VDC_MAX"] + 1, pos_valid=0),
         ("PHASE_SUM", "VDC_HIGH", "POSITION")),
    ]
    await env.configure(**LIMITS)
    for label, three_phase, sample, names in cases:
        await setup_duty(env, period=PERIOD, double=True, three_phase=three_phase)
        await wait_trigger(env)
        env.adc.values = lambda index, trigger, sample=sample: sample
        trigger = await wait_trigger(env)
        await env.until(trigger + ANSWER_DELAY + 4)
        causes, first = await env.trip_cause()
        expected = cause_bits(*names)
        checker.equal(causes, expected, f"{label}: TRIP.CAUSES")
        checker.equal(first, min(CAUSES[name] for name in names), f"{label}: TRIP.FIRST")
        env.set_position(valid=1)
        await clear_to_stopped(env, checker, label)
    checker.done()
