# =============================================================================
# tb_foc_reset.py : rst_ni in mid-operation and the first cycle after it
# =============================================================================

import os

import cocotb
from cocotb.triggers import FallingEdge, Timer

from foc_env import (BLOCK_ID, CAUSES, PERIOD_PS, SOFTWARE_TRIP_KEY, FocEnv, SampleSet,
                     TestbenchError, check_run, field_get, now_ps, setup_duty, wait_trigger)

SEED = int(os.environ.get("TKS_FOC_SEED", "1"))


async def start(dut, salt):
    env = FocEnv(dut, seed=SEED * 1000 + salt)
    await env.start()
    return env


async def reset_now(env, label, cycles=4):
    """Assert rst_ni at a random point of the next cycle, check the outputs
    while it is low and release it; returns the time it fell."""
    dut = env.dut
    await Timer(env.rng.randrange(1, PERIOD_PS), unit="ps")
    env.assert_reset()
    fall = now_ps()
    await Timer(1, unit="ps")
    if env.gates.any_on(fall):
        raise TestbenchError(f"{label}: a gate on after rst_ni fell")
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        outputs = {"pready_o": dut.pready_o, "adc_trig_o": dut.adc_trig_o,
                   "state_o": dut.state_o, "pwm_high_o": dut.pwm_high_o,
                   "pwm_low_o": dut.pwm_low_o}
        for name, handle in outputs.items():
            if not handle.value.is_resolvable or int(handle.value) != 0:
                raise TestbenchError(f"{label}: {name} is {handle.value} in reset")
    await env.release_reset()
    return fall


async def check_quiet_start(env, label):
    """After a reset the block is STOPPED with no set pending or loaded."""
    status = await env.read_reg("STATUS")
    for name, expected in (("STATE", 0), ("BUSY", 0), ("ACTIVE", 0), ("PENDING", 0)):
        if field_get("STATUS", status, name) != expected:
            raise TestbenchError(f"{label}: STATUS.{name} {field_get('STATUS', status, name)}")
    for name in ("COUNT_UPDATES", "TRIP", "CTRL"):
        value = await env.read_reg(name)
        if value:
            raise TestbenchError(f"{label}: {name} {value:#x} after reset")


@cocotb.test()
async def test_reset_mid_update(dut):
    env = await start(dut, 1)
    await setup_duty(env, period=256, double=True)
    await wait_trigger(env)
    await wait_trigger(env)
    await env.wait_cycles(20 + 10)
    await reset_now(env, "reset in mid-update")
    await check_quiet_start(env, "reset in mid-update")
    await env.wait_cycles(1200)
    result = await check_run(env, "after a reset in mid-update")
    if result.loads or env.gates.any_on(env.edge_time(env.reset_cycle)):
        raise TestbenchError("a set of the dropped update was loaded")


@cocotb.test()
async def test_reset_in_deadtime(dut):
    env = await start(dut, 2)
    await setup_duty(env, period=300, double=False, duty=(60, 128, 200))
    await wait_trigger(env)
    await wait_trigger(env)

    # Leg a (C = 60) is in its dead time from about 62 cycles after a valley
    valley = await wait_trigger(env) - 1
    await env.until(valley + 64)
    await reset_now(env, "reset in a dead time")
    high, low, _ = env.gates.trace(valley + 64, valley + 64)
    if (high[0] | low[0]) & 1:
        raise TestbenchError("leg a was not in its dead time at the reset")
    await check_quiet_start(env, "reset in a dead time")
    await check_run(env, "after a reset in a dead time")


@cocotb.test()
async def test_reset_in_active_short(dut):
    env = await start(dut, 3)
    for safe, low_expected in (("ASC_LOW", 7), ("ASC_HIGH", 0)):
        await setup_duty(env, period=256, double=True, safe_state=safe)
        await wait_trigger(env)
        await wait_trigger(env)
        await env.write_reg("TRIP_CLEAR", SOFTWARE_TRIP_KEY)
        await env.wait_cycles(30)
        high, low, _ = env.gates.trace(env.cycle - 1, env.cycle - 1)
        if low[0] != low_expected or high[0] != 7 - low_expected:
            raise TestbenchError(f"{safe}: gates {high[0]:03b}/{low[0]:03b} before the reset")
        await reset_now(env, f"reset in {safe}")
        await check_quiet_start(env, f"reset in {safe}")
        await check_run(env, f"after a reset in {safe}")


@cocotb.test()
async def test_first_cycle_access(dut):
    env = await start(dut, 4)
    width = env.adc_w
    for case in ("apb", "adc", "trip"):
        label = f"{case} access in the first cycle after reset"
        env.assert_reset()
        await env.wait_cycles(3)
        await FallingEdge(dut.clk_i)
        first = env.cycle + 1
        reader = None
        if case == "apb":
            reader = cocotb.start_soon(env.read("ID"))
        elif case == "adc":
            env.adc.send(first, SampleSet(ia=(1 << (width - 1)) - 1, vdc=0, theta=0x1234,
                                          omega=-5, pos_valid=0))
        else:
            env.trip_pulse(8, at_cycle=first, offset_ps=700)
        await env.release_reset()
        if env.reset_cycle != first:
            raise TestbenchError(f"{label}: reset released in {env.reset_cycle}, not {first}")
        if reader is not None:
            data, error = await reader
            if error or data != BLOCK_ID:
                raise TestbenchError(f"{label}: ID read {data:#x} PSLVERR {int(error)}")
            if env.accesses[-1].cycle != first + 1:
                raise TestbenchError(f"{label}: access phase in cycle {env.accesses[-1].cycle}")
            if await env.write("TRIP_FILTER", 9) or await env.read_reg("TRIP_FILTER") != 9:
                raise TestbenchError(f"{label}: TRIP_FILTER write after reset lost")
        await env.wait_cycles(40)
        result = await check_run(env, label)
        causes, first_cause = await env.trip_cause()
        if case == "adc":
            if causes:
                raise TestbenchError(f"{label}: a set taken while STOPPED tripped {causes:#x}")
            events = field_get("EVENTS", await env.read_reg("EVENTS"), "STRAY")
            dropped = await env.read_reg("COUNT_DROPPED")
            if not events or dropped != 1:
                raise TestbenchError(f"{label}: STRAY {events}, COUNT_DROPPED {dropped}")
            if result.events != [(0, "STRAY")]:
                raise TestbenchError(f"{label}: model events {result.events}")
        elif case == "trip":
            if causes != 1 << CAUSES["HARDWARE"] or first_cause != CAUSES["HARDWARE"]:
                raise TestbenchError(f"{label}: TRIP causes {causes:#x} first {first_cause}")
        env.set_position(0, 0, 1)

