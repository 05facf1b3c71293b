# =============================================================================
# tb_foc_motor.py : closed current loop of tks_foc around a motor model
# =============================================================================

import sys
from bisect import bisect_right
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import PERIOD_PS, FocEnv, SampleSet, ctrl  # noqa: E402
from model.foc import motor_model as mm  # noqa: E402
from model.foc import update_model as um  # noqa: E402

# -----------------------------------------------------------------------------
# Test settings
# -----------------------------------------------------------------------------

DEADTIME = 16
MIN_PULSE = 32
TRIG_DELAY = 1
CONVERSION = 24
PERIOD = 500
VDC = 0.75
LATENCY_MAX = 128

# Limits on the motor currents in pu of the current ADC. ADC and compare
# rounding move the currents by about 0.002 pu from the reference trajectory.
TRACK_LIMIT = 0.01
EXCURSION = 0.02
SETTLE = 0.02

HOLD_UPDATES = 1600


def pu(value):
    return round(value * 2 ** 14) & 0xFFFF


def iref(current_d, current_q):
    return pu(current_d) | (pu(current_q) << 16)


# Scenario as (update index, action, value); a register write is made in the
# middle of the update interval, so the next sample set is the first to use it.
SCENARIO = [
    (10, "IREF", iref(0.0, 0.4)),
    (70, "IREF", iref(-0.25, 0.4)),
    (120, "IREF", iref(-0.25, -0.3)),
    (170, "IREF", iref(0.0, 0.3)),
    (220, "MOD_LIMIT", round(0.4 * 2 ** 16)),
    (220, "IREF", iref(0.0, 0.6)),
    (280, "MOD_LIMIT", round(2 ** 16 / 3 ** 0.5)),
    (340, "IREF", iref(-0.2, 0.5)),
    (380, "vdc", 0.6),
    (420, "vdc", 0.75),
    (460, "PERIOD", 800),
    (490, "PERIOD", 400),
    (520, "DOUBLE", 0),
    (550, "PERIOD", 300),
    (580, "DOUBLE", 1),
    (610, "PERIOD", 500),
]
LAST_UPDATE = 640 + HOLD_UPDATES

# Checked stretches as (name, first update, last update, axis, reference)
STEPS = [
    ("q step", 10, 70, 1, 0.4),
    ("negative d", 70, 120, 0, -0.25),
    ("negative q", 120, 170, 1, -0.3),
    ("q step back", 170, 220, 1, 0.3),
    ("recovery", 280, 340, 1, 0.6),
    ("dc-link low", 380, 420, 1, 0.5),
    ("dc-link back", 420, 460, 1, 0.5),
]
SATURATED = ("saturated", 240, 280, 1, 0.6)
CARRIER_CHANGES = ("period changes", 460, LAST_UPDATE, None, (-0.2, 0.5))

# -----------------------------------------------------------------------------
# Carrier and pending sets after the datasheet
# -----------------------------------------------------------------------------


@dataclass
class SetRecord:
    index: int
    arrival: int
    period: int
    double: int
    compares: tuple
    reference: tuple


@dataclass
class Window:
    start: int
    end: int
    valley: bool
    period: int
    active: object


class Carrier:
    """Update points while RUNNING, with the pending-set rule of the datasheet."""

    def __init__(self, valley, period, double):
        self.point = valley
        self.valley = True
        self.period = period
        self.double = double
        self.pending = None
        self.active = None

    def next_point(self):
        if self.double:
            return self.point + self.period, not self.valley
        return self.point + 2 * self.period, True

    def step(self):
        """Move to the next update point and load the pending set there."""
        self.point, self.valley = self.next_point()
        pending = self.pending
        if pending is not None:
            if pending.arrival + LATENCY_MAX > self.point - 1:
                raise AssertionError(f"set {pending.index} arrives too late for the point "
                                     f"{self.point}")
            same = (pending.period, pending.double) == (self.period, self.double)
            if self.valley or same:
                self.active = pending
                self.pending = None
                if self.valley:
                    self.period, self.double = pending.period, pending.double
        return self.point


# -----------------------------------------------------------------------------
# Gate measurement
# -----------------------------------------------------------------------------

OFF, HIGH, LOW = 0, 1, 2


def per_cycle(env, recorder, first, last):
    """Values of a recorder at the middle of cycles first to last."""
    times = recorder.times
    begin = env.sample_time(first)
    index = max(0, bisect_right(times, begin) - 1)
    chunk_times = np.asarray(times[index:], dtype=np.int64)
    chunk_values = np.asarray(recorder.values[index:], dtype=np.int64)
    middles = begin + PERIOD_PS * np.arange(last - first + 1, dtype=np.int64)
    position = np.searchsorted(chunk_times, middles, side="right") - 1
    return chunk_values[np.maximum(position, 0)]


def leg_labels(high, low, deadtime):
    """HIGH, LOW or OFF per cycle; the last DEADTIME off cycles before a gate
    comes on count for that gate, which recovers the leg reference."""
    if np.any((high == 1) & (low == 1)):
        raise AssertionError("both gates of a leg on")
    labels = np.where(high == 1, HIGH, np.where(low == 1, LOW, OFF)).tolist()
    upcoming = OFF
    run = 0
    for index in range(len(labels) - 1, -1, -1):
        if labels[index] != OFF:
            upcoming = labels[index]
            run = 0
        else:
            if upcoming != OFF and run < deadtime:
                labels[index] = upcoming
            run += 1
    return np.array(labels)


def expected_labels(window, compares):
    """Leg references of one window in pin time, from the carrier's rule."""
    length = window.end - window.start
    result = []
    for compare in compares:
        labels = np.full(length, LOW)
        if window.valley:
            labels[:compare] = HIGH
            if length > window.period:
                labels[length - compare:] = HIGH
        else:
            labels[length - compare:] = HIGH
        result.append(labels)
    return result


# -----------------------------------------------------------------------------
# Closed loop
# -----------------------------------------------------------------------------

@dataclass
class Trace:
    update: list = field(default_factory=list)
    current: list = field(default_factory=list)
    reference: list = field(default_factory=list)


class ClosedLoop:
    def __init__(self, env, registers):
        self.env = env
        self.adc_w = env.adc_w
        self.registers = dict(registers)
        self.writes = []
        self.motor = mm.Motor(omega=mm.RATED_OMEGA, angle=0x1234_5678)
        self.reference_motor = mm.Motor(omega=mm.RATED_OMEGA, angle=0x1234_5678)
        self.controller = mm.Controller()
        self.integrators = um.Integrators()
        self.vdc = VDC
        self.sets = []
        self.windows = []
        self.trace = Trace()
        self.errors = []
        self.carrier = None

    # Register schedule

    def register_at(self, name, cycle):
        """Value of a register in a cycle, from the writes completed before it."""
        value = self.registers[name]
        for completed, register, data in self.writes:
            if register == name and completed < cycle:
                value = data
        return value

    def copy_at(self, cycle):
        names = ("KP_D", "KI_D", "KP_Q", "KI_Q", "LD", "LQ", "PSI", "ADVANCE", "MOD_LIMIT",
                 "IREF", "PERIOD", "CTRL")
        return {name: self.register_at(name, cycle) for name in names}

    async def write(self, name, value, cycle):
        self.writes.append((cycle, name, value))
        await self.env.write_at(name, value, cycle)

    def error(self, text):
        if len(self.errors) < 20:
            self.env.log.error(text)
        self.errors.append(text)

    # Expected sets

    def bit_exact(self, samples, copy):
        control = copy["CTRL"]
        iref_value = copy["IREF"]
        config = um.Config(
            mode=um.MODE_CURRENT, three_phase=1, decouple=1, double=(control >> 3) & 1,
            period=copy["PERIOD"], min_pulse=MIN_PULSE,
            kp_d=copy["KP_D"], ki_d=copy["KI_D"], kp_q=copy["KP_Q"], ki_q=copy["KI_Q"],
            id_ref=um.to_signed(iref_value & 0xFFFF, 16),
            iq_ref=um.to_signed(iref_value >> 16, 16),
            ld=copy["LD"], lq=copy["LQ"], psi=copy["PSI"], advance=copy["ADVANCE"],
            mod_limit=copy["MOD_LIMIT"])
        result = um.update(self.adc_w, samples, config, self.integrators)
        self.integrators = result.integrators
        return result

    def reference_set(self, arrival, copy):
        control = copy["CTRL"]
        iref_value = copy["IREF"]
        config = mm.LoopConfig(
            registers=copy, period=copy["PERIOD"], double=(control >> 3) & 1,
            min_pulse=MIN_PULSE, decouple=1,
            id_ref=um.to_signed(iref_value & 0xFFFF, 16),
            iq_ref=um.to_signed(iref_value >> 16, 16))
        motor = self.reference_motor
        phases = motor.phase_currents()
        return self.controller.update(phases, self.vdc, motor.turns(arrival), motor.omega,
                                      config).compares

    def adc_codes(self):
        scale = 1 << (self.adc_w - 1)
        codes = [max(-scale, min(scale - 1, round(value * scale)))
                 for value in self.motor.phase_currents()]
        vdc = min((1 << self.adc_w) - 1, round(self.vdc * (1 << self.adc_w)))
        return codes, vdc

    # Windows

    def close_window(self, window):
        """Measure one window at the pins and drive both motors through it."""
        env = self.env
        first, last = window.start, window.end + DEADTIME + 2
        high = per_cycle(env, env.gates.high, first, last)
        low = per_cycle(env, env.gates.low, first, last)
        length = window.end - window.start
        legs = []
        measured = []
        for leg in range(3):
            try:
                labels = leg_labels((high >> leg) & 1, (low >> leg) & 1, DEADTIME)[:length]
            except AssertionError as exc:
                self.error(f"window at {window.start}, leg {leg}: {exc}")
                labels = np.full(length, OFF)
            measured.append(labels)
            legs.append(self.vdc * np.count_nonzero(labels == HIGH) / length)

        if window.active is None:
            for leg, labels in enumerate(measured):
                if np.any(labels != OFF):
                    self.error(f"window at {window.start}: leg {leg} switches before the "
                               f"first set is loaded")
            self.motor.cycle += length
            self.reference_motor.cycle += length
            return

        expected = expected_labels(window, window.active.compares)
        for leg in range(3):
            bad = np.nonzero(measured[leg] != expected[leg])[0]
            if len(bad):
                self.error(f"window at {window.start} (period {window.period}, set "
                           f"{window.active.index} for period {window.active.period}): leg "
                           f"{leg} differs in {len(bad)} cycles, first at offset {bad[0]}, "
                           f"compare {window.active.compares[leg]}, measured high "
                           f"{np.count_nonzero(measured[leg] == HIGH)}")
        self.motor.advance(legs, length)
        period = window.active.period
        reference_legs = [self.vdc * value / period for value in window.active.reference]
        self.reference_motor.advance(reference_legs, length)

    # Sample sets

    async def answer(self, trigger, scenario):
        env = self.env
        carrier = self.carrier
        point = trigger - TRIG_DELAY - 1
        if carrier is None:
            control = self.register_at("CTRL", point)
            carrier = self.carrier = Carrier(point, self.register_at("PERIOD", point),
                                             (control >> 3) & 1)
            self.window_start = point + 2
            self.motor.cycle = point + 2
            self.reference_motor.cycle = point + 2
        else:
            expected = carrier.step()
            if expected != point:
                self.error(f"trigger in cycle {trigger}, expected {expected + TRIG_DELAY + 1}")
                raise AssertionError("carrier lost")
            self.windows.append(Window(self.window_start, point + 2, self.last_valley,
                                       self.last_period, self.last_active))
            self.window_start = point + 2
        self.last_valley = carrier.valley
        self.last_period = carrier.period
        self.last_active = carrier.active
        scenario(self, point)

        arrival = trigger + CONVERSION
        await env.until(arrival - 1)
        for window in self.windows:
            self.close_window(window)
        self.windows = []

        # Sample of both motors at the window end
        codes, vdc = self.adc_codes()
        theta = self.motor.port_theta(arrival)
        omega = self.motor.omega
        samples = um.SampleSet(*codes, vdc, theta, omega)
        copy = self.copy_at(arrival + 2)
        result = self.bit_exact(samples, copy)
        index = len(self.sets)
        record = SetRecord(index, arrival, copy["PERIOD"], (copy["CTRL"] >> 3) & 1,
                           (result.cmp_a, result.cmp_b, result.cmp_c),
                           self.reference_set(arrival, copy))
        self.sets.append(record)
        carrier.pending = record
        self.trace.update.append(index)
        self.trace.current.append(tuple(self.motor.current))
        self.trace.reference.append(tuple(self.reference_motor.current))
        difference = np.abs(self.motor.current - self.reference_motor.current)
        if np.any(difference > TRACK_LIMIT):
            self.error(f"update {index}: currents {np.round(self.motor.current, 4)} differ "
                       f"from the reference {np.round(self.reference_motor.current, 4)}")

        env.adc.send(arrival, SampleSet(*codes, vdc, theta, omega, 1))
        await env.until(arrival + 1)
        # Wrong position values outside the sampled cycle show a late or early capture
        env.set_position((theta + 0x4000) & 0xFFFF, -omega)


def scenario_step(loop, point):
    """Apply the scenario actions of the current update index."""
    index = len(loop.sets)
    cycle = point + loop.carrier.period // 2 + 40
    for update, action, value in SCENARIO:
        if update != index:
            continue
        if action == "vdc":
            loop.vdc = value
            continue
        if action == "DOUBLE":
            control = loop.register_at("CTRL", cycle)
            value = (control & ~0x8) | (value << 3)
            action = "CTRL"
        cocotb.start_soon(loop.write(action, value, cycle))
        cycle += 4


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

def stretch(trace, first, last):
    index = np.array(trace.update)
    mask = (index >= first) & (index < last)
    return np.array(trace.current)[mask]


def check_steps(loop, log):
    failures = []
    trace = loop.trace
    for name, first, last, axis, target in STEPS:
        values = stretch(trace, first + 2, last)[:, axis]
        sign = 1.0 if target >= 0 else -1.0
        overshoot = max(0.0, float(np.max(sign * (values - target))))
        settled = float(np.max(np.abs(values[-10:] - target)))
        log.info(f"RESULT {name}: overshoot {overshoot:.4f} pu (limit {EXCURSION}), "
                 f"last 10 updates within {settled:.4f} pu (limit {SETTLE})")
        if overshoot > EXCURSION or settled > SETTLE:
            failures.append(name)

    name, first, last, axis, target = SATURATED
    values = stretch(trace, first, last)[:, axis]
    log.info(f"RESULT {name}: iq up to {np.max(values):.4f} pu against a reference of {target}")
    if np.max(values) > target - 0.1:
        failures.append(f"{name} (the limit did not bind)")

    name, first, last, _, target = CARRIER_CHANGES
    values = stretch(trace, first, last)
    excursion = float(np.max(np.abs(values - np.array(target))))
    log.info(f"RESULT {name}: largest excursion {excursion:.4f} pu (limit {EXCURSION})")
    if excursion > EXCURSION:
        failures.append(name)

    difference = np.abs(np.array(trace.current) - np.array(trace.reference))
    log.info(f"RESULT reference trajectory: largest difference id {difference[:, 0].max():.5f} "
             f"iq {difference[:, 1].max():.5f} pu (limit {TRACK_LIMIT})")
    return failures


@cocotb.test()
async def closed_loop(dut):
    env = FocEnv(dut, seed=0x30705)
    await env.start()
    registers = mm.register_values()
    control = ctrl(ENABLE=1, MODE="CURRENT", DOUBLE=1, THREE_PHASE=1, DECOUPLE=1)
    initial = {"ADVANCE": registers["ADVANCE"], "MOD_LIMIT": registers["MOD_LIMIT"],
               "IREF": 0, "CTRL": control}
    initial.update({name: registers[name] for name in
                    ("KP_D", "KI_D", "KP_Q", "KI_Q", "LD", "LQ", "PSI")})
    env.adc.answer = False

    await env.configure(DEADTIME=DEADTIME, MIN_PULSE=MIN_PULSE, TRIG_DELAY=TRIG_DELAY,
                        PERIOD=PERIOD)
    for name in ("KP_D", "KI_D", "KP_Q", "KI_Q", "LD", "LQ", "PSI", "ADVANCE", "MOD_LIMIT"):
        await env.write_reg(name, registers[name])
    initial.update(DEADTIME=DEADTIME, MIN_PULSE=MIN_PULSE, PERIOD=PERIOD)
    env.set_position(0, 0, 1)
    loop = ClosedLoop(env, initial)
    await env.write_reg("CTRL", control)

    count = 0
    while len(loop.sets) <= LAST_UPDATE:
        await RisingEdge(dut.adc_trig_o)
        if int(dut.state_o.value) != 1:
            loop.error(f"state {int(dut.state_o.value)} in cycle {env.cycle}")
            break
        await loop.answer(env.cycle, scenario_step)
        count += 1
    await env.wait_cycles(200)

    env.check_never_both_on()
    updates = await env.read_reg("COUNT_UPDATES")
    late = await env.read_reg("COUNT_LATE")
    dropped = await env.read_reg("COUNT_DROPPED")
    env.log.info(f"RESULT {count} sample sets, COUNT_UPDATES {updates}, COUNT_LATE {late}, "
                 f"COUNT_DROPPED {dropped}, {env.cycle} cycles, "
                 f"{(loop.motor.angle(env.cycle) - loop.motor.angle(0)) / mm.TURN:.1f} turns")
    if updates != count or late or dropped:
        loop.error("update counters differ from the sets sent")

    failures = check_steps(loop, env.log)
    assert not loop.errors, f"{len(loop.errors)} errors, first: {loop.errors[0]}"
    assert not failures, f"limits exceeded: {', '.join(failures)}"
