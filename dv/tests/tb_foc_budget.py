# =============================================================================
# tb_foc_budget.py : measured budgets of tks_foc at the pins
# =============================================================================

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import CLEAR_KEY, FocEnv, SampleSet, ctrl  # noqa: E402
from tb_foc_motor import (HIGH, LOW, OFF, Window, expected_labels, leg_labels,  # noqa: E402
                          per_cycle)
from tb_foc_regs import TRIPPED, Checker, software_trip, start_running  # noqa: E402

LATENCY_LIMIT = 128


def budget(env, item, value, limit):
    env.log.info(f"BUDGET {item} {value} {limit}")


def min_pulse(value, period, pulse):
    value = min(max(value, 0), period)
    if 0 < value < pulse:
        value = 0 if 2 * value < pulse else pulse
    rest = period - value
    if 0 < rest < pulse:
        value = period if 2 * rest < pulse else period - pulse
    return value


class RegisterLog:
    """Register values by cycle, from the writes a test makes."""

    def __init__(self, env, **values):
        self.env = env
        self.values = dict(values)
        self.writes = []

    def at(self, name, cycle):
        value = self.values.get(name, 0)
        for completed, register, data in self.writes:
            if register == name and completed < cycle:
                value = data
        return value

    async def write_at(self, name, value, cycle):
        self.writes.append((cycle, name, value))
        await self.env.write_at(name, value, cycle)


async def next_trigger(env):
    await RisingEdge(env.dut.adc_trig_o)
    return env.cycle


def all_off_from(env, first, last):
    """First cycle from which every gate stays off up to last, or None."""
    high = per_cycle(env, env.gates.high, first, last)
    low = per_cycle(env, env.gates.low, first, last)
    on = np.nonzero((high != 0) | (low != 0))[0]
    if len(on) == 0:
        return first
    if on[-1] == last - first:
        return None
    return first + int(on[-1]) + 1


def off_gaps(labels_high, labels_low):
    """Off stretches of one leg before a gate comes on: (length, same side)."""
    state = np.where(labels_high == 1, HIGH, np.where(labels_low == 1, LOW, OFF)).tolist()
    gaps = []
    previous = None
    run = 0
    for value in state:
        if value == OFF:
            run += 1
            continue
        if run and previous is not None:
            gaps.append((run, value == previous))
        run = 0
        previous = value
    return gaps


# -----------------------------------------------------------------------------
# Update latency
# -----------------------------------------------------------------------------

async def status_after_sets(env, delay, count=3):
    """STATUS by offset from the sample set, read over several sets so that
    every offset up to the latency limit is covered."""
    flags = {}
    for phase in range(count):
        trigger = await next_trigger(env)
        arrival = trigger + delay
        access = await env.read_at("STATUS", arrival + 1 + phase)
        samples = [(access.cycle, access.data)]
        while env.cycle < arrival + LATENCY_LIMIT + 8:
            data, _ = await env.read("STATUS")
            samples.append((env.accesses[-1].cycle, data))
        for cycle, data in samples:
            flags[cycle - arrival] = data
    return flags


def busy_latency(flags):
    """First offset at which STATUS.BUSY reads low, the cycle the set is complete."""
    done = sorted(offset for offset, data in flags.items() if offset > 0 and not data & 0x10)
    return done[0] if done else None


async def load_case(env, period, delay, lead, value):
    """Answer one trigger so that the set arrives lead cycles before the next point;
    returns CMP_A before the point, at the point and at the point after, and LATE."""
    first = await next_trigger(env)
    await env.until(first + delay + 8)
    await env.write_reg("DUTY_A", value)
    await env.write_reg("EVENTS", 0xF)
    await env.write_reg("COUNT_LATE", 0)
    env.adc.delay = period - 1 - lead
    trigger = await next_trigger(env)
    point = trigger - 1 + period
    await env.wait_cycles(2)
    env.adc.delay = delay
    before = await env.read_at("CMP_A", point - 3)
    at_point = await env.read_at("CMP_A", point)
    late = await env.read_reg("COUNT_LATE")
    following = await env.read_at("CMP_A", point + period)
    return before.data, at_point.data, following.data, late


@cocotb.test()
async def budget_update_latency(dut):
    env = FocEnv(dut, seed=11)
    await env.start()
    checker = Checker(env)
    period = 1000
    delay = 20
    env.adc.delay = delay
    await start_running(env, "DUTY", period=period, double=1, DEADTIME=20, MIN_PULSE=40,
                        DUTY_A=100)

    # STATUS.BUSY over every cycle after a set
    flags = await status_after_sets(env, delay)
    latency = busy_latency(flags)
    checker.check(latency is not None, "STATUS.BUSY never low after a sample set")
    if latency is None:
        checker.done()
    missing = [offset for offset in range(1, latency + 1) if offset not in flags]
    busy = [offset for offset in range(1, latency) if offset in flags
            and not flags[offset] & 0x10]
    checker.check(not missing, f"STATUS not read at offsets {missing[:5]}")
    checker.check(not busy, f"STATUS.BUSY low in flight at offsets {busy[:5]}")

    # Sets 129 and L + 1 cycles before a point are loaded there, one L cycles
    # before waits for the next point and counts as LATE
    value = 300
    for lead, loaded in ((129, True), (latency + 1, True), (latency, False)):
        value += 40
        before, at_point, following, late = await load_case(env, period, delay, lead, value)
        expected = value if loaded else before
        checker.check(before != value and at_point == expected and following == value,
                      f"set {lead} cycles before the point: CMP_A {before}, {at_point}, "
                      f"{following}, expected {expected} at the point")
        checker.check(late == (0 if loaded else 1), f"set {lead} cycles before the point: "
                                                   f"COUNT_LATE {late}")
        env.log.info(f"set {lead} cycles before an update point: loaded "
                     f"{at_point == value}, COUNT_LATE {late}")
    budget(env, "update_latency", latency, LATENCY_LIMIT)
    checker.check(latency <= LATENCY_LIMIT, f"update latency {latency} cycles")
    checker.done()


@cocotb.test()
async def status_pending_until_load(dut):
    """STATUS.PENDING from the cycle the set is complete to the point that loads it."""
    env = FocEnv(dut, seed=16)
    await env.start()
    checker = Checker(env)
    delay = 20
    env.adc.delay = delay
    await start_running(env, "DUTY", period=1000, double=1, DEADTIME=20, MIN_PULSE=40)
    flags = await status_after_sets(env, delay)
    latency = busy_latency(flags)
    pending = sorted(offset for offset, data in flags.items() if data & 0x80)
    early = [offset for offset in pending if latency is None or offset < latency]
    absent = [offset for offset, data in flags.items()
              if latency is not None and offset >= latency and not data & 0x80]
    checker.check(not early, f"STATUS.PENDING set in flight at offsets {early[:5]}")
    checker.check(not absent, f"STATUS.PENDING low after the set is complete (BUSY low from "
                              f"offset {latency}) at offsets {sorted(absent)[:5]}")
    checker.done()


# -----------------------------------------------------------------------------
# Update rate and dead time
# -----------------------------------------------------------------------------

async def duty_stream(env, checker, period, deadtime, pulse, updates, rng, lead=129,
                      extra=0, check_pins=True):
    """DUTY mode at DOUBLE with new duties every update and sets arriving lead cycles
    before the next point; checks every half-period at the pins unless told not to.
    Returns the first and last cycle and the number of windows that differ."""
    log = RegisterLog(env, DUTY_A=0, DUTY_B=0, DUTY_C=0)
    env.adc.delay = period - lead - 1
    running = await start_running(env, "DUTY", period=period, double=1, extra=extra,
                                  DEADTIME=deadtime, MIN_PULSE=pulse, TRIG_DELAY=0, DUTY_A=0,
                                  DUTY_B=0, DUTY_C=0)
    await env.write_reg("EVENTS", 0xF)
    await env.write_reg("COUNT_UPDATES", 0)
    await env.write_reg("COUNT_LATE", 0)
    await env.write_reg("COUNT_DROPPED", 0)
    choices = [value for value in (0, period, 1, 3, pulse - 1, pulse, pulse + 1, period - pulse,
                                   period - 3, period - 1, period // 2) if 0 <= value <= period]
    sets = []
    points = []
    for index in range(updates):
        trigger = await next_trigger(env)
        point = trigger - 1
        points.append(point)
        arrival = trigger + env.adc.delay
        sets.append(tuple(min_pulse(log.at(name, arrival + 2), period, pulse)
                          for name in ("DUTY_A", "DUTY_B", "DUTY_C")))
        cycle = arrival + 10
        for name in ("DUTY_A", "DUTY_B", "DUTY_C"):
            value = rng.choice(choices) if rng.random() < 0.5 else rng.randrange(period + 1)
            await log.write_at(name, value, cycle)
            cycle += 3
    await env.wait_cycles(period + deadtime + 8)

    # Each window runs the set of the previous point
    errors = 0
    for index in range(1, len(points) - 1 if check_pins else 1):
        valley = (points[index] - running) % (2 * period) == 0
        window = Window(points[index] + 2, points[index + 1] + 2, valley, period, None)
        high = per_cycle(env, env.gates.high, window.start, window.end + deadtime + 2)
        low = per_cycle(env, env.gates.low, window.start, window.end + deadtime + 2)
        expected = expected_labels(window, sets[index - 1])
        wrong = []
        for leg in range(3):
            labels = leg_labels((high >> leg) & 1, (low >> leg) & 1, deadtime)
            labels = labels[:window.end - window.start]
            bad = np.nonzero(labels != expected[leg])[0]
            if len(bad):
                wrong.append(f"leg {leg} compare {sets[index - 1][leg]} measured "
                             f"{np.count_nonzero(labels == HIGH)}, first wrong cycle at "
                             f"offset {bad[0]}")
        if wrong:
            errors += 1
            if errors <= 5:
                checker.check(False, f"window at {window.start}: " + ", ".join(wrong))
    spacing = set(np.diff(points).tolist())
    checker.check(spacing == {period}, f"update points {sorted(spacing)} apart")
    return points[0], points[-1] + period, errors


@cocotb.test()
async def budget_update_rate(dut):
    env = FocEnv(dut, seed=12)
    await env.start()
    checker = Checker(env)
    updates = 64
    _, _, errors = await duty_stream(env, checker, 256, 10, 20, updates, env.rng)
    env.adc.answer = False
    counted = await env.read_reg("COUNT_UPDATES")
    late = await env.read_reg("COUNT_LATE")
    dropped = await env.read_reg("COUNT_DROPPED")
    events = await env.read_reg("EVENTS")
    loaded = updates - 2 - errors
    budget(env, "update_rate", f"{loaded}/{updates - 2}", "1/1")
    env.log.info(f"COUNT_UPDATES {counted}, COUNT_LATE {late}, COUNT_DROPPED {dropped}, "
                 f"EVENTS {events:#x}")
    checker.check(counted >= updates and late == 0 and dropped == 0 and events & 7 == 0,
                  "updates lost at PERIOD 256 with DOUBLE")
    checker.done()


@cocotb.test()
async def budget_dead_time(dut):
    env = FocEnv(dut, seed=13)
    await env.start()
    checker = Checker(env)
    deadtime = 12

    # Hand-overs that are never cut (MIN_PULSE above the dead time), then a trip
    # into ASC_LOW and out of it
    first, last, errors = await duty_stream(env, checker, 400, deadtime, 2 * deadtime, 40,
                                            env.rng, extra=ctrl(SAFE_STATE="ASC_LOW"))
    await env.write_reg("DUTY_A", 200)
    await env.write_reg("DUTY_B", 200)
    await env.write_reg("DUTY_C", 200)
    await env.wait_cycles(1000)
    await software_trip(env)
    await env.wait_cycles(100)
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await env.wait_cycles(50)
    end = env.cycle - 2
    uncut = []
    for leg in range(3):
        high = per_cycle(env, env.gates.high, first, end)
        low = per_cycle(env, env.gates.low, first, end)
        uncut += off_gaps((high >> leg) & 1, (low >> leg) & 1)

    # Short pulses below the dead time cut hand-overs
    await env.reset()
    env.adc.answer = True
    start = env.cycle
    await duty_stream(env, checker, 300, deadtime, 0, 40, env.rng, check_pins=False)
    end = env.cycle - 2
    cut = []
    for leg in range(3):
        high = per_cycle(env, env.gates.high, start, end)
        low = per_cycle(env, env.gates.low, start, end)
        cut += off_gaps((high >> leg) & 1, (low >> leg) & 1)

    handovers = [length for length, same in uncut if not same]
    shortest = min(length for length, _ in uncut + cut)
    budget(env, "dead_time_uncut", f"{min(handovers)}..{max(handovers)}", deadtime)
    budget(env, "dead_time_any", shortest, deadtime)
    env.log.info(f"{len(handovers)} uncut hand-overs, {len(cut)} off stretches with short "
                 f"pulses")
    checker.check(set(handovers) == {deadtime}, f"uncut hand-overs of {sorted(set(handovers))}")
    checker.check(shortest >= deadtime, f"off stretch of {shortest} cycles")
    env.check_never_both_on()
    checker.done()


# -----------------------------------------------------------------------------
# Trips
# -----------------------------------------------------------------------------

@cocotb.test()
async def budget_digital_trip(dut):
    env = FocEnv(dut, seed=14)
    await env.start()
    checker = Checker(env)
    period = 500
    full = 1 << (env.adc_w - 1)
    await env.configure(OC_LIMIT=full // 2)
    worst = 0
    for trial, offset in enumerate((0, 37, 120, 249, 250, 251, 260, 400, 480, 499)):
        await start_running(env, "DUTY", period=period, double=1, DEADTIME=10, MIN_PULSE=20,
                            DUTY_A=200, DUTY_B=250, DUTY_C=300)
        for _ in range(2):
            trigger = await next_trigger(env)
        arrival = trigger - 1 + offset + 60
        current = 3 * full // 4
        env.adc.stray(arrival, SampleSet(current if trial % 2 else 0,
                                         -current if trial % 2 == 0 else 0, 0))
        await env.wait_cycles(arrival - env.cycle + 30)
        off = all_off_from(env, arrival, arrival + 28)
        tripped = env.cycle_of(env.state.times[-1])
        causes, first = await env.trip_cause()
        checker.check(first == 1 and causes == 2, f"trial {trial}: TRIP {causes:#x} first {first}")
        checker.check(tripped == arrival + 2, f"trial {trial}: TRIPPED from cycle "
                                              f"{tripped - arrival} after the set")
        checker.check(off is not None, f"trial {trial}: a gate stays on after the trip")
        if off is not None:
            worst = max(worst, off - arrival)
        await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    budget(env, "digital_trip", worst, 4)
    checker.check(worst <= 3, f"over-current set to every switch off in {worst} cycles, the "
                              f"datasheet gives cycle a + 3")
    checker.done()


@cocotb.test()
async def budget_hardware_trip(dut):
    env = FocEnv(dut, seed=15)
    await env.start()
    checker = Checker(env)
    for filter_cycles in (1, 4, 16):
        worst = 0
        for offset_ps in (1, 1500, 2999):
            await env.write_reg("TRIP_FILTER", filter_cycles)
            await start_running(env, "DUTY", period=300, double=1, DEADTIME=10, MIN_PULSE=20,
                                DUTY_A=100, DUTY_B=150, DUTY_C=200)
            await env.wait_cycles(env.rng.randrange(300))
            task = env.trip_pulse(filter_cycles + 40, offset_ps=offset_ps)
            fall = await task
            fall_cycle = env.cycle_of(fall)
            cut = env.gates.high.at_time(fall) | env.gates.low.at_time(fall)
            checker.check(cut == 0, f"gates {cut:#x} on at the time trip_ni falls")
            tripped = [env.cycle_of(time) for time, value in
                       zip(env.state.times, env.state.values) if time >= fall and value == 2]
            latch = tripped[0] - fall_cycle if tripped else None
            checker.check(latch is not None and latch <= filter_cycles + 3,
                          f"TRIP_FILTER {filter_cycles}: HARDWARE latched {latch} cycles after "
                          f"trip_ni fell")
            worst = max(worst, latch or 10 ** 6)
            await env.wait_cycles(20)
            checker.check(not env.gates.any_on(fall), "a gate came on after the latched trip")
            causes, first = await env.trip_cause()
            checker.check(causes & 1 and first == 0, f"TRIP {causes:#x} first {first}")
            await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
        budget(env, f"hardware_trip_latch_filter_{filter_cycles}", worst, filter_cycles + 3)

    # Clock stopped
    await start_running(env, "DUTY", period=300, double=1, DEADTIME=10, MIN_PULSE=20,
                        DUTY_A=100, DUTY_B=150, DUTY_C=200)
    while not (int(env.dut.pwm_high_o.value) or int(env.dut.pwm_low_o.value)):
        await RisingEdge(env.dut.clk_i)
    await env.stop_clock()
    await Timer(5000, unit="ps")
    env.trip_low()
    await Timer(1000, unit="ps")
    gates = int(env.dut.pwm_high_o.value) | int(env.dut.pwm_low_o.value)
    checker.check(gates == 0, f"gates {gates:#x} on with trip_ni low and the clock stopped")
    budget(env, "hardware_trip_clock_stopped", "off" if gates == 0 else "on", "off")
    await env.restart_clock()
    await env.wait_cycles(30)
    env.trip_high()
    checker.check(int(env.dut.state_o.value) == TRIPPED, "trip_ni with the clock stopped did "
                                                        "not trip")
    checker.done()

