# =============================================================================
# tb_foc_trigger.py : tks_foc ADC trigger rule and its corner cases
# =============================================================================

import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import (CAUSES, CLEAR_KEY, RUN_STATE, SOFTWARE_TRIP_KEY, FocEnv,  # noqa: E402
                     TestbenchError, build_model, check_model, ctrl, field_get, settle,
                     setup_duty, wait_trigger)
from model.foc import update_model as um  # noqa: E402
from tb_foc_budget import busy_latency, status_after_sets  # noqa: E402
from tb_foc_regs import Checker, wait_state  # noqa: E402
from tb_foc_update import RESET_VALUES as UPDATE_RESET  # noqa: E402
from tb_foc_update import (Stimulus, compare_words, config_of, expected_words,  # noqa: E402
                           pack_pair)

SEED = int(os.environ.get("TKS_FOC_SEED", "1"))

STOPPED = RUN_STATE["STOPPED"]
RUNNING = RUN_STATE["RUNNING"]
TRIPPED = RUN_STATE["TRIPPED"]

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
        await env.read("CMP_TRIG_DELAY")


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
        elif access.register == "CMP_TRIG_DELAY":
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


# =============================================================================
# Corner cases of the trigger rule
# =============================================================================

# ADC conversion time of the corner tests, trigger to sample set
CONVERSION = 20

TIMEOUT_BIT = 1 << CAUSES["SAMPLE_TIMEOUT"]
SOFTWARE_BIT = 1 << CAUSES["SOFTWARE"]
STOP_WAIT = 4 * RESET["PERIOD"]


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------

async def start_block(env, period, double, delay, conversion=CONVERSION):
    """Program a STOPPED block for DUTY mode and enable it, with the ADC
    answering after the conversion time; returns the valley at which it runs."""
    env.adc.delay = conversion
    await env.write_reg("TRIG_DELAY", 0)
    await setup_duty(env, period=period, deadtime=DEADTIME, min_pulse=MIN_PULSE, duty=DUTY,
                     double=double, trig_delay=delay)
    return await wait_state(env, RUNNING, STOP_WAIT) - env.reset_cycle


async def stop_block(env, double):
    await env.write_reg("CTRL", running(double, enable=0))
    return await wait_state(env, STOPPED, STOP_WAIT) - env.reset_cycle


async def trigger_at(env, limit=TRIGGER_WAIT):
    """Cycle of the next trigger, from the reset."""
    return await wait_trigger(env, limit) - env.reset_cycle


async def put_at(env, register, value, cycle):
    await put(env, register, value, cycle + env.reset_cycle)


async def read_at(env, register, cycle):
    """Data of a read whose access phase is the given cycle, from the reset."""
    access = await env.read_at(register, cycle + env.reset_cycle)
    if access.error:
        raise TestbenchError(f"read of {register} refused in cycle {cycle}")
    return access.data


async def until(env, cycle):
    await env.until(cycle + env.reset_cycle)


async def clear_counters(env):
    await env.write_reg("COUNT_DROPPED", 0)
    await env.write_reg("EVENTS", 0xF)


def seen_triggers(env, first, last):
    base = env.reset_cycle
    return [cycle - base for cycle in env.gates.trigger_cycles(base + first, base + last)]


def first_in_state(env, state, first, last):
    """First cycle from first to last with state_o in the given state, or None."""
    trace = env.state.trace(first + env.reset_cycle, last + env.reset_cycle)
    hits = np.nonzero(trace == state)[0]
    return first + int(hits[0]) if len(hits) else None


def carrier_word(period, double):
    return period | (double << 16)


def one_trigger_per_point(env, result, cycles):
    """Every update point u with the block RUNNING from u to u + PERIOD - 1
    has exactly one trigger in cycles u + 1 to u + PERIOD, at u + d + 1."""
    observed = np.zeros(cycles + 1, dtype=bool)
    for cycle in seen_triggers(env, 0, cycles - 1):
        observed[cycle] = True
    errors = []
    checked = 0
    for point in result.update_points:
        if point >= cycles:
            continue
        period = result.carrier[point][0]
        if point + period >= cycles or not np.all(result.state[point:point + period] == RUNNING):
            continue
        checked += 1
        inside = [int(cycle) for cycle in np.nonzero(observed[point + 1:point + period + 1])[0]
                  + point + 1]
        expected = point + result.delay[point] + 1
        if inside != [expected]:
            errors.append(f"update point {point}: triggers in cycles {inside}, expected "
                          f"[{expected}] (delay {result.delay[point]}, PERIOD {period})")
    env.log.info(f"{checked} update points checked for one trigger each")
    if not checked:
        errors.append("no update point ran for a whole half-period")
    return errors


async def model_findings(env, latency=LATENCY_MAX, values=None):
    """Failures of the cycle model checks over the whole run, and its result."""
    await settle(env)
    cycles = env.since_reset
    result = build_model(env, latency=latency, values=values).run(cycles)
    errors = []
    try:
        check_model(env, result, last=cycles - 1, label="cycle model:")
    except TestbenchError as error:
        errors.append(str(error))
    try:
        env.check_never_both_on()
    except TestbenchError as error:
        errors.append(str(error))
    errors += one_trigger_per_point(env, result, cycles)
    return result, errors


async def finish(env, checker, run, bench=None):
    """Run the stimulus, then the model checks, whether or not it completed."""
    try:
        await run
    except AssertionError as error:
        checker.check(False, f"stimulus stopped in cycle {env.since_reset}: {error}")
    options = {}
    if bench is not None:
        options = {"latency": bench.latency or LATENCY_MAX, "values": bench.values}
    _, errors = await model_findings(env, **options)
    for error in errors[:40]:
        checker.check(False, error)
    checker.done()


# -----------------------------------------------------------------------------
# TRIG_DELAY lowered while RUNNING
# -----------------------------------------------------------------------------

LOWER_PERIOD = 1000
LOWER_CONVERSIONS = (200, 20)


async def show_delay(env, checker, value, label):
    """Write TRIG_DELAY after a trigger and wait for three more, by which the
    set copied after the write has been loaded."""
    await trigger_at(env)
    await env.write_reg("TRIG_DELAY", value)
    for _ in range(3):
        await trigger_at(env)
    data = await env.read_reg("CMP_TRIG_DELAY")
    checker.check(data == value, f"{label}: CMP_TRIG_DELAY reads {data} three triggers after "
                                 f"the write, expected {value}")


async def lowered_round(env, checker, conversion):
    label = f"conversion time {conversion}"
    top = LOWER_PERIOD - 1
    interval = LOWER_PERIOD
    step = interval - conversion
    await start_block(env, LOWER_PERIOD, 1, top, conversion)
    await trigger_at(env)

    # Steps of exactly the largest size allowed
    value = top
    while value:
        value = max(value - step, 0)
        await show_delay(env, checker, value, f"{label}, lowered to {value}")
    await show_delay(env, checker, top, f"{label}, raised to {top}")
    trip = await env.read_reg("TRIP")
    checker.check(trip == 0, f"{label}: TRIP {trip:#x} after steps within the rule")

    # One cycle more than the rule allows
    value = top - step - 1
    previous = await trigger_at(env)
    await env.write_reg("TRIG_DELAY", value)
    tripped = await wait_state(env, TRIPPED, 3 * interval) - env.reset_cycle

    # The set of the trigger in cycle previous carries the write. It is
    # loaded at the first point after it is complete, whose trigger then
    # comes conversion - 1 cycles after the one before it.
    point = previous - top - 1
    while point - 1 < previous + conversion + LATENCY_MAX:
        point += interval
    before = point - interval + top + 1
    trigger = point + value + 1
    seen = seen_triggers(env, previous, tripped)
    expected = sorted({previous, before, trigger})
    checker.check(seen == expected, f"{label}, lowered by {step + 1}: triggers {seen}, "
                                    f"expected {expected}")
    checker.check(tripped == trigger + 2, f"{label}, lowered by {step + 1}: TRIPPED from "
                                          f"cycle {tripped}, expected {trigger + 2}")
    causes, first = await env.trip_cause()
    checker.check((causes, first) == (TIMEOUT_BIT, CAUSES["SAMPLE_TIMEOUT"]),
                  f"{label}, lowered by {step + 1}: TRIP causes {causes:#x} first {first}")
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await env.wait_cycles(conversion)


async def lowered_stimulus(env, checker):
    for conversion in LOWER_CONVERSIONS:
        await lowered_round(env, checker, conversion)


@cocotb.test()
async def test_trigger_delay_lowered(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 32)
    await env.start()
    checker = Checker(env)
    await finish(env, checker, lowered_stimulus(env, checker))


# -----------------------------------------------------------------------------
# Stop at a valley with a set pending
# -----------------------------------------------------------------------------

STOP_PERIOD = 1000
STOP_DELAY = 300
SET_PERIOD = 1400
SET_DELAY = 700
AGAIN_PERIOD = 900
AGAIN_DELAY = 250

# DOUBLE and the cycle of the ENABLE clear before the peak (None: after the copy)
STOP_ROUNDS = ((0, None), (1, 1), (1, 2))


async def stop_round(env, checker, double, lead):
    label = (f"DOUBLE {double}, ENABLE cleared "
             + ("after the copy" if lead is None else f"in cycle p - {lead} of a peak p"))
    start = await start_block(env, STOP_PERIOD, double, STOP_DELAY)
    span = 2 * STOP_PERIOD

    # A trigger of a valley, so that with DOUBLE a peak comes next
    while True:
        trigger = await trigger_at(env)
        point = trigger - STOP_DELAY - 1
        if (point - start) % span == 0:
            break
    arrival = trigger + CONVERSION
    peak = point + STOP_PERIOD
    valley = point + span

    # PERIOD and TRIG_DELAY in the copy, so the set carries both
    await put_at(env, "PERIOD", SET_PERIOD, arrival - 4)
    await put_at(env, "TRIG_DELAY", SET_DELAY, arrival + 1)
    if lead is None:
        clear_at, stop = arrival + 10, valley
    else:
        clear_at, stop = peak - lead, (peak if lead >= 2 else valley)
    loaded = stop == valley
    old = (carrier_word(STOP_PERIOD, double), STOP_DELAY)
    new = (carrier_word(SET_PERIOD, double), SET_DELAY) if loaded else old

    # Carrier registers on both sides of the stop
    steps = [(clear_at, "CTRL", None), (stop - 10, "CMP_PERIOD", old[0]),
             (stop - 6, "CMP_TRIG_DELAY", old[1]), (stop + 2, "CMP_PERIOD", new[0]),
             (stop + 6, "CMP_TRIG_DELAY", new[1]), (stop + 10, "CMP_A", 0)]
    for cycle, register, expected in sorted(steps):
        if register == "CTRL":
            await put_at(env, "CTRL", running(double, enable=0), cycle)
            continue
        data = await read_at(env, register, cycle)
        checker.check(data == expected, f"{label}: {register} reads {data:#x} in cycle "
                                        f"{cycle - stop:+d} of the stop, expected {expected:#x}")
    status = await env.read_reg("STATUS")
    checker.check(status & 0xC3 == STOPPED, f"{label}: STATUS {status:#x} after the stop, "
                                            f"expected STOPPED with no set")
    stopped = first_in_state(env, STOPPED, point, stop + 10)
    checker.check(stopped == stop, f"{label}: STOPPED from cycle {stopped}, expected {stop}")

    # New registers for the restart, at the next valley of the carrier
    await env.write_reg("TRIG_DELAY", AGAIN_DELAY)
    await env.write_reg("PERIOD", AGAIN_PERIOD)
    again = stop + (2 * SET_PERIOD if loaded else STOP_PERIOD)
    data = await read_at(env, "CMP_PERIOD", again - 6)
    checker.check(data == new[0], f"{label}: CMP_PERIOD reads {data:#x} before the next "
                                  f"valley, expected {new[0]:#x}")
    await put_at(env, "CTRL", running(double), again - 2)
    restarted = await wait_state(env, RUNNING, 3 * SET_PERIOD) - env.reset_cycle
    checker.check(restarted == again, f"{label}: RUNNING again from cycle {restarted}, "
                                      f"expected the valley {again}")
    for cycle, register, expected in ((again + 2, "CMP_PERIOD",
                                       carrier_word(AGAIN_PERIOD, double)),
                                      (again + 6, "CMP_TRIG_DELAY", AGAIN_DELAY)):
        data = await read_at(env, register, cycle)
        checker.check(data == expected, f"{label}: {register} reads {data:#x} after the "
                                        f"restart, expected {expected:#x}")
    first = await trigger_at(env)
    checker.check(first == again + AGAIN_DELAY + 1, f"{label}: first trigger after the restart "
                                                    f"in cycle {first}, expected "
                                                    f"{again + AGAIN_DELAY + 1}")
    for _ in range(2):
        await trigger_at(env)
    await stop_block(env, double)


async def stop_stimulus(env, checker):
    for double, lead in STOP_ROUNDS:
        await stop_round(env, checker, double, lead)


@cocotb.test()
async def test_stop_at_valley_with_set(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 33)
    await env.start()
    checker = Checker(env)
    await finish(env, checker, stop_stimulus(env, checker))


# -----------------------------------------------------------------------------
# Writes at the starting valley
# -----------------------------------------------------------------------------

CUTOFF_PERIOD = 800
CUTOFF_DELAY = 100
CUTOFF_CASES = [("TRIG_DELAY", 500, -2), ("TRIG_DELAY", 500, -1), ("TRIG_DELAY", 500, 0),
                ("PERIOD", 1200, -2), ("PERIOD", 1200, -1), ("PERIOD", 1200, 0)]


async def cutoff_case(env, checker, register, value, offset):
    label = f"{register} {value} written in cycle v {offset:+d} of the starting valley v"
    env.adc.delay = CONVERSION
    await env.write_reg("TRIG_DELAY", CUTOFF_DELAY)
    await setup_duty(env, period=CUTOFF_PERIOD, deadtime=DEADTIME, min_pulse=MIN_PULSE,
                     duty=DUTY, double=True, trig_delay=CUTOFF_DELAY, enable=False)
    valley = await next_valley(env, 40) - env.reset_cycle
    await put_at(env, "CTRL", running(1), valley - 8)
    await put_at(env, register, value, valley + offset)

    # The valley uses writes up to cycle v - 2
    used = offset <= -2
    period = value if register == "PERIOD" and used else CUTOFF_PERIOD
    delay = value if register == "TRIG_DELAY" and used else CUTOFF_DELAY
    words = {"CMP_PERIOD": carrier_word(period, 1), "CMP_TRIG_DELAY": delay}
    for cycle, name in ((valley + 3, "CMP_PERIOD"), (valley + 7, "CMP_TRIG_DELAY")):
        data = await read_at(env, name, cycle)
        checker.check(data == words[name], f"{label}: {name} reads {data:#x} at the valley, "
                                           f"expected {words[name]:#x}")
    first = await trigger_at(env)
    started = first_in_state(env, RUNNING, valley - 2, first)
    checker.check(started == valley, f"{label}: RUNNING from cycle {started}, expected {valley}")
    checker.check(first == valley + delay + 1, f"{label}: first trigger in cycle {first}, "
                                               f"expected {valley + delay + 1}")

    # Later writes come with the first set
    for _ in range(3):
        await trigger_at(env)
    period = value if register == "PERIOD" else CUTOFF_PERIOD
    delay = value if register == "TRIG_DELAY" else CUTOFF_DELAY
    words = {"CMP_PERIOD": carrier_word(period, 1), "CMP_TRIG_DELAY": delay}
    for name, expected in words.items():
        data = await env.read_reg(name)
        checker.check(data == expected, f"{label}: {name} reads {data:#x} three triggers "
                                        f"later, expected {expected:#x}")
    await stop_block(env, 1)


async def cutoff_stimulus(env, checker):
    for case in CUTOFF_CASES:
        await cutoff_case(env, checker, *case)


@cocotb.test()
async def test_trigger_write_cutoff(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 34)
    await env.start()
    checker = Checker(env)
    await finish(env, checker, cutoff_stimulus(env, checker))


# -----------------------------------------------------------------------------
# Trigger in the first cycle after RUNNING
# -----------------------------------------------------------------------------

LEAVE_PERIOD = 512
LEAVE_DELAY = LEAVE_PERIOD - 1


async def check_quiet_restart(env, checker, label):
    """Restart and let three triggers pass with no trip and no dropped set."""
    await clear_counters(env)
    await env.write_reg("CTRL", running(1))
    start = await wait_state(env, RUNNING, STOP_WAIT) - env.reset_cycle
    for _ in range(3):
        await trigger_at(env)
    await env.wait_cycles(CONVERSION + 4)
    trip = await env.read_reg("TRIP")
    dropped = await env.read_reg("COUNT_DROPPED")
    checker.check((trip, dropped) == (0, 0), f"{label}: TRIP {trip:#x} and COUNT_DROPPED "
                                             f"{dropped} after the restart")
    return start


async def check_stray(env, checker, expected, label):
    dropped = await env.read_reg("COUNT_DROPPED")
    events = await env.read_reg("EVENTS")
    checker.check(dropped == expected and field_get("EVENTS", events, "STRAY") == expected,
                  f"{label}: COUNT_DROPPED {dropped}, EVENTS {events:#x}, expected "
                  f"{expected} STRAY set")


async def leave_stimulus(env, checker):
    span = 2 * LEAVE_PERIOD
    start = await start_block(env, LEAVE_PERIOD, 1, LEAVE_DELAY)
    for _ in range(2):
        await trigger_at(env)
    await clear_counters(env)

    # ENABLE cleared so that the block stops at a peak, where the trigger of
    # the valley before it shows
    label = "stop at a peak"
    valley = start + span * -(-(env.since_reset + 40 - start) // span)
    peak = valley + LEAVE_PERIOD
    await put_at(env, "CTRL", running(1, enable=0), peak - 2)
    await until(env, peak + CONVERSION + 8)
    seen = seen_triggers(env, valley + 1, env.since_reset - 1)
    checker.check(seen == [peak], f"{label}: triggers {seen}, expected [{peak}]")
    stopped = first_in_state(env, STOPPED, valley, env.since_reset - 1)
    checker.check(stopped == peak, f"{label}: STOPPED from cycle {stopped}, expected {peak}")
    await check_stray(env, checker, 1, label)
    trip = await env.read_reg("TRIP")
    checker.check(trip == 0, f"{label}: TRIP {trip:#x}")
    await env.wait_cycles(CONVERSION)
    start = await check_quiet_restart(env, checker, label)

    # Software trips in cycles u + d - 1 and u + d of a point u
    for lead in (-1, 0):
        label = f"software trip in cycle u + d {lead:+d}"
        await clear_counters(env)
        point = start + LEAVE_PERIOD * -(-(env.since_reset + 40 - start) // LEAVE_PERIOD)
        write = point + LEAVE_DELAY + lead
        await put_at(env, "TRIP_CLEAR", SOFTWARE_TRIP_KEY, write)
        await until(env, point + LEAVE_DELAY + 1 + CONVERSION + 8)
        trigger = point + LEAVE_DELAY + 1
        expected = [trigger] if lead == 0 else []
        seen = seen_triggers(env, point + 1, env.since_reset - 1)
        checker.check(seen == expected, f"{label}: triggers {seen}, expected {expected}")
        tripped = first_in_state(env, TRIPPED, point, env.since_reset - 1)
        checker.check(tripped == write + 1, f"{label}: TRIPPED from cycle {tripped}, expected "
                                            f"{write + 1}")
        await check_stray(env, checker, 1 if lead == 0 else 0, label)
        causes, first = await env.trip_cause()
        checker.check((causes, first) == (SOFTWARE_BIT, CAUSES["SOFTWARE"]),
                      f"{label}: TRIP causes {causes:#x} first {first}")
        await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
        await env.wait_cycles(CONVERSION)
        start = await check_quiet_restart(env, checker, label)


@cocotb.test()
async def test_trigger_after_leaving_running(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 35)
    await env.start()
    checker = Checker(env)
    await finish(env, checker, leave_stimulus(env, checker))


# -----------------------------------------------------------------------------
# Restart after a trip with an update in flight
# -----------------------------------------------------------------------------

RESTART_PERIOD = 600
RESTART_DELAY = 40
RESTART_CTRL = ctrl(ENABLE=1, MODE="CURRENT", DOUBLE=1, DECOUPLE=1)
RESTART_REGISTERS = {
    "MIN_PULSE": 20, "PERIOD": RESTART_PERIOD, "TRIG_DELAY": RESTART_DELAY,
    "KP_D": 0x2400, "KI_D": 0x0500, "KP_Q": 0x1C00, "KI_Q": 0x0380,
    "IREF": pack_pair(0x0900, -0x0C00), "VREF": 0,
    "LD": 0x0600, "LQ": 0x0900, "PSI": 0x0400, "ADVANCE": 0x1800, "MOD_LIMIT": 37837,
}
RESULT_NAMES = ("ID_MEAS", "IQ_MEAS", "VD_CMD", "VQ_CMD", "VDC", "THETA")
ACTIVE_NAMES = ("CMP_A", "CMP_B", "CMP_C", "CMP_PERIOD", "CMP_TRIG_DELAY")


class RestartBench:
    """Sample sets of the run and the update model's result of each."""

    def __init__(self, env):
        self.env = env
        self.registers = dict(UPDATE_RESET)
        self.registers.update(RESTART_REGISTERS)
        self.registers["CTRL"] = RESTART_CTRL
        self.config = config_of(self.registers)
        rng = np.random.default_rng([SEED, 36, env.adc_w])
        self.stimulus = Stimulus(env.adc_w, 0, rng)
        self.integrators = um.Integrators()
        self.values = {}
        self.latency = None

    def sample(self, index, trigger):
        return self.stimulus.sample_set(self.registers)

    def update(self, arrival):
        """Model result of the set of the given cycle, chained on the integrators."""
        sets = [item for item in self.env.adc.sets
                if item.cycle == arrival + self.env.reset_cycle and item.kind == "answer"]
        if len(sets) != 1:
            raise TestbenchError(f"{len(sets)} sample sets in cycle {arrival}")
        driven = sets[0].sample
        samples = um.SampleSet(ia=driven.ia, ib=driven.ib, ic=driven.ic, vdc=driven.vdc,
                               theta=driven.theta, omega=driven.omega)
        result = um.update(self.env.adc_w, samples, self.config, self.integrators)
        self.integrators = result.integrators
        self.values[arrival] = (result.cmp_a, result.cmp_b, result.cmp_c)
        return result

    async def program(self):
        env = self.env
        env.adc.delay = CONVERSION
        env.adc.values = self.sample
        await env.write_reg("DEADTIME", DEADTIME)
        for name, value in RESTART_REGISTERS.items():
            await env.write_reg(name, value)
        await env.write_reg("CTRL", RESTART_CTRL)
        return await wait_state(env, RUNNING, STOP_WAIT) - env.reset_cycle

    async def check_results(self, checker, result, updates, label):
        expected = expected_words(result)
        for name in RESULT_NAMES:
            data = await self.env.read_reg(name)
            checker.check(data == expected[name], f"{label}: {name} {data:#x}, expected "
                                                  f"{expected[name]:#x}")
        count = await self.env.read_reg("COUNT_UPDATES")
        checker.check(count == updates, f"{label}: COUNT_UPDATES {count}, expected {updates}")

    async def check_active(self, checker, result, point, label):
        """CMP registers read just after the point that loads the set."""
        expected = compare_words((result.cmp_a, result.cmp_b, result.cmp_c, result.period,
                                  result.double))
        expected["CMP_TRIG_DELAY"] = RESTART_DELAY
        for index, name in enumerate(ACTIVE_NAMES):
            data = await read_at(self.env, name, point + 2 + 4 * index)
            checker.check(data == expected[name], f"{label}: {name} {data:#x} after the load, "
                                                  f"expected {expected[name]:#x}")


def trip_offsets(latency):
    """Offsets after the sample set, spread over the whole update in flight."""
    return sorted(set(range(1, latency, 9)) | {2, 3, latency - 2, latency - 1, latency})


async def checked_updates(env, bench, checker, label):
    """The first two updates after a start, with the integrators cleared and
    COUNT_UPDATES cleared before the first; returns their results."""
    await env.write_reg("COUNT_UPDATES", 0)
    bench.integrators = um.Integrators()
    results = []
    for index in range(2):
        trigger = await trigger_at(env)
        arrival = trigger + CONVERSION
        await until(env, arrival + bench.latency + 2)
        result = bench.update(arrival)
        results.append(result)
        await bench.check_results(checker, result, index + 1, f"{label}, update {index + 1}")
        point = trigger - RESTART_DELAY - 1 + RESTART_PERIOD
        await bench.check_active(checker, result, point, f"{label}, update {index + 1}")
    return results


async def restart_round(env, bench, checker, start, offset):
    latency = bench.latency
    label = f"trip in cycle a + {offset}"
    results = await checked_updates(env, bench, checker, label)

    # The third update is cut by a software trip
    trigger = await trigger_at(env)
    arrival = trigger + CONVERSION
    await put_at(env, "TRIP_CLEAR", SOFTWARE_TRIP_KEY, arrival + offset)
    leave = arrival + offset + 1
    await until(env, arrival + max(offset, latency) + 4)
    cut = bench.update(arrival)
    finished = offset >= latency
    await bench.check_results(checker, cut if finished else results[-1], 3 if finished else 2,
                              f"{label}, after the trip")
    status = await env.read_reg("STATUS")
    checker.check(status & 0xD3 == TRIPPED, f"{label}: STATUS {status:#x} after the trip, "
                                            f"expected TRIPPED, not BUSY, no set")
    for name in ("CMP_A", "CMP_B", "CMP_C"):
        data = await env.read_reg(name)
        checker.check(data == 0, f"{label}: {name} {data} after the trip")
    tripped = first_in_state(env, TRIPPED, trigger, env.since_reset - 1)
    checker.check(tripped == leave, f"{label}: TRIPPED from cycle {tripped}, expected {leave}")

    # Clear, let the conversion time pass, and restart at the first valley allowed
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    span = 2 * RESTART_PERIOD
    earliest = max(leave + CONVERSION, env.since_reset + 6)
    valley = start + span * -(-(earliest - start) // span)
    await put_at(env, "CTRL", RESTART_CTRL, valley - 2)
    restarted = await wait_state(env, RUNNING, 2 * span) - env.reset_cycle
    checker.check(restarted == valley, f"{label}: RUNNING again from cycle {restarted}, "
                                       f"expected {valley}")
    return valley


async def restart_stimulus(env, bench, checker):
    # Update latency from STATUS.BUSY, then a fresh start
    env.adc.delay = CONVERSION
    await start_block(env, RESTART_PERIOD, 1, RESTART_DELAY)
    bench.latency = busy_latency(await status_after_sets(env, CONVERSION, count=2))
    if bench.latency is None or not LATENCY_MIN <= bench.latency <= LATENCY_MAX:
        raise TestbenchError(f"update latency {bench.latency} from STATUS.BUSY")
    env.log.info(f"update latency {bench.latency}, trips at a + "
                 f"{trip_offsets(bench.latency)}")
    await env.reset()

    start = await bench.program()
    for offset in trip_offsets(bench.latency):
        start = await restart_round(env, bench, checker, start, offset)
    await checked_updates(env, bench, checker, "after the last restart")


@cocotb.test()
async def test_restart_after_trip(dut):
    env = FocEnv(dut, seed=SEED * 1000 + 36)
    await env.start()
    checker = Checker(env)
    bench = RestartBench(env)
    await finish(env, checker, restart_stimulus(env, bench, checker), bench)
