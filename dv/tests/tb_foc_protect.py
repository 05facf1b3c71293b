# =============================================================================
# tb_foc_protect.py : trips, safe states and the hardware cut of tks_foc
# =============================================================================

import os

import cocotb
from cocotb.triggers import Timer

from foc_env import (CAUSES, CLEAR_KEY, PERIOD_PS, RUN_STATE, SOFTWARE_TRIP_KEY, FocEnv,
                     SampleSet, TestbenchError, check_run, ctrl, field_get, now_ps, setup_duty,
                     wait_trigger)

SEED = int(os.environ.get("TKS_FOC_SEED", "1"))
SAFE_NAMES = ("OFF", "ASC_LOW", "ASC_HIGH")
TRIP_FILTER = 6
DIGITAL_TRIP_BUDGET = 4


def limits(env):
    """Protection limits that the default sample set meets."""
    width = env.adc_w
    return {"OC_LIMIT": 1 << (width - 2), "SUM_LIMIT": 1 << (width - 3),
            "VDC_MIN": 1 << (width - 3), "VDC_MAX": 7 << (width - 3),
            "TRIP_FILTER": TRIP_FILTER}


def bad_sample(env, cause):
    width = env.adc_w
    if cause == "OVERCURRENT":
        return SampleSet(ia=(1 << (width - 2)) + 1)
    if cause == "PHASE_SUM":
        value = 1 << (width - 4)
        return SampleSet(ia=value, ib=value, ic=value + 1)
    if cause == "VDC_HIGH":
        return SampleSet(vdc=(7 << (width - 3)) + 1)
    if cause == "VDC_LOW":
        return SampleSet(vdc=(1 << (width - 3)) - 1)
    if cause == "POSITION":
        return SampleSet(pos_valid=0)
    return None


async def restart(env):
    """Bring the block back to STOPPED with the ADC answering again and trip_ni
    high. A clear or ENABLE = 0 is used instead of a reset, because after a
    reset the carrier runs its first period at the reset PERIOD."""
    env.trip_high()
    env.adc.answer = True
    env.adc.values = None
    env.adc.twice = None
    env.adc.delay = 20
    env.set_position(0, 0, 1)
    await env.wait_cycles(8)
    state = field_get("STATUS", await env.read_reg("STATUS"), "STATE")
    if state == RUN_STATE["TRIPPED"]:
        await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    elif state == RUN_STATE["RUNNING"]:
        await env.write_reg("CTRL", 0)
    for _ in range(70000):
        if not env.dut.state_o.value.is_resolvable:
            break
        if int(env.dut.state_o.value) == RUN_STATE["STOPPED"]:
            return
        await env.wait_cycles(1)
    raise TestbenchError("the block did not stop")


async def running(env, safe_state="OFF", double=True, three_phase=0, period=256, **registers):
    """DUTY mode with an active set on every leg."""
    registers = {**limits(env), **registers}
    await setup_duty(env, period=period, deadtime=10, min_pulse=20, duty=(60, 128, 200),
                     double=double, safe_state=safe_state, three_phase=three_phase, **registers)
    await wait_trigger(env)
    await wait_trigger(env)


def first_off(env, start_cycle):
    """First cycle from start_cycle with every gate off."""
    high, low, _ = env.gates.trace(start_cycle, env.cycle - 1)
    for index in range(len(high)):
        if not high[index] and not low[index]:
            return start_cycle + index
    return None


async def clear_and_check(env, label):
    error = await env.write("TRIP_CLEAR", CLEAR_KEY)
    await env.wait_cycles(30)
    await check_run(env, label + " after the clear")
    if error:
        raise TestbenchError(f"{label}: clear refused")
    data = await env.read_reg("STATUS")
    if field_get("STATUS", data, "STATE") != RUN_STATE["STOPPED"]:
        raise TestbenchError(f"{label}: not STOPPED after the clear")


# -----------------------------------------------------------------------------
# Every cause in every safe state
# -----------------------------------------------------------------------------

async def inject(env, cause):
    """Make the cause happen at a random carrier phase; returns the cycle of
    the tripping sample set or write, or of the trip_ni fall."""
    rng = env.rng
    if cause in ("OVERCURRENT", "PHASE_SUM", "VDC_HIGH", "VDC_LOW", "POSITION"):
        sample = bad_sample(env, cause)
        env.adc.delay = rng.randrange(1, 150)
        env.adc.values = lambda index, trigger: sample
        await wait_trigger(env)
        await env.wait_cycles(env.adc.delay + 1)
        return env.adc.sets[-1].cycle
    if cause == "SAMPLE_TIMEOUT":
        env.adc.answer = False
        return await wait_trigger(env)
    if cause == "SOFTWARE":
        await env.wait_cycles(rng.randrange(256))
        await env.write_reg("TRIP_CLEAR", SOFTWARE_TRIP_KEY)
        return env.accesses[-1].cycle
    await env.wait_cycles(rng.randrange(256))
    task = env.trip_pulse(TRIP_FILTER + 3, offset_ps=rng.randrange(1, PERIOD_PS))
    fall = await task
    return env.cycle_of(fall)


async def trip_cause(dut, cause, salt):
    env = FocEnv(dut, seed=SEED * 1000 + salt)
    await env.start()
    for safe in SAFE_NAMES:
        label = f"{cause} in {safe}"
        await restart(env)
        timeout = env.rng.randrange(60, 250) if cause == "SAMPLE_TIMEOUT" else 1000
        await running(env, safe_state=safe, three_phase=int(cause == "PHASE_SUM"),
                      SAMPLE_TIMEOUT=timeout)
        start_cycle = await inject(env, cause)
        await env.wait_cycles(max(timeout, 40) + 40)
        causes, first = await env.trip_cause()
        result = await check_run(env, label)
        bit = 1 << CAUSES[cause]
        if causes != bit or first != CAUSES[cause]:
            raise TestbenchError(f"{label}: TRIP causes {causes:#x} first {first}")
        if not any(state == RUN_STATE["TRIPPED"] for state in result.state):
            raise TestbenchError(f"{label}: model never tripped")
        if safe == "OFF" and cause in ("OVERCURRENT", "PHASE_SUM", "VDC_HIGH", "VDC_LOW",
                                       "POSITION"):
            off = first_off(env, start_cycle)
            if off is None or off - start_cycle > DIGITAL_TRIP_BUDGET:
                raise TestbenchError(f"{label}: switches off {off} for a set in {start_cycle}")
        await clear_and_check(env, label)


@cocotb.test()
async def test_trip_overcurrent(dut):
    await trip_cause(dut, "OVERCURRENT", 1)


@cocotb.test()
async def test_trip_phase_sum(dut):
    await trip_cause(dut, "PHASE_SUM", 2)


@cocotb.test()
async def test_trip_vdc_high(dut):
    await trip_cause(dut, "VDC_HIGH", 3)


@cocotb.test()
async def test_trip_vdc_low(dut):
    await trip_cause(dut, "VDC_LOW", 4)


@cocotb.test()
async def test_trip_sample_timeout(dut):
    await trip_cause(dut, "SAMPLE_TIMEOUT", 5)


@cocotb.test()
async def test_trip_position(dut):
    await trip_cause(dut, "POSITION", 6)


@cocotb.test()
async def test_trip_software(dut):
    await trip_cause(dut, "SOFTWARE", 7)


@cocotb.test()
async def test_trip_hardware(dut):
    await trip_cause(dut, "HARDWARE", 8)


# -----------------------------------------------------------------------------
# trip_ni pulses and the cut
# -----------------------------------------------------------------------------

def gates_on_after(env, time_ps):
    """(time, leg) of any gate on after a time."""
    for side in ("high", "low"):
        for leg in range(3):
            for on, off in env.gates.on_intervals(side, leg, time_ps):
                if off is None or off > time_ps:
                    return max(on, time_ps), side, leg
    return None


def cut_at_fall(env, fall):
    return env.gates.high.at_time(fall) == 0 and env.gates.low.at_time(fall) == 0


@cocotb.test()
async def test_trip_pulse_lengths(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 20)
    await env.start()
    for length in range(1, TRIP_FILTER + 5):
        label = f"trip_ni low for {length} cycles"
        await restart(env)
        await running(env)
        await env.wait_cycles(env.rng.randrange(512))
        fall = await env.trip_pulse(length, offset_ps=env.rng.randrange(1, PERIOD_PS))
        fall_cycle = env.cycle_of(fall)
        await env.wait_cycles(TRIP_FILTER + 40)
        if not cut_at_fall(env, fall):
            raise TestbenchError(f"{label}: a gate still on when trip_ni fell")
        result = await check_run(env, label)
        tripped = [cycle for cycle in range(len(result.state))
                   if env.state.at_time(env.sample_time(env.reset_cycle + cycle)) == 2]
        latched = length >= TRIP_FILTER
        if latched:
            if not tripped or tripped[0] + env.reset_cycle > fall_cycle + TRIP_FILTER + 3:
                raise TestbenchError(f"{label}: HARDWARE not latched within TRIP_FILTER + 3")
            on = gates_on_after(env, fall)
            if on:
                raise TestbenchError(f"{label}: {on[1]} gate of leg {on[2]} on at {on[0]} ps "
                                     "after a latched trip")
            causes, first = await env.trip_cause()
            if causes != 1 or first != 0:
                raise TestbenchError(f"{label}: TRIP causes {causes:#x} first {first}")
        elif tripped:
            raise TestbenchError(f"{label}: a glitch below TRIP_FILTER tripped")
        else:
            # Only on-time lost: outside the cut the pins follow the gate flops
            start = fall_cycle - env.reset_cycle
            flops_high = result.flop_high[start:]
            flops_low = result.flop_low[start:]
            pins_high, pins_low, _ = env.gates.trace(fall_cycle, env.cycle - 1)
            extra = ((pins_high & ~flops_high[:len(pins_high)]) |
                     (pins_low & ~flops_low[:len(pins_low)]))
            if extra.any():
                raise TestbenchError(f"{label}: a gate on that the dead band did not turn on")


@cocotb.test()
async def test_trip_clock_stopped(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 21)
    await env.start()
    for low_cycles, label in ((0, "glitch"), (TRIP_FILTER + 2, "latched")):
        label = f"trip_ni with the clock stopped, {label}"
        await restart(env)
        await running(env, period=300, double=False)
        await env.wait_cycles(env.rng.randrange(100, 400))
        await env.stop_clock()
        before = env.gates.high.at_time(now_ps()) | env.gates.low.at_time(now_ps())
        await Timer(7000, unit="ps")
        env.trip_low()
        fall = now_ps()
        await Timer(1, unit="ps")
        if not cut_at_fall(env, fall) or env.gates.any_on(fall + 1, now_ps()):
            raise TestbenchError(f"{label}: gates not cut with the clock stopped")
        if low_cycles == 0:
            await Timer(5000, unit="ps")
            env.trip_high()
        await Timer(9000, unit="ps")
        await env.restart_clock()
        await env.wait_cycles(low_cycles)
        env.trip_high()
        await env.wait_cycles(60)
        await check_run(env, label)
        if low_cycles and gates_on_after(env, fall):
            raise TestbenchError(f"{label}: a gate came back on")
        if not before:
            raise TestbenchError(f"{label}: no gate was on when the clock stopped")


@cocotb.test()
async def test_trip_in_deadtime(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 22)
    await env.start()
    await restart(env)
    await running(env, period=300, double=False)

    # Leg a (C = 60) hands over from high to low 60 cycles after a valley
    valley = await wait_trigger(env) - 1
    fall_cycle = valley + 65
    fall = await env.trip_pulse(TRIP_FILTER + 4, at_cycle=fall_cycle, offset_ps=900)
    await env.wait_cycles(40)
    high, low, _ = env.gates.trace(fall_cycle, fall_cycle)
    if (high[0] | low[0]) & 1:
        raise TestbenchError("leg a was not in its dead time when trip_ni fell")
    if not cut_at_fall(env, fall) or gates_on_after(env, fall):
        raise TestbenchError("a gate on after trip_ni fell in a dead time")
    await check_run(env, "trip_ni in a dead time")


@cocotb.test()
async def test_trip_in_active_short(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 23)
    await env.start()
    for safe in ("ASC_LOW", "ASC_HIGH"):
        await restart(env)
        await running(env, safe_state=safe)
        await env.write_reg("TRIP_CLEAR", SOFTWARE_TRIP_KEY)
        await env.wait_cycles(40)
        high, low, _ = env.gates.trace(env.cycle - 1, env.cycle - 1)
        expected = 7 if safe == "ASC_HIGH" else 0
        if high[0] != expected or low[0] != 7 - expected:
            raise TestbenchError(f"{safe}: gates {high[0]:03b}/{low[0]:03b} before trip_ni")
        fall = await env.trip_pulse(TRIP_FILTER + 4, offset_ps=env.rng.randrange(1, PERIOD_PS))
        await env.wait_cycles(40)
        if not cut_at_fall(env, fall) or gates_on_after(env, fall):
            raise TestbenchError(f"{safe}: a gate on after trip_ni fell in an active short")
        await check_run(env, f"trip_ni in {safe}")
        causes, first = await env.trip_cause()
        if causes != 0x81 or first != CAUSES["SOFTWARE"]:
            raise TestbenchError(f"{safe}: TRIP causes {causes:#x} first {first}")
        await clear_and_check(env, f"trip_ni in {safe}")


# -----------------------------------------------------------------------------
# Sample path
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_adc_stops_answering(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 30)
    await env.start()
    await restart(env)
    await running(env, period=400, double=True, SAMPLE_TIMEOUT=1000)
    env.adc.answer = False
    missed = await wait_trigger(env)
    await env.wait_cycles(900)
    result = await check_run(env, "ADC stops answering")
    causes, _ = await env.trip_cause()
    if causes != 1 << CAUSES["SAMPLE_TIMEOUT"]:
        raise TestbenchError(f"TRIP causes {causes:#x} after the ADC stopped")
    tripped = next(cycle for cycle in range(len(result.state)) if result.state[cycle] == 2)
    if tripped + env.reset_cycle > missed + 400 + 2:
        raise TestbenchError("SAMPLE_TIMEOUT later than the next trigger")


@cocotb.test()
async def test_trigger_while_pending(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 31)
    await env.start()
    await restart(env)
    await running(env, period=256, double=True, SAMPLE_TIMEOUT=65535)
    env.adc.delay = 256 + 5
    await wait_trigger(env)
    await env.wait_cycles(700)
    await check_run(env, "trigger while a conversion is pending")
    causes, _ = await env.trip_cause()
    if causes != 1 << CAUSES["SAMPLE_TIMEOUT"]:
        raise TestbenchError(f"TRIP causes {causes:#x}")


async def dropped_overcurrent(dut, kind, salt):
    env = FocEnv(dut, seed=SEED * 1000 + salt)
    await env.start()
    for safe in SAFE_NAMES:
        label = f"over-current in a {kind} set, {safe}"
        await restart(env)
        await running(env, safe_state=safe)
        if kind == "OVERRUN":
            # A late answer keeps its update in flight past the next trigger,
            # whose prompt answer is then an overrun. This takes an update
            # latency above 5 cycles.
            env.adc.delay = 250
            await wait_trigger(env)
            env.adc.delay = 5
            env.adc.values = lambda index, trigger: bad_sample(env, "OVERCURRENT")
            await wait_trigger(env)
            await env.wait_cycles(6)
            arrival = env.adc.sets[-1].cycle
        else:
            # No conversion is pending between an answer and the next trigger
            trigger = await wait_trigger(env)
            arrival = trigger + 20 + 60
            env.adc.stray(arrival, bad_sample(env, "OVERCURRENT"))
        await env.wait_cycles(arrival - env.cycle + 60)
        result = await check_run(env, label)
        events = [event for cycle, event in result.events if cycle == arrival - env.reset_cycle]
        if events != [kind]:
            raise TestbenchError(f"{label}: the model classed the set as {events}")
        causes, _ = await env.trip_cause()
        if causes != 1 << CAUSES["OVERCURRENT"]:
            raise TestbenchError(f"{label}: TRIP causes {causes:#x}")
        if not field_get("EVENTS", await env.read_reg("EVENTS"), kind):
            raise TestbenchError(f"{label}: EVENTS.{kind} not set")
        if safe == "OFF":
            off = first_off(env, arrival)
            if off is None or off - arrival > DIGITAL_TRIP_BUDGET:
                raise TestbenchError(f"{label}: switches off in {off} for a set in {arrival}")
        await clear_and_check(env, label)


@cocotb.test()
async def test_overcurrent_in_overrun_set(dut):
    await dropped_overcurrent(dut, "OVERRUN", 32)


@cocotb.test()
async def test_overcurrent_in_stray_set(dut):
    await dropped_overcurrent(dut, "STRAY", 33)


# -----------------------------------------------------------------------------
# Clear and ENABLE against a cause in the same cycle
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_clear_refused(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 40)
    await env.start()
    await restart(env)
    await running(env)

    # trip_ni held low: HARDWARE stays asserted and the clear is refused
    env.trip_low()
    await env.wait_cycles(TRIP_FILTER + 10)
    if not await env.write("TRIP_CLEAR", CLEAR_KEY):
        raise TestbenchError("clear accepted with trip_ni low")
    env.trip_high()
    await env.wait_cycles(10)
    await check_run(env, "clear with trip_ni low")
    await clear_and_check(env, "clear after trip_ni rose")

    # An over-current cause in the cycle of the clear wins
    await restart(env)
    await running(env)
    env.adc.values = lambda index, trigger: bad_sample(env, "OVERCURRENT")
    trigger = await wait_trigger(env)
    arrival = trigger + 20
    access = await env.write_at("TRIP_CLEAR", CLEAR_KEY, arrival + 1)
    await env.wait_cycles(20)
    await check_run(env, "over-current in the cycle of a clear")
    if not access.error:
        raise TestbenchError("clear in the cycle of a cause completed without PSLVERR")
    causes, _ = await env.trip_cause()
    if causes != 1 << CAUSES["OVERCURRENT"]:
        raise TestbenchError(f"TRIP causes {causes:#x} after the refused clear")
    await clear_and_check(env, "clear after the cause")


@cocotb.test()
async def test_cause_with_enable_write(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 41)
    await env.start()

    # A sense cause in the cycle of a CTRL write that keeps ENABLE set
    await restart(env)
    await running(env)
    env.adc.values = lambda index, trigger: bad_sample(env, "VDC_LOW")
    trigger = await wait_trigger(env)
    await env.write_at("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1), trigger + 20 + 1)
    await env.wait_cycles(20)
    await check_run(env, "sense cause with a CTRL write")
    if (await env.read_reg("CTRL")) & 1:
        raise TestbenchError("ENABLE set after a trip in the cycle of its write")

    # HARDWARE asserted around the cycle of an ENABLE write from STOPPED
    for shift in (-1, 0, 1):
        label = f"HARDWARE {shift:+d} cycles from an ENABLE write"
        await restart(env)
        await setup_duty(env, enable=False, **limits(env))
        fall_cycle = env.cycle + 4
        write_cycle = fall_cycle + 1 + TRIP_FILTER - shift
        env.trip_pulse(TRIP_FILTER + 2, at_cycle=fall_cycle, offset_ps=500)
        await env.write_at("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1), write_cycle)
        await env.wait_cycles(TRIP_FILTER + 30)
        await check_run(env, label)
        if (await env.read_reg("CTRL")) & 1:
            raise TestbenchError(f"{label}: ENABLE set after the trip")
        await env.wait_cycles(600)
        await check_run(env, label)

