# =============================================================================
# foc_env.py : testbench environment of the tks_foc top
# =============================================================================

"""Typical use in a cocotb test::

    env = FocEnv(dut)
    await env.start()                          # clock, reset, monitors, ADC responder
    await env.write_reg("DUTY_A", 300)
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY"))
    await env.wait_cycles(5000)
    high, low, trig = env.gates.trace(first, last)

Cycles are counted from the first rising edge of the clock (env.cycle). The
reset is released just after a rising edge, and env.reset_cycle is the cycle
that edge starts, which the datasheet calls the first cycle after reset. The
monitors record value changes with their time, so a gate that is cut between
clock edges or while the clock is stopped is seen too, and the per-cycle
views sample each cycle at its middle.
"""

import random
import sys
from bisect import bisect_right
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import (ClockCycles, FallingEdge, Lock, RisingEdge, SimTimeoutError, Timer,
                             with_timeout)
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.foc import cycle_model  # noqa: E402

PERIOD_PS = 3000
HALF_PS = PERIOD_PS // 2
NUM_LEGS = 3

__all__ = [
    "FocEnv", "SampleSet", "TestbenchError", "REGISTERS", "FIELDS", "MODE", "SAFE_STATE",
    "RUN_STATE", "CAUSES", "EVENTS", "BLOCK_ID", "CLEAR_KEY", "SOFTWARE_TRIP_KEY",
    "PERIOD_PS", "NUM_LEGS", "field_value", "field_get", "ctrl", "register_name",
]


def now_ps():
    """Simulation time in ps, the time unit of every build."""
    return int(get_sim_time("step"))


class TestbenchError(AssertionError):
    """A check or a scheduling request of the environment failed."""


# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

# name: (offset, type, flags, reset value at ADC_W 12), after the FOC Register Map
REGISTERS = {
    "ID":             (0x000, "RO",   "",   0x464F_4301),
    "HWCFG":          (0x004, "RO",   "",   12),
    "CTRL":           (0x008, "RW",   "",   0),
    "LOCK":           (0x00C, "RW1S", "",   0),
    "STATUS":         (0x010, "RO",   "",   None),
    "TRIP":           (0x014, "RO",   "",   0),
    "TRIP_CLEAR":     (0x018, "WO",   "",   0),
    "EVENTS":         (0x01C, "W1C",  "",   0),
    "PERIOD":         (0x020, "RW",   "L",  16650),
    "DEADTIME":       (0x024, "RW",   "LS", 100),
    "MIN_PULSE":      (0x028, "RW",   "LS", 200),
    "TRIG_DELAY":     (0x02C, "RW",   "",   0),
    "SAMPLE_TIMEOUT": (0x030, "RW",   "LS", 1000),
    "TRIP_FILTER":    (0x034, "RW",   "LS", 4),
    "OFFSET_A":       (0x040, "RW",   "",   0),
    "OFFSET_B":       (0x044, "RW",   "",   0),
    "OFFSET_C":       (0x048, "RW",   "",   0),
    "OC_LIMIT":       (0x050, "RW",   "LS", 0xFFFF),
    "SUM_LIMIT":      (0x054, "RW",   "LS", 0xFFFF),
    "VDC_MIN":        (0x058, "RW",   "LS", 0),
    "VDC_MAX":        (0x05C, "RW",   "LS", 0xFFFF),
    "KP_D":           (0x060, "RW",   "",   0),
    "KI_D":           (0x064, "RW",   "",   0),
    "KP_Q":           (0x068, "RW",   "",   0),
    "KI_Q":           (0x06C, "RW",   "",   0),
    "IREF":           (0x070, "RW",   "",   0),
    "VREF":           (0x074, "RW",   "",   0),
    "DUTY_A":         (0x078, "RW",   "",   0),
    "DUTY_B":         (0x07C, "RW",   "",   0),
    "DUTY_C":         (0x080, "RW",   "",   0),
    "LD":             (0x084, "RW",   "",   0),
    "LQ":             (0x088, "RW",   "",   0),
    "PSI":            (0x08C, "RW",   "",   0),
    "ADVANCE":        (0x090, "RW",   "",   0x1800),
    "MOD_LIMIT":      (0x094, "RW",   "",   37837),
    "ID_MEAS":        (0x0A0, "RO",   "",   0),
    "IQ_MEAS":        (0x0A4, "RO",   "",   0),
    "VD_CMD":         (0x0A8, "RO",   "",   0),
    "VQ_CMD":         (0x0AC, "RO",   "",   0),
    "VDC":            (0x0B0, "RO",   "",   0),
    "THETA":          (0x0B4, "RO",   "",   0),
    "CMP_A":          (0x0B8, "RO",   "",   0),
    "CMP_B":          (0x0BC, "RO",   "",   0),
    "CMP_C":          (0x0C0, "RO",   "",   0),
    "CMP_PERIOD":     (0x0C4, "RO",   "",   None),
    "CMP_TRIG_DELAY": (0x0C8, "RO",   "",   0),
    "COUNT_UPDATES":  (0x0D0, "WC",   "",   0),
    "COUNT_LATE":     (0x0D4, "WC",   "",   0),
    "COUNT_DROPPED":  (0x0D8, "WC",   "",   0),
}

# register: {field: (lsb, width)}
FIELDS = {
    "HWCFG":          {"ADC_W": (0, 5)},
    "CTRL":           {"ENABLE": (0, 1), "MODE": (1, 2), "DOUBLE": (3, 1), "THREE_PHASE": (4, 1),
                       "DECOUPLE": (5, 1), "SAFE_STATE": (6, 2), "IE_TRIP": (8, 1),
                       "IE_EVENTS": (9, 4)},
    "LOCK":           {"LOCK": (0, 1)},
    "STATUS":         {"STATE": (0, 2), "MODE": (2, 2), "BUSY": (4, 1), "TRIP_N": (5, 1),
                       "ACTIVE": (6, 1), "PENDING": (7, 1)},
    "TRIP":           {"CAUSES": (0, 8), "FIRST": (8, 3)},
    "EVENTS":         {"STRAY": (0, 1), "OVERRUN": (1, 1), "LATE": (2, 1), "UPDATE": (3, 1)},
    "PERIOD":         {"PERIOD": (0, 16)},
    "DEADTIME":       {"DEADTIME": (0, 12)},
    "MIN_PULSE":      {"MIN_PULSE": (0, 12)},
    "IREF":           {"ID_REF": (0, 16), "IQ_REF": (16, 16)},
    "VREF":           {"VD_REF": (0, 16), "VQ_REF": (16, 16)},
    "CMP_PERIOD":     {"PERIOD": (0, 16), "DOUBLE": (16, 1)},
    "CMP_TRIG_DELAY": {"TRIG_DELAY": (0, 16)},
}

MODE = {"CURRENT": 0, "VOLTAGE": 1, "DUTY": 2}
SAFE_STATE = {"OFF": 0, "ASC_LOW": 1, "ASC_HIGH": 2}
RUN_STATE = {"STOPPED": 0, "RUNNING": 1, "TRIPPED": 2}
CAUSES = {"HARDWARE": 0, "OVERCURRENT": 1, "PHASE_SUM": 2, "VDC_HIGH": 3, "VDC_LOW": 4,
          "SAMPLE_TIMEOUT": 5, "POSITION": 6, "SOFTWARE": 7}
EVENTS = {"STRAY": 0, "OVERRUN": 1, "LATE": 2, "UPDATE": 3}

BLOCK_ID = 0x464F_4301
CLEAR_KEY = 0x5AFE_C1EA
SOFTWARE_TRIP_KEY = 0xA5A5_0FF0

_NAMED = {"MODE": MODE, "SAFE_STATE": SAFE_STATE, "STATE": RUN_STATE}


_BY_OFFSET = {offset: name for name, (offset, _, _, _) in REGISTERS.items()}


def register_name(register):
    return register if isinstance(register, str) else _BY_OFFSET.get(register, register)


def field_value(register, **fields):
    """Register value with the named fields set; enum fields also take their names."""
    value = 0
    for name, item in fields.items():
        lsb, width = FIELDS[register][name]
        if isinstance(item, str):
            item = _NAMED[name][item]
        value |= (int(item) & ((1 << width) - 1)) << lsb
    return value


def field_get(register, value, name):
    lsb, width = FIELDS[register][name]
    return (value >> lsb) & ((1 << width) - 1)


def ctrl(**fields):
    """CTRL value, for example ctrl(ENABLE=1, MODE="DUTY", SAFE_STATE="ASC_LOW")."""
    return field_value("CTRL", **fields)


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------

@dataclass
class SampleSet:
    """One ADC sample set. Position fields left at None keep the port levels."""

    ia: int = 0
    ib: int = 0
    ic: int = 0
    vdc: int = None
    theta: int = None
    omega: int = None
    pos_valid: int = None


@dataclass
class DrivenSet:
    cycle: int
    sample: SampleSet
    kind: str
    trigger: int = None
    pos_valid: int = 1


@dataclass
class ApbAccess:
    register: object
    write: bool
    data: int
    error: bool
    cycle: int
    strb: int = 0xF


# -----------------------------------------------------------------------------
# Signal recorder
# -----------------------------------------------------------------------------

class Recorder:
    """Value changes of one output with their simulation time in ps."""

    def __init__(self, env, signal):
        self.env = env
        self.signal = signal
        self.times = []
        self.values = []
        self._task = None

    def start(self):
        self.times.append(now_ps())
        self.values.append(self._read())
        self._task = cocotb.start_soon(self._run())

    def _read(self):
        value = self.signal.value
        return int(value) if value.is_resolvable else -1

    async def _run(self):
        while True:
            await self.signal.value_change
            now = now_ps()
            value = self._read()
            if self.times and self.times[-1] == now:
                self.values[-1] = value
            else:
                self.times.append(now)
                self.values.append(value)

    def at_time(self, time_ps):
        index = bisect_right(self.times, time_ps) - 1
        return self.values[index] if index >= 0 else -1

    def trace(self, first, last):
        """Per-cycle values of cycles first to last, sampled at the middle of each."""
        return np.array([self.at_time(self.env.sample_time(cycle))
                         for cycle in range(first, last + 1)], dtype=np.int64)

    def changes(self, start_ps=0, end_ps=None):
        """(time, value) pairs from start_ps, with the value held at start_ps first."""
        first = max(bisect_right(self.times, start_ps) - 1, 0)
        result = []
        for time, value in zip(self.times[first:], self.values[first:]):
            if end_ps is not None and time > end_ps:
                break
            result.append((max(time, start_ps), value))
        return result


class GateMonitor:
    """The six gate outputs and adc_trig_o, recorded on change."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.high = Recorder(env, dut.pwm_high_o)
        self.low = Recorder(env, dut.pwm_low_o)
        self.trig = Recorder(env, dut.adc_trig_o)

    def start(self):
        for recorder in (self.high, self.low, self.trig):
            recorder.start()

    def trace(self, first, last):
        """Arrays (high, low, trig) of cycles first to last; gate bits are leg a at bit 0."""
        return (self.high.trace(first, last), self.low.trace(first, last),
                self.trig.trace(first, last))

    def trigger_cycles(self, first=0, last=None):
        """Cycles in which adc_trig_o is high."""
        result = []
        for index, (time, value) in enumerate(zip(self.trig.times, self.trig.values)):
            if value != 1:
                continue
            end = self.trig.times[index + 1] if index + 1 < len(self.trig.times) else None
            start_cycle = self.env.cycle_of(time)
            end_cycle = self.env.cycle_of(end - 1) if end is not None else self.env.cycle
            for cycle in range(start_cycle, end_cycle + 1):
                if cycle >= first and (last is None or cycle <= last):
                    result.append(cycle)
        return result

    def on_intervals(self, side, leg, start_ps=0, end_ps=None):
        """(on_ps, off_ps) of one gate; off_ps is None while it is still on."""
        recorder = self.high if side == "high" else self.low
        result = []
        on_at = None
        for time, value in recorder.changes(start_ps, end_ps):
            bit = (value >> leg) & 1 if value >= 0 else 1
            if bit and on_at is None:
                on_at = time
            elif not bit and on_at is not None:
                result.append((on_at, time))
                on_at = None
        if on_at is not None:
            result.append((on_at, None))
        return result

    def any_on(self, start_ps, end_ps=None):
        """True if any gate is on (or unknown) at some time in the window."""
        for recorder in (self.high, self.low):
            if any(value != 0 for _, value in recorder.changes(start_ps, end_ps)):
                return True
        return False

    def both_on(self, start_ps=0, end_ps=None):
        """Times at which both gates of one leg are on."""
        times = sorted(set(time for time, _ in self.high.changes(start_ps, end_ps))
                       | set(time for time, _ in self.low.changes(start_ps, end_ps)))
        return [time for time in times
                if self.high.at_time(time) & self.low.at_time(time) & 0x7]


# -----------------------------------------------------------------------------
# ADC responder
# -----------------------------------------------------------------------------

class AdcResponder:
    """Answers each adc_trig_o pulse with one sample set.

    delay        cycles from the trigger cycle g to the set, or callable(g) -> cycles
    answer       False stops answering
    twice        cycles between the answer and a second set, or None
    values       callable(index, g) -> SampleSet, default self.default
    triggers     cycles of every trigger seen
    sets         DrivenSet of every set driven, answers and others
    """

    def __init__(self, env):
        self.env = env
        self.delay = 20
        self.answer = True
        self.twice = None
        self.values = None
        full = 1 << env.adc_w
        self.default = SampleSet(0, 0, 0, (3 * full) // 4)
        self.triggers = []
        self.sets = []
        self._owner = 0
        self._tasks = []

    def start(self):
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await dut.adc_trig_o.value_change
            if not dut.adc_trig_o.value.is_resolvable or int(dut.adc_trig_o.value) != 1:
                continue
            trigger = self.env.cycle
            index = len(self.triggers)
            self.triggers.append(trigger)
            if not self.answer:
                continue
            delay = self.delay(trigger) if callable(self.delay) else self.delay
            sample = self.values(index, trigger) if self.values else self.default
            self.send(trigger + delay, sample, "answer", trigger)
            if self.twice is not None:
                self.send(trigger + delay + self.twice, sample, "twice", trigger)

    def send(self, cycle, sample=None, kind="manual", trigger=None):
        """Drive one set with adc_valid_i high in the given cycle; returns the task."""
        if cycle < self.env.cycle or (cycle == self.env.cycle and not self.env.at_edge()):
            raise TestbenchError(f"sample set for cycle {cycle} scheduled in cycle {self.env.cycle}")
        task = cocotb.start_soon(self._drive(cycle, sample or self.default, kind, trigger))
        self._tasks.append(task)
        return task

    def stray(self, cycle, sample=None):
        return self.send(cycle, sample, "stray")

    def cancel(self):
        for task in self._tasks:
            if not task.done():
                task.cancel()
        self._tasks = []
        self.env.dut.adc_valid_i.value = 0

    async def _drive(self, cycle, sample, kind, trigger):
        env = self.env
        dut = env.dut
        await env.until(cycle)
        self._owner += 1
        token = self._owner
        mask = (1 << env.adc_w) - 1
        dut.adc_ia_i.value = sample.ia & mask
        dut.adc_ib_i.value = sample.ib & mask
        dut.adc_ic_i.value = sample.ic & mask
        dut.adc_vdc_i.value = (self.default.vdc if sample.vdc is None else sample.vdc) & mask
        if sample.theta is not None or sample.omega is not None or sample.pos_valid is not None:
            env.set_position(sample.theta, sample.omega, sample.pos_valid)
        dut.adc_valid_i.value = 1
        self.sets.append(DrivenSet(env.cycle, sample, kind, trigger, env.pos_valid))
        await RisingEdge(dut.clk_i)
        if self._owner == token:
            dut.adc_valid_i.value = 0


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class FocEnv:
    """Clock, reset, APB master, ADC responder, position and trip drivers around tks_foc.

    Attributes for tests:

    cycle           current cycle, counted from the first clock edge
    reset_cycle     first cycle after the latest reset
    adc_w           ADC_W of the build, from the port width
    gates           GateMonitor (pwm_high_o, pwm_low_o, adc_trig_o)
    state           Recorder of state_o
    irq             Recorder of irq_o
    adc             AdcResponder
    accesses        ApbAccess of every APB access made through the environment
    rng             random.Random of the seed
    """

    def __init__(self, dut, seed=1, log=None):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = log or dut._log
        self.adc_w = len(dut.adc_ia_i)
        self.reset_cycle = None
        self.accesses = []
        self.trip_edges = []
        self.pos_valid = 1
        self._segments = []
        self._stopped_at = None
        self._clock = Clock(dut.clk_i, PERIOD_PS, unit="ps")
        self._apb_lock = Lock()
        self.gates = GateMonitor(self)
        self.state = Recorder(self, dut.state_o)
        self.irq = Recorder(self, dut.irq_o)
        self.adc = AdcResponder(self)
        self.apb = None

    # -------------------------------------------------------------------------
    # Clock and cycles

    def cycle_of(self, time_ps):
        """Cycle that contains the given time; a stopped clock extends its cycle."""
        index = bisect_right([start for start, _, _ in self._segments], time_ps) - 1
        if index < 0:
            return -1
        start, first, stop = self._segments[index]
        if stop is not None and time_ps >= stop:
            time_ps = stop
        return first + (time_ps - start) // PERIOD_PS

    @property
    def cycle(self):
        return self.cycle_of(now_ps())

    @property
    def since_reset(self):
        return self.cycle - self.reset_cycle

    def at_edge(self):
        start = self._segments[-1][0]
        return (now_ps() - start) % PERIOD_PS == 0

    def sample_time(self, cycle):
        """Time of the middle of a cycle."""
        for start, first, _ in reversed(self._segments):
            if cycle >= first:
                return start + (cycle - first) * PERIOD_PS + HALF_PS
        raise TestbenchError(f"cycle {cycle} before the clock started")

    def edge_time(self, cycle):
        """Time of the rising edge that starts a cycle."""
        return self.sample_time(cycle) - HALF_PS

    def _start_clock(self):
        self._clock.start(start_high=True)
        self._segments.append((now_ps(), self.cycle + 1 if self._segments else 0, None))
        self._stopped_at = None

    async def stop_clock(self):
        """Stop the clock low at the falling edge of the current cycle."""
        await FallingEdge(self.dut.clk_i)
        self._clock.stop()
        self.dut.clk_i.value = 0
        start, first, _ = self._segments[-1]
        self._stopped_at = now_ps()
        self._segments[-1] = (start, first, self._stopped_at)

    async def restart_clock(self):
        """Start the clock again with a rising edge that begins the next cycle."""
        self._start_clock()
        await Timer(1, unit="ps")

    async def until(self, cycle):
        """Resume just after the rising edge that starts the given cycle."""
        count = cycle - self.cycle
        if count > 0:
            await ClockCycles(self.dut.clk_i, count)
        elif count < 0 or not self.at_edge():
            raise TestbenchError(f"until({cycle}) called in cycle {self.cycle}")

    async def until_falling(self, cycle):
        """Resume at the falling edge in the middle of the given cycle."""
        if self.cycle < cycle:
            await self.until(cycle)
        if self.cycle != cycle or now_ps() >= self.sample_time(cycle):
            raise TestbenchError(f"until_falling({cycle}) called in cycle {self.cycle}")
        await FallingEdge(self.dut.clk_i)

    async def wait_cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    # -------------------------------------------------------------------------
    # Start and reset

    def _idle_inputs(self):
        dut = self.dut
        dut.adc_valid_i.value = 0
        dut.adc_ia_i.value = 0
        dut.adc_ib_i.value = 0
        dut.adc_ic_i.value = 0
        dut.adc_vdc_i.value = self.adc.default.vdc
        dut.pos_theta_i.value = 0
        dut.pos_omega_i.value = 0
        dut.pos_valid_i.value = 1
        dut.trip_ni.value = 1

    async def start(self, reset_cycles=4):
        """Start the clock, the monitors and the ADC responder, then reset."""
        dut = self.dut

        # A falling edge on rst_ni, so that the asynchronous resets act even
        # where the random initial value of rst_ni was already low
        dut.rst_ni.value = 1
        await Timer(1, unit="ps")
        dut.rst_ni.value = 0
        self._idle_inputs()
        bus = ApbBus(
            dut, None,
            signals={"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i",
                     "pwdata": "pwdata_i", "pready": "pready_o", "prdata": "prdata_o"},
            optional_signals={"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i"},
        )
        # PSLVERR is left out of the bus so that the master never raises in its
        # own task, and the helpers read it in the cycle the access completes.
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=4000)
        self.apb.disable_logging()
        self.apb.log.setLevel("WARNING")

        # Reset is low for a while before the first edge, so that no
        # assertion samples the random state of the flops before reset.
        dut.clk_i.value = 0
        await Timer(PERIOD_PS // 2, unit="ps")
        self._start_clock()
        await Timer(1, unit="ps")
        self.gates.start()
        self.state.start()
        self.irq.start()
        self.adc.start()
        await self.reset(reset_cycles)

    def assert_reset(self):
        """Pull rst_ni low now, at any time within a cycle."""
        self.dut.rst_ni.value = 0
        self.adc.cancel()

    async def release_reset(self):
        """Release rst_ni just after the next rising edge; that cycle is the first after reset."""
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.reset_cycle = self.cycle

    async def reset(self, cycles=4, offset_ps=None):
        """Reset for a number of clock edges, asserted now or offset_ps into the next cycle."""
        if offset_ps is not None:
            await RisingEdge(self.dut.clk_i)
            await Timer(offset_ps, unit="ps")
        self.assert_reset()
        if cycles > 1:
            await ClockCycles(self.dut.clk_i, cycles - 1)
        await self.release_reset()

    # -------------------------------------------------------------------------
    # APB

    @staticmethod
    def address(register):
        return REGISTERS[register][0] if isinstance(register, str) else register

    async def _access(self, register, write, data, strb):
        dut = self.dut
        if write:
            await self.apb.write(self.address(register), data & 0xFFFF_FFFF, strb=strb)
        else:
            data = await self.apb.read(self.address(register))
            data = int.from_bytes(data, "little") if isinstance(data, (bytes, bytearray)) else int(data)
        # The master returns at the falling edge of the access phase.
        error = bool(dut.pslverr_o.value)
        access = ApbAccess(register_name(register), write, data, error, self.cycle,
                           strb if write else 0xF)
        self.accesses.append(access)
        return access

    async def write(self, register, value, strb=0xF):
        """APB write by name or offset; returns PSLVERR."""
        async with self._apb_lock:
            access = await self._access(register, True, value, strb)
        return access.error

    async def read(self, register):
        """APB read by name or offset; returns (data, PSLVERR)."""
        async with self._apb_lock:
            access = await self._access(register, False, 0, -1)
        return access.data, access.error

    async def write_reg(self, register, value, strb=0xF):
        """APB write that must complete without PSLVERR."""
        if await self.write(register, value, strb):
            raise TestbenchError(f"write of {value:#x} to {register} refused in cycle {self.cycle}")

    async def read_reg(self, register):
        """APB read that must complete without PSLVERR; returns the data."""
        data, error = await self.read(register)
        if error:
            raise TestbenchError(f"read of {register} refused in cycle {self.cycle}")
        return data

    async def write_at(self, register, value, cycle, strb=0xF):
        """APB write whose access phase is the given cycle; returns the ApbAccess."""
        async with self._apb_lock:
            if self.cycle > cycle - 2:
                raise TestbenchError(f"write for cycle {cycle} asked in cycle {self.cycle}")
            await self.until_falling(cycle - 2)
            access = await self._access(register, True, value, strb)
        if access.cycle != cycle:
            raise TestbenchError(f"write meant for cycle {cycle} completed in {access.cycle}")
        return access

    async def read_at(self, register, cycle):
        """APB read whose access phase is the given cycle; returns the ApbAccess."""
        async with self._apb_lock:
            if self.cycle > cycle - 2:
                raise TestbenchError(f"read for cycle {cycle} asked in cycle {self.cycle}")
            await self.until_falling(cycle - 2)
            access = await self._access(register, False, 0, -1)
        if access.cycle != cycle:
            raise TestbenchError(f"read meant for cycle {cycle} completed in {access.cycle}")
        return access

    async def configure(self, **registers):
        """Write registers by name in the order given, each without PSLVERR."""
        for name, value in registers.items():
            await self.write_reg(name, value)

    async def run_duty(self, duty=(0, 0, 0), double=False, safe_state="OFF", **registers):
        """Write the given registers, DUTY_A to DUTY_C and then CTRL with ENABLE in
        DUTY mode; returns the cycle in which the CTRL write completed."""
        await self.configure(**registers)
        for name, value in zip(("DUTY_A", "DUTY_B", "DUTY_C"), duty):
            await self.write_reg(name, value)
        await self.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=int(double),
                                          SAFE_STATE=safe_state))
        return self.accesses[-1].cycle

    async def trip_cause(self):
        """TRIP split into (causes, first)."""
        value = await self.read_reg("TRIP")
        return field_get("TRIP", value, "CAUSES"), field_get("TRIP", value, "FIRST")

    async def clear_trip(self):
        """Write the clear key; returns PSLVERR."""
        return await self.write("TRIP_CLEAR", CLEAR_KEY)

    # -------------------------------------------------------------------------
    # Position and trip inputs

    def set_position(self, theta=None, omega=None, valid=None):
        dut = self.dut
        if theta is not None:
            dut.pos_theta_i.value = theta & 0xFFFF
        if omega is not None:
            dut.pos_omega_i.value = omega & 0xFFFF
        if valid is not None:
            dut.pos_valid_i.value = int(valid)
            self.pos_valid = int(valid)

    async def position_at(self, cycle, theta=None, omega=None, valid=None):
        await self.until(cycle)
        self.set_position(theta, omega, valid)

    def trip_low(self):
        """Pull trip_ni low now; trip_edges keeps [fall, rise] in ps."""
        if not self.trip_edges or self.trip_edges[-1][1] is not None:
            self.trip_edges.append([now_ps(), None])
        self.dut.trip_ni.value = 0

    def trip_high(self):
        if self.trip_edges and self.trip_edges[-1][1] is None:
            self.trip_edges[-1][1] = now_ps()
        self.dut.trip_ni.value = 1

    def trip_pulse(self, cycles, at_cycle=None, offset_ps=0, length_ps=None):
        """trip_ni low for a number of cycles (or length_ps), from offset_ps after the
        rising edge of at_cycle (default the next cycle); returns the task, whose
        result is the time trip_ni fell."""
        return cocotb.start_soon(self._trip_pulse(cycles, at_cycle, offset_ps, length_ps))

    async def _trip_pulse(self, cycles, at_cycle, offset_ps, length_ps):
        cycle = self.cycle + 1 if at_cycle is None else at_cycle
        await self.until(cycle)
        if offset_ps:
            await Timer(offset_ps, unit="ps")
        self.trip_low()
        fall = now_ps()
        await Timer(length_ps if length_ps is not None else cycles * PERIOD_PS, unit="ps")
        self.trip_high()
        return fall

    # -------------------------------------------------------------------------
    # Checks

    def check_never_both_on(self, start_ps=0, end_ps=None):
        times = self.gates.both_on(start_ps, end_ps)
        if times:
            raise TestbenchError(f"both gates of a leg on at {times[0]} ps "
                                 f"(cycle {self.cycle_of(times[0])})")

    def compare_gates(self, expected_high, expected_low, first, last, expected_trig=None,
                      label="", slack=None):
        """Compare the recorded gates (and triggers) of cycles first to last with
        per-cycle expectations; raises on the first mismatch with some context.
        In cycles where slack is set every gate may also be off."""
        high, low, trig = self.gates.trace(first, last)
        expected_high = np.asarray(expected_high[:last - first + 1])
        expected_low = np.asarray(expected_low[:last - first + 1])
        differ = (high != expected_high) | (low != expected_low)
        if slack is not None:
            slack = np.asarray(slack[:last - first + 1]).astype(bool)
            differ &= ~(slack & (high == 0) & (low == 0))
        bad = np.nonzero(differ)[0]
        if expected_trig is not None:
            expected_trig = np.asarray(expected_trig[:last - first + 1])
            bad = np.union1d(bad, np.nonzero(trig != expected_trig)[0])
        if len(bad):
            index = int(bad[0])
            window = slice(max(index - 3, 0), index + 4)
            rows = [f"{first + k}: high {high[k]:03b}/{expected_high[k]:03b} "
                    f"low {low[k]:03b}/{expected_low[k]:03b}"
                    + (f" trig {trig[k]}/{expected_trig[k]}" if expected_trig is not None else "")
                    for k in range(window.start, min(window.stop, len(high)))]
            raise TestbenchError(f"{label} {len(bad)} cycles differ from the model, first in "
                                 f"cycle {first + index} (observed/expected):\n  "
                                 + "\n  ".join(rows))


# -----------------------------------------------------------------------------
# Cycle model of a run
# -----------------------------------------------------------------------------

def build_model(env, latency=cycle_model.LATENCY_MAX, values=None, registers=None):
    """CycleModel fed with every write, sample set and trip_ni pulse since the
    latest reset, in cycles counted from it. values maps a set's arrival cycle
    (from the reset) to its compare values outside DUTY mode."""
    base = env.reset_cycle
    model = cycle_model.CycleModel(adc_w=env.adc_w, latency=latency, registers=registers)
    for access in env.accesses:
        if access.write and access.cycle >= base and access.strb == 0xF:
            model.write(access.cycle - base, access.register, access.data)
    for driven in env.adc.sets:
        if driven.cycle >= base:
            sample = driven.sample
            vdc = env.adc.default.vdc if sample.vdc is None else sample.vdc
            model.sample(driven.cycle - base, cycle_model.Sample(
                sample.ia, sample.ib, sample.ic, vdc, driven.pos_valid))
    end = env.cycle
    for fall, rise in env.trip_edges:
        fall_cycle = env.cycle_of(fall)
        rise_cycle = env.cycle_of(rise) if rise is not None else end + 1
        if rise_cycle < base:
            continue
        seen = fall <= env.sample_time(fall_cycle)
        model.trip_input(max(fall_cycle, base) - base, rise_cycle - base, seen)
    if values:
        model.values.update(values)
    return model


COMPARE_READS = ("CMP_A", "CMP_B", "CMP_C", "CMP_PERIOD", "CMP_TRIG_DELAY")


def check_model(env, result, first=0, last=None, trig=True, state=True, accesses=True,
                label=""):
    """Compare gates, adc_trig_o, state_o, PSLVERR of writes, and reads of TRIP
    and of the active set and carrier, of cycles first to last (from the
    latest reset) with a model result."""
    base = env.reset_cycle
    last = len(result.high) - 1 if last is None else min(last, len(result.high) - 1)
    env.compare_gates(result.high[first:], result.low[first:], base + first, base + last,
                      result.trig[first:] if trig else None, label, result.slack[first:])
    errors = []
    if state:
        observed = env.state.trace(base + first, base + last)
        bad = np.nonzero(observed != result.state[first:last + 1])[0]
        if len(bad):
            cycle = first + int(bad[0])
            errors.append(f"state_o {observed[bad[0]]} in cycle {cycle}, model "
                          f"{result.state[cycle]}")
    if accesses:
        for access in env.accesses:
            cycle = access.cycle - base
            if not first <= cycle <= last:
                continue
            if access.write and access.strb == 0xF:
                expected = result.write_errors.get((cycle, access.register))
                if expected is not None and expected != access.error:
                    errors.append(f"write of {access.data:#x} to {access.register} in cycle "
                                  f"{cycle}: PSLVERR {int(access.error)}, model {int(expected)}")
            elif not access.write and access.register == "TRIP":
                causes, first_cause = result.trip[cycle]
                expected = causes | ((first_cause << 8) if causes else 0)
                observed = access.data if causes else access.data & 0xFF
                if access.error or observed != expected:
                    errors.append(f"TRIP read {access.data:#x} in cycle {cycle}, model "
                                  f"{expected:#x}")
            elif not access.write and access.register in COMPARE_READS:
                expected = result.register(access.register, cycle)
                if expected is not None and (access.error or access.data != expected):
                    errors.append(f"{access.register} read {access.data:#x} in cycle {cycle}, "
                                  f"model {expected:#x}")
    if errors:
        raise TestbenchError(f"{label} " + "\n".join(errors[:10]))


# -----------------------------------------------------------------------------
# Test helpers
# -----------------------------------------------------------------------------

DUTY_NAMES = ("DUTY_A", "DUTY_B", "DUTY_C")


async def setup_duty(env, period=256, deadtime=10, min_pulse=20, duty=(64, 128, 192),
                     double=False, trig_delay=0, safe_state="OFF", enable=True, three_phase=0,
                     **registers):
    """Program a stopped block for DUTY mode and enable it; returns the cycle of
    the CTRL write. Stopped-only registers are written first."""
    await env.write_reg("MIN_PULSE", min_pulse)
    await env.write_reg("DEADTIME", deadtime)
    await env.write_reg("PERIOD", period)
    await env.write_reg("TRIG_DELAY", trig_delay)
    await env.configure(**registers)
    for name, value in zip(DUTY_NAMES, duty):
        await env.write_reg(name, value)
    await env.write_reg("CTRL", ctrl(ENABLE=int(enable), MODE="DUTY", DOUBLE=int(double),
                                     SAFE_STATE=safe_state, THREE_PHASE=three_phase))
    return env.accesses[-1].cycle


async def write_duty(env, values):
    for name, value in zip(DUTY_NAMES, values):
        await env.write_reg(name, value)


async def wait_trigger(env, limit=140000):
    """Resume in the cycle in which adc_trig_o rises, after the ADC responder
    has taken the trigger; returns that cycle. Fails after limit cycles."""
    try:
        await with_timeout(env.dut.adc_trig_o.rising_edge, limit * PERIOD_PS, "ps")
    except SimTimeoutError:
        raise TestbenchError(f"no adc_trig_o pulse within {limit} cycles") from None
    # The responder reads its options in the same time step, so they are
    # changed only once it has run.
    await Timer(1, unit="ps")
    return env.cycle


def stretches(bits):
    """(start, length) of every run of ones in a 0/1 sequence."""
    result = []
    start = None
    for index, bit in enumerate(bits):
        if bit and start is None:
            start = index
        elif not bit and start is not None:
            result.append((start, index - start))
            start = None
    if start is not None:
        result.append((start, len(bits) - start))
    return result


async def settle(env):
    """Move to the middle of the current cycle so that it has been recorded."""
    await FallingEdge(env.dut.clk_i)


async def check_run(env, label="", first=0, values=None, latency=cycle_model.LATENCY_MAX,
                    **options):
    """Run the cycle model over everything since the reset and compare it;
    returns the model result."""
    await settle(env)
    model = build_model(env, latency=latency, values=values)
    result = model.run(env.cycle - env.reset_cycle)
    check_model(env, result, first=first, last=env.cycle - env.reset_cycle - 1, label=label,
                **options)
    return result
