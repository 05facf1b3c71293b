# =============================================================================
# tb_foc_trigger.py : tks_foc ADC trigger across PERIOD and DOUBLE changes
# =============================================================================

import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import (RUN_STATE, FocEnv, TestbenchError, build_model, check_model,  # noqa: E402
                     ctrl, field_get, settle, setup_duty, wait_trigger)
from tb_foc_regs import wait_state  # noqa: E402

SEED = int(os.environ.get("TKS_FOC_SEED", "1"))

STOPPED = RUN_STATE["STOPPED"]
RUNNING = RUN_STATE["RUNNING"]

DEADTIME = 10
MIN_PULSE = 20
DUTY = (100, 250, 400)
RESET = {"CTRL": 0, "PERIOD": 16650, "TRIG_DELAY": 0}

# The ADC answers in the cycle after each trigger. Its conversion time is then
# short enough for TRIG_DELAY to fall from PERIOD - 1 to 0 in one step with
# DOUBLE, which puts two triggers in consecutive cycles.
ANSWER_DELAY = 1

# The datasheet bounds the update latency only from above. The two rotator
# passes alone take 40 cycles, which gives the lower bound. A set that lies
# between the two bounds from a point makes the reference stop with an error.
LATENCY_MIN = 40
LATENCY_MAX = 128

# Longest update interval of the stimulus, twice over
TRIGGER_WAIT = 2 * 2 * 2500

# Not yet in the environment's register map
CMP_TRIG_DELAY = 0x0C8


# -----------------------------------------------------------------------------
# Trigger rule
# -----------------------------------------------------------------------------

@dataclass
class Point:
    cycle: int
    valley: bool
    state: int
    period: int
    double: int
    delay: int
    period_before: int
    loaded: bool = False
    held: bool = False
    started: bool = False


@dataclass
class Copy:
    arrival: int
    period: int = None
    double: int = None
    delay: int = None


def enabled(registers):
    return field_get("CTRL", registers["CTRL"], "ENABLE")


def doubled(registers):
    return field_get("CTRL", registers["CTRL"], "DOUBLE")


class TriggerRule:
    """Run state, carrier and trigger delay at every update point, taken from
    the datasheet rules alone. writes maps a cycle to the (register, value)
    pairs accepted in it, arrivals lists the cycles of the sample sets."""

    def __init__(self, writes, arrivals):
        self.writes = writes
        self.arrivals = set(arrivals)
        self.points = []
        self.states = None
        self.carrier = None

    @staticmethod
    def complete(copies, point):
        unsure = [item for item in copies
                  if item.arrival + LATENCY_MIN <= point - 1 < item.arrival + LATENCY_MAX]
        if unsure:
            raise TestbenchError(f"the set of cycle {unsure[0].arrival} may or may not be "
                                 f"complete by the point of cycle {point}")
        done = [item for item in copies if item.arrival + LATENCY_MAX <= point - 1]
        return done[-1] if done else None

    def run(self, cycles):
        registers = dict(RESET)
        state = STOPPED
        period, double, delay = RESET["PERIOD"], doubled(RESET), RESET["TRIG_DELAY"]
        phase = 0
        flight = None
        copies = []
        states = np.zeros(cycles, dtype=np.int64)
        carrier = np.zeros((cycles, 3), dtype=np.int64)

        for cycle in range(cycles):
            if cycle:
                held = registers
                registers = dict(held)
                for name, value in self.writes.get(cycle - 1, []):
                    registers[name] = value

                # Carrier and update point
                phase += 1
                valley = phase == 2 * period
                if valley:
                    phase = 0
                if valley or (double and phase == period):
                    point = Point(cycle, valley, state, period, double, delay, period)
                    if state == RUNNING:
                        ready = self.complete(copies, cycle)
                        fits = (ready is not None
                                and (ready.period, ready.double) == (period, double))
                        if ready is not None and (valley or fits):
                            delay = ready.delay
                            if valley:
                                period, double = ready.period, ready.double
                            copies = [item for item in copies if item.arrival > ready.arrival]
                            point.loaded = True
                        elif ready is not None:
                            point.held = True
                        if not enabled(held):
                            state = STOPPED
                            copies = []
                            flight = None
                    elif valley:
                        period, double, delay = held["PERIOD"], doubled(held), held["TRIG_DELAY"]
                        if enabled(held):
                            state = RUNNING
                            point.started = True
                    point.state, point.period, point.double, point.delay = (state, period, double,
                                                                            delay)
                    self.points.append(point)
            states[cycle] = state
            carrier[cycle] = (period, double, delay)

            # Sample set and copy of the registers
            if cycle in self.arrivals and state == RUNNING:
                if flight is None or cycle - flight >= LATENCY_MAX:
                    flight = cycle
                    copies.append(Copy(cycle))
                elif cycle - flight >= LATENCY_MIN:
                    raise TestbenchError(f"the set of cycle {cycle} may or may not meet the "
                                         f"update of cycle {flight}")
            if copies and copies[-1].arrival + 2 == cycle and state == RUNNING:
                copies[-1].period = registers["PERIOD"]
                copies[-1].double = doubled(registers)
                copies[-1].delay = registers["TRIG_DELAY"]

        self.states = states
        self.carrier = carrier
        return self

    def triggers(self):
        """Expected trigger cycles, each with the point it belongs to."""
        expected = {}
        for point in self.points:
            cycle = point.cycle + point.delay
            if cycle + 1 < len(self.states) and self.states[cycle] == RUNNING:
                if cycle + 1 in expected:
                    raise TestbenchError(f"points {expected[cycle + 1].cycle} and {point.cycle} "
                                         f"share the trigger of cycle {cycle + 1}")
                expected[cycle + 1] = point
        return expected


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

async def answer_every_trigger(env):
    """Answer adc_trig_o in every cycle it is high, also in back-to-back cycles,
    which the environment's responder sees as one pulse."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        if dut.adc_trig_o.value.is_resolvable and int(dut.adc_trig_o.value) == 1:
            env.adc.send(env.cycle + ANSWER_DELAY, kind="answer", trigger=env.cycle)


def running(double, enable=1):
    return ctrl(ENABLE=enable, MODE="DUTY", DOUBLE=double)


async def put(env, register, value, cycle):
    access = await env.write_at(register, value, cycle)
    if access.error:
        raise TestbenchError(f"write of {value} to {register} refused in cycle {cycle}")


async def next_arrival(env):
    """Wait for a trigger; returns the cycle of its answer. A write up to one
    cycle later is in the copy of that answer's update."""
    return await wait_trigger(env, TRIGGER_WAIT) + ANSWER_DELAY


async def triggers(env, count, limit=TRIGGER_WAIT):
    """Wait for a number of triggers, reading the carrier registers after each."""
    for _ in range(count):
        await wait_trigger(env, limit)
        await env.read("CMP_PERIOD")
        await env.read(CMP_TRIG_DELAY)


def coming_points(env, cycles):
    """(cycle, valley) of the update points in the coming cycles, as the cycle
    model predicts them with no further stimulus. Used only to aim writes."""
    now = env.since_reset
    result = build_model(env).run(now + cycles)
    return [(point, bool(result.count[point] == 0)) for point in result.update_points
            if now < point < now + cycles]


async def arrival_before_peak(env, tries=4):
    """Wait for a trigger whose next update point is a peak."""
    for _ in range(tries):
        arrival = await next_arrival(env)
        points = coming_points(env, 4000)
        if points and not points[0][1]:
            return arrival
    raise TestbenchError(f"no peak follows any of {tries} triggers")


async def next_valley(env, lead):
    """Cycle of the first valley at least lead cycles ahead."""
    for point, valley in coming_points(env, lead + 3 * RESET["PERIOD"]):
        if valley and point >= env.since_reset + lead:
            return point + env.reset_cycle
    raise TestbenchError("no valley ahead")


class Steps:
    """Labels of the stimulus steps, by the cycle they start in."""

    def __init__(self, env):
        self.env = env
        self.marks = []

    def mark(self, label):
        self.env.log.info(f"cycle {self.env.since_reset}: {label}")
        self.marks.append((self.env.since_reset, label))

    def label(self, cycle):
        names = [label for start, label in self.marks if start <= cycle]
        return names[-1] if names else "reset"


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def accepted_writes(env):
    writes = {}
    refused = []
    for access in env.accesses:
        cycle = access.cycle - env.reset_cycle
        if not access.write or cycle < 0:
            continue
        if access.error:
            refused.append(f"write of {access.data} to {access.register} refused in cycle {cycle}")
        elif access.register in RESET:
            writes.setdefault(cycle, []).append((access.register, access.data))
    return writes, refused


def check_triggers(env, rule, steps, cycles):
    """One trigger per update point while RUNNING, at u + d + 1, and none elsewhere."""
    base = env.reset_cycle
    expected = rule.triggers()
    observed = {cycle - base for cycle in env.gates.trigger_cycles(base, base + cycles - 1)}
    errors = []
    for cycle in sorted(set(expected) - observed):
        point = expected[cycle]
        errors.append(f"[{steps.label(point.cycle)}] no trigger in cycle {cycle} for the "
                      f"point of cycle {point.cycle} (delay {point.delay}, PERIOD "
                      f"{point.period}, DOUBLE {point.double})")
    for cycle in sorted(observed - set(expected)):
        errors.append(f"[{steps.label(cycle)}] trigger in cycle {cycle} that belongs to no "
                      f"update point")
    for point in rule.points:
        if point.state == RUNNING and point.delay >= point.period:
            errors.append(f"[{steps.label(point.cycle)}] delay {point.delay} in effect from "
                          f"cycle {point.cycle} with a carrier PERIOD of {point.period}")
    return errors


def check_carrier_registers(env, rule, steps):
    """CMP_PERIOD and CMP_TRIG_DELAY show the carrier of their access cycle."""
    errors = []
    for access in env.accesses:
        cycle = access.cycle - env.reset_cycle
        if access.write or not 0 <= cycle < len(rule.states):
            continue
        period, double, delay = (int(value) for value in rule.carrier[cycle])
        if access.register == "CMP_PERIOD":
            name, expected = "CMP_PERIOD", period | (double << 16)
        elif access.register == CMP_TRIG_DELAY:
            name, expected = "CMP_TRIG_DELAY", delay
        else:
            continue
        if access.error or access.data != expected:
            errors.append(f"[{steps.label(cycle)}] {name} read {access.data:#x} "
                          f"(PSLVERR {int(access.error)}) in cycle {cycle}, expected "
                          f"{expected:#x}")
    return errors


def check_rule_against_model(rule, result, steps):
    """The cycle model must give the same run state and delay at every point."""
    errors = []
    points = [point for point in result.update_points if point < len(result.state)]
    modelled = [(point, int(result.state[point]), result.delay[point]) for point in points]
    ruled = [(point.cycle, point.state, point.delay) for point in rule.points]
    for ours, theirs in zip(ruled, modelled):
        if ours != theirs:
            errors.append(f"[{steps.label(ours[0])}] rule (point, state, delay) {ours}, "
                          f"cycle model {theirs}")
    if len(ruled) != len(modelled):
        errors.append(f"rule has {len(ruled)} update points, cycle model {len(modelled)}")
    return errors


def coverage(rule):
    """Situations the stimulus was written to reach."""
    expected = sorted(rule.triggers())
    running = [point for point in rule.points if point.state == RUNNING]
    reached = {
        "delay above the carrier PERIOD before the point":
            any(point.delay >= point.period_before for point in running),
        "triggers in consecutive cycles":
            any(later == earlier + 1 for earlier, later in zip(expected, expected[1:])),
        "set held at a peak": any(point.held for point in running),
        "delay changed at a peak":
            any(point.loaded and not point.valley and point.delay != before.delay
                for before, point in zip(running, running[1:])),
        "restart at a valley": sum(point.started for point in running) >= 3,
        "delay of PERIOD - 1 with and without DOUBLE":
            {point.double for point in running if point.delay == point.period - 1} == {0, 1},
    }
    return [f"not reached: {name}" for name, seen in reached.items() if not seen]


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

async def stimulus(env, steps):
    steps.mark("start at PERIOD 1000")
    await setup_duty(env, period=1000, deadtime=DEADTIME, min_pulse=MIN_PULSE, duty=DUTY)
    await triggers(env, 2, limit=3 * RESET["PERIOD"])

    # Raise both, TRIG_DELAY beyond the carrier's PERIOD
    steps.mark("PERIOD 1000 to 2000, then TRIG_DELAY 1500")
    arrival = await next_arrival(env)
    await put(env, "PERIOD", 2000, arrival + 4)
    await put(env, "TRIG_DELAY", 1500, arrival + 8)
    await triggers(env, 3)

    steps.mark("PERIOD 2500 in the copy, TRIG_DELAY 2200 after it")
    arrival = await next_arrival(env)
    await put(env, "PERIOD", 2500, arrival + 1)
    await put(env, "TRIG_DELAY", 2200, arrival + 4)
    await triggers(env, 3)

    # Lower both
    steps.mark("TRIG_DELAY 300 just after the copy, then PERIOD 600")
    arrival = await next_arrival(env)
    await put(env, "TRIG_DELAY", 300, arrival + 2)
    await put(env, "PERIOD", 600, arrival + 6)
    await triggers(env, 3)

    steps.mark("TRIG_DELAY 100 in the copy, PERIOD 256 later")
    arrival = await next_arrival(env)
    await put(env, "TRIG_DELAY", 100, arrival + 1)
    await put(env, "PERIOD", 256, arrival + 40)
    await triggers(env, 3)

    # Several writes in one update interval
    steps.mark("five writes in one interval, ending at PERIOD 1200 and TRIG_DELAY 1100")
    arrival = await next_arrival(env)
    writes = [("TRIG_DELAY", 255), ("PERIOD", 2000), ("TRIG_DELAY", 1900), ("TRIG_DELAY", 1100),
              ("PERIOD", 1200)]
    for index, (register, value) in enumerate(writes):
        await put(env, register, value, arrival + 4 + 4 * index)
    await triggers(env, 3)

    steps.mark("TRIG_DELAY 400, PERIOD 512, TRIG_DELAY 511")
    arrival = await next_arrival(env)
    await put(env, "TRIG_DELAY", 400, arrival + 4)
    await put(env, "PERIOD", 512, arrival + 8)
    await put(env, "TRIG_DELAY", 511, arrival + 12)
    await triggers(env, 3)

    # DOUBLE on and off at TRIG_DELAY PERIOD - 1 and 0
    steps.mark("DOUBLE on at TRIG_DELAY 511")
    arrival = await next_arrival(env)
    await put(env, "CTRL", running(1), arrival + 4)
    await triggers(env, 6)

    steps.mark("TRIG_DELAY 511 to 0 with DOUBLE")
    arrival = await next_arrival(env)
    await put(env, "TRIG_DELAY", 0, arrival + 4)
    await triggers(env, 6)

    steps.mark("TRIG_DELAY 0 to 511 with DOUBLE")
    arrival = await next_arrival(env)
    await put(env, "TRIG_DELAY", 511, arrival + 4)
    await triggers(env, 6)

    steps.mark("DOUBLE off at TRIG_DELAY 511")
    arrival = await next_arrival(env)
    await put(env, "CTRL", running(0), arrival + 4)
    await triggers(env, 4)

    steps.mark("TRIG_DELAY 511 to 0 without DOUBLE")
    arrival = await next_arrival(env)
    await put(env, "TRIG_DELAY", 0, arrival + 4)
    await triggers(env, 3)

    steps.mark("DOUBLE on at TRIG_DELAY 0")
    arrival = await next_arrival(env)
    await put(env, "CTRL", running(1), arrival + 4)
    await triggers(env, 6)

    # A new PERIOD waits at the peak while the old delay stays in effect
    steps.mark("PERIOD 768 and TRIG_DELAY 767 with DOUBLE, before a peak")
    arrival = await arrival_before_peak(env)
    await put(env, "PERIOD", 768, arrival + 4)
    await put(env, "TRIG_DELAY", 767, arrival + 8)
    await triggers(env, 6)

    steps.mark("DOUBLE off and TRIG_DELAY 767 to 0 in one interval")
    arrival = await next_arrival(env)
    await put(env, "CTRL", running(0), arrival + 4)
    await put(env, "TRIG_DELAY", 0, arrival + 8)
    await triggers(env, 4)

    # Stop and restart
    steps.mark("stop, TRIG_DELAY 200 and PERIOD 300, restart")
    arrival = await next_arrival(env)
    await put(env, "CTRL", running(0, enable=0), arrival + 4)
    await wait_state(env, STOPPED, 4 * 768)
    await env.write_reg("TRIG_DELAY", 200)
    await env.write_reg("PERIOD", 300)
    await env.write_reg("CTRL", running(0))
    await triggers(env, 4)

    steps.mark("stop, PERIOD 1000, restart with DOUBLE and TRIG_DELAY 999 just before the valley")
    arrival = await next_arrival(env)
    await put(env, "CTRL", running(0, enable=0), arrival + 4)
    await wait_state(env, STOPPED, 4 * 300)
    await env.write_reg("PERIOD", 1000)
    valley = await next_valley(env, 2 * 1000 + 20)
    await put(env, "CTRL", running(1), valley - 8)
    await put(env, "TRIG_DELAY", 999, valley - 2)
    await put(env, "PERIOD", 1200, valley + 1)
    await triggers(env, 5)
    steps.mark("end")
    await env.wait_cycles(2 * 1200 + 200)


@cocotb.test()
async def test_trigger_period_changes(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 31)
    await env.start()
    env.adc.answer = False
    cocotb.start_soon(answer_every_trigger(env))
    steps = Steps(env)
    errors = []

    # A stimulus that stalls still leaves its cycles to be checked
    try:
        await stimulus(env, steps)
    except AssertionError as error:
        errors.append(f"[{steps.label(env.since_reset)}] stimulus stopped in cycle "
                      f"{env.since_reset}: {error}")

    # Checks
    await settle(env)
    cycles = env.since_reset
    writes, refused = accepted_writes(env)
    errors += refused
    arrivals = [item.cycle - env.reset_cycle for item in env.adc.sets
                if item.cycle >= env.reset_cycle]
    result = build_model(env).run(cycles)
    try:
        rule = TriggerRule(writes, arrivals).run(cycles)
        errors += check_triggers(env, rule, steps, cycles)
        errors += check_carrier_registers(env, rule, steps)
        errors += coverage(rule)
        errors += check_rule_against_model(rule, result, steps)
    except TestbenchError as error:
        rule = None
        errors.append(f"trigger rule: {error}")
    try:
        check_model(env, result, last=cycles - 1, label="cycle model:")
    except TestbenchError as error:
        errors.append(str(error))
    try:
        env.check_never_both_on()
    except TestbenchError as error:
        errors.append(str(error))
    if rule is not None:
        env.log.info(f"{len(rule.triggers())} triggers expected over {cycles} cycles, "
                     f"{sum(point.state == RUNNING for point in rule.points)} points while "
                     f"RUNNING")
    if errors:
        for error in errors[:60]:
            env.log.error(error)
        raise TestbenchError(f"{len(errors)} checks failed, first: {errors[0]}")
