# =============================================================================
# ls_env.py : testbench environment of the tks_lockstep top
# =============================================================================

"""Typical use in a cocotb test::

    env = LockstepEnv(dut, program, seed=0x1234)
    await env.start()                       # clock, reset, windows
    env.flip(core=LEAD, group=GROUP_DATA, bit=40, cycle=300)
    result = await env.run()                # until both cores halt and the bus is quiet
    env.check_oracle(result)

The environment drives every input of the top in one coroutine, one pass per
clock cycle. Everything it drives is a function of its own state (no path from
a DUT output to a DUT input within a cycle), and it samples the DUT at the
falling edge, after the combinational paths of the checker have settled.
"""

import json
import os
import random
import sys
from collections import Counter, deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.lockstep import core as cm  # noqa: E402
from model.lockstep import progen  # noqa: E402
from model.lockstep.core import (GROUP_AUX, GROUP_DATA, GROUP_FETCH, GROUP_NAMES,  # noqa: E402
                                 GROUP_RETIRE, CoreIn, CoreModel, Executor, Timing)

PERIOD_PS = 3000
LEAD = 0
TRAIL = 1
CORE_NAMES = ("lead", "trail")

__all__ = [
    "LockstepEnv", "BusConfig", "Flip", "RunResult", "Segment", "TestbenchError", "REG", "FATAL", "STEP",
    "LEAD", "TRAIL", "GROUP_FETCH", "GROUP_DATA", "GROUP_RETIRE", "GROUP_AUX", "GROUP_NAMES",
    "build_params", "state_reset_for", "PERIOD_PS",
]

# -----------------------------------------------------------------------------
# Register map and codes
# -----------------------------------------------------------------------------

REG = {
    "ID": 0x000, "HWCFG0": 0x004, "HWCFG1": 0x008, "HWCFG2": 0x00C, "CTRL": 0x010,
    "LOCK": 0x014, "STATUS": 0x018, "CAUSE": 0x01C, "RETRY": 0x020, "BUS_TIMEOUT": 0x024,
    "SELFTEST": 0x028, "INJECT": 0x02C, "CHECKPOINT_PC": 0x030, "MISMATCH_PC": 0x034,
    "MISMATCH_GROUP": 0x038, "BUS_ERR_ADDR": 0x03C, "COUNT_ROLLBACK": 0x040,
    "COUNT_MISMATCH": 0x044, "COUNT_CORRECTED": 0x048, "COUNT_INSTR": 0x04C,
    "MEM_BASE": 0x100, "MEM_MASK": 0x104,
}
MEM_WINDOW_STRIDE = 0x008
BLOCK_ID = 0x544B4C53

FATAL = {"NONE": 0, "COMPARE": 1, "SELFTEST": 2, "QUEUE": 3, "DEVICE_READ": 4,
         "CHECKPOINT": 5, "PERMANENT": 6, "TIMEOUT": 7, "MISMATCH": 8}
STEP = {"START": 0, "RUN": 1, "FLUSH": 2, "DRAIN": 3, "RESTORE": 4, "RESTART": 5, "FATAL": 6}

class TestbenchError(AssertionError):
    """A check of the environment failed (protocol, watchdog, model, oracle)."""


def state_reset_for(nstate):
    """STATE_RESET values that the test builds are made with, entry by entry."""
    return progen.build_state_reset(nstate)


def build_params():
    """Parameters of the build under test as the pytest entry passed them (may be empty)."""
    text = os.environ.get("TKS_LS_PARAMS")
    return json.loads(text) if text else {}


def width(handle):
    return len(handle)


# -----------------------------------------------------------------------------
# Configuration records
# -----------------------------------------------------------------------------

@dataclass
class BusConfig:
    """System side of one bus.

    ready_chance    chance that ready is high in a cycle
    delay           (low, high) cycles from acceptance to the response, at least 1
    slow            address to a fixed response delay, overriding delay
    error           predicate(addr, write) that forces an error response
    """

    ready_chance: float = 0.75
    delay: tuple = (1, 4)
    slow: dict = field(default_factory=dict)
    error: object = None


@dataclass
class Flip:
    """A fault at a core output, applied by the testbench at the core side.

    core        LEAD or TRAIL
    group       GROUP_FETCH, GROUP_DATA, GROUP_RETIRE or GROUP_AUX
    bit         payload bit as INJECT numbers it, or the payload width for the valid bit
    cycle       first cycle at which the flip may apply
    permanent   applies to every later beat (stuck-at-inverted), not once
    anytime     applies at the given cycle whether or not the group is valid
    when        optional predicate(env, out) that must also hold, out being the core's
                outputs of the cycle
    until       last cycle of a permanent flip, None for no end

    A one-shot flip of a fetch or data payload bit lasts the whole request, from
    its first valid cycle until it is taken, as INJECT does, so the request
    still meets the bus protocol. It waits for the next request to start. A
    retire flip lasts one beat and an aux flip one cycle. applied lists the
    cycles it was applied in.
    """

    core: int
    group: int
    bit: int
    cycle: int = 0
    permanent: bool = False
    anytime: bool = False
    when: object = None
    until: int = None
    applied: list = field(default_factory=list)
    holding: bool = False
    done: bool = False


@dataclass
class Segment:
    """Data requests, system presentations and trail access beats since a restart."""

    start: int = 0
    requests: list = field(default_factory=list)
    presented: list = field(default_factory=list)
    access_beats: list = field(default_factory=list)


@dataclass
class RunResult:
    """What one run produced, for the oracle and for the tests.

    outcome is left to the test that judges the run (for example "recovered").
    """

    events: list
    event_cycles: list
    states: list
    cycles: int
    fatal: bool
    halted: bool
    rollbacks: int
    steps: list
    stats: Counter
    outcome: str = ""


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class LockstepEnv:
    """Clock, reset, two core models, system buses, APB and checks around tks_lockstep.

    Construction does not touch the DUT. Arguments:

    program         isa.Program to run (progen.random_program, progen.load_case)
    seed            seed of the bus randomness (ready, delays)
    timing_seed     seed of the core timing (fetch depth, issue bubbles), shared by both
                    cores; None takes seed
    timing          core.Timing to use instead (Timing.fast() for full speed)
    fetch_bus,
    data_bus        BusConfig of the system fetch and data buses
    windows         memory windows as (base, mask) pairs, programmed by start()
    state_reset     STATE_RESET values; default state_reset_for(NSTATE)
    irq_o_line      irq_i line that irq_o is wired to (registered one cycle), or None
    static_irq      irq_i lines held high by the system
    boot_addr       boot_addr_i, default the program entry
    max_cycles      watchdog: a run that takes longer fails

    The widths (NSTATE, IRQ_W, AUX_IN_W, AUX_OUT_W) are taken from the port widths.
    The other parameters are read from HWCFG by start() into self.params.

    Attributes for tests:

    cycle           cycles since the clock started, counted at each falling edge
    models          the two CoreModel instances, [LEAD, TRAIL]
    system          core.System behind both system buses (memory and devices)
    events          system data bus writes and device reads, in acceptance order, as
                    ("write"|"read", addr, be, data)
    event_cycles    cycle of each event
    steps           (cycle, step name) for each recovery step seen at the core ports
    rollbacks       flushes seen after the first restart
    stats           Counter of coverage events (see the names in the code)
    errors          protocol and model failures found so far (also raised at once)
    flips           Flip records scheduled with flip()
    hooks           callables hook(env, core, out) run on each core's outputs before they
                    are driven; a hook returns replacement outputs or None
    segment         Segment of the run since the last restart (device_read_in_flight)
    """

    # The environment that drives the DUT now
    active = None

    def __init__(self, dut, program, seed=1, timing_seed=None, timing=None, fetch_bus=None,
                 data_bus=None,
                 windows=cm.DEFAULT_WINDOWS, state_reset=None, irq_o_line=None, static_irq=0,
                 boot_addr=None, max_cycles=60000, log=None):
        self.dut = dut
        self.program = program
        self.seed = seed
        self.rng = random.Random(seed)
        self.fetch_bus = fetch_bus or BusConfig()
        self.data_bus = data_bus or BusConfig()
        self.windows = list(windows)
        self.irq_o_line = irq_o_line
        self.static_irq = static_irq
        self.boot_addr = program.entry if boot_addr is None else boot_addr
        self.max_cycles = max_cycles
        self.log = log or dut._log

        self.nstate = 1 << width(dut.lead_retire_index_i)
        self.irq_width = width(dut.irq_i)
        self.aux_in_width = width(dut.aux_i)
        self.aux_out_width = width(dut.lead_aux_out_i)
        self.state_reset = list(state_reset) if state_reset else state_reset_for(self.nstate)
        self.params = dict(NSTATE=self.nstate, IRQ_W=self.irq_width, AUX_IN_W=self.aux_in_width,
                           AUX_OUT_W=self.aux_out_width)

        self.timing = timing or Timing.from_seed(seed if timing_seed is None else timing_seed)
        self.models = [CoreModel(self.nstate, self.state_reset, self.timing, self.irq_width,
                                 self.aux_in_width, self.aux_out_width,
                                 noise_seed=seed * 2 + number, name=CORE_NAMES[number])
                       for number in (LEAD, TRAIL)]
        self.system = cm.System(program.image, self.windows)

        self.cycle = 0
        self.in_reset = True
        self.events = []
        self.event_cycles = []
        self.steps = []
        self.step = "RESET"
        self.rollbacks = 0
        self.restarts = 0
        self.fatal_seen = False
        self.stats = Counter()
        self.errors = []
        self.flips = []
        self.hooks = []
        self.apb_busy = 0

        self._cache = {}
        self._bind()
        self._fetch_pending = deque()
        self._data_pending = deque()
        self._last_due = [0, 0]
        self._held = [None, None]
        self._outstanding = [0, 0]
        self._ready = [0, 0]
        self._irq_o = 0
        self._open = [[False, False], [False, False]]
        self._restored = set()
        self._rolling = False
        self.segment = Segment()
        self._beats = [0, 0]
        self._clock = None
        self._loop = None

    # -------------------------------------------------------------------------
    # Signal handles
    # -------------------------------------------------------------------------

    def _bind(self):
        dut = self.dut
        self.core_out_handles = []
        self.core_in_handles = []
        for prefix in CORE_NAMES:
            get = lambda name, prefix=prefix: getattr(dut, f"{prefix}_{name}")  # noqa: E731
            self.core_out_handles.append({
                "fetch_req_valid": get("fetch_req_valid_i"),
                "fetch_req_addr": get("fetch_req_addr_i"),
                "data_req_valid": get("data_req_valid_i"),
                "data_req_addr": get("data_req_addr_i"),
                "data_req_write": get("data_req_write_i"),
                "data_req_be": get("data_req_be_i"),
                "data_req_wdata": get("data_req_wdata_i"),
                "retire_valid": get("retire_valid_i"),
                "retire_we": get("retire_we_i"),
                "retire_index": get("retire_index_i"),
                "retire_data": get("retire_data_i"),
                "retire_last": get("retire_last_i"),
                "retire_next_pc": get("retire_next_pc_i"),
                "retire_access": get("retire_access_i"),
                "aux_out": get("aux_out_i"),
            })
            self.core_in_handles.append({
                "fetch_req_ready": get("fetch_req_ready_o"),
                "fetch_rsp_valid": get("fetch_rsp_valid_o"),
                "fetch_rsp_data": get("fetch_rsp_data_o"),
                "fetch_rsp_error": get("fetch_rsp_error_o"),
                "data_req_ready": get("data_req_ready_o"),
                "data_rsp_valid": get("data_rsp_valid_o"),
                "data_rsp_rdata": get("data_rsp_rdata_o"),
                "data_rsp_error": get("data_rsp_error_o"),
                "irq": get("irq_o"),
                "aux_in": get("aux_in_o"),
                "flush": get("flush_o"),
                "restore_valid": get("restore_valid_o"),
                "restore_index": get("restore_index_o"),
                "restore_data": get("restore_data_o"),
                "restart": get("restart_o"),
                "restart_pc": get("restart_pc_o"),
            })
        self.index_mask = (1 << width(dut.lead_retire_index_i)) - 1
        bus = ApbBus(
            dut, None,
            signals={"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i",
                     "pwdata": "pwdata_i", "pready": "pready_o", "prdata": "prdata_o"},
            optional_signals={"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i",
                              "pslverr": "pslverr_o"},
        )
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=2000)
        self.apb.disable_logging()

    def _drive(self, handle, value):
        key = id(handle)
        if self._cache.get(key) != value:
            handle.value = value
            self._cache[key] = value

    # -------------------------------------------------------------------------
    # Start, reset, configuration
    # -------------------------------------------------------------------------

    async def start(self, program_windows=True, lock=False, ctrl=None, retry=None,
                    bus_timeout=None, reset_cycles=5):
        """Start the clock, reset, program the windows, read HWCFG.

        The windows are written while the checker loads its shadow state, before
        the first data request can arrive. ctrl, retry and bus_timeout are
        written when given, and lock sets LOCK last.
        """
        dut = self.dut
        # One environment drives the DUT at a time
        if LockstepEnv.active is not None and LockstepEnv.active is not self:
            LockstepEnv.active.stop()
        LockstepEnv.active = self
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pprot_i",
                     "pstrb_i"):
            getattr(dut, name).value = 0
        dut.boot_addr_i.value = self.boot_addr
        dut.irq_i.value = 0
        dut.aux_i.value = 0
        dut.clk_i.value = 0
        dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        self._clock = Clock(dut.clk_i, PERIOD_PS, unit="ps")
        self._clock.start(start_high=False)
        self._loop = cocotb.start_soon(self._cycle_loop())
        await self.cycles(reset_cycles)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.in_reset = False
        self.reset_release = self.cycle

        await self.read_hwcfg()
        if program_windows:
            await self.program_windows()
        if ctrl is not None:
            await self.write("CTRL", ctrl)
        if retry is not None:
            await self.write("RETRY", retry)
        if bus_timeout is not None:
            await self.write("BUS_TIMEOUT", bus_timeout)
        if lock:
            await self.write("LOCK", 1)

    def stop(self):
        """Stop the clock and the cycle loop, so that another environment can take over."""
        if self._loop is not None and not self._loop.done():
            self._loop.cancel()
        if self._clock is not None:
            self._clock.stop()
        self._loop = None
        self._clock = None
        if LockstepEnv.active is self:
            LockstepEnv.active = None

    async def reset(self, cycles=4, clear_system=False):
        """Assert rst_ni for some cycles in mid-run and release it synchronously.

        Owed system responses are dropped, as the system is reset with the
        checker. The core models are reset with it. Memory and device state
        are kept unless clear_system is set.
        """
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self._fetch_pending.clear()
        self._data_pending.clear()
        self._held = [None, None]
        self._outstanding = [0, 0]
        if clear_system:
            self.system = cm.System(self.program.image, self.windows)
        await self.cycles(cycles)
        await RisingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        self.fatal_seen = False
        self.reset_release = self.cycle

    async def read_hwcfg(self):
        hw0 = await self.read("HWCFG0")
        hw1 = await self.read("HWCFG1")
        hw2 = await self.read("HWCFG2")
        self.params.update(
            SKEW=hw0 & 0xFF, HW_NSTATE=hw0 >> 8 & 0xFF, QUEUE_DEPTH=hw0 >> 16 & 0xFF,
            MAX_BEATS=hw0 >> 24, MEM_WINDOWS=hw1 & 0xFF, MAX_OUTSTANDING=hw1 >> 8 & 0xFF,
            HW_IRQ_W=hw1 >> 16 & 0xFF, HW_AUX_IN_W=hw1 >> 24, HW_AUX_OUT_W=hw2 & 0xFF)
        for key in ("NSTATE", "IRQ_W", "AUX_IN_W", "AUX_OUT_W"):
            if self.params[f"HW_{key}"] != self.params[key]:
                self.fail(f"HWCFG gives {key} = {self.params[f'HW_{key}']}, "
                          f"ports give {self.params[key]}")
        expected = build_params()
        for key, value in expected.items():
            if key in self.params and self.params[key] != value:
                self.fail(f"HWCFG gives {key} = {self.params[key]}, the build has {value}")
        return self.params

    async def program_windows(self, windows=None):
        """Write MEM_BASE/MEM_MASK for each window, enabled, and note them for the recorder."""
        if windows is not None:
            self.windows = list(windows)
            self.system.windows = list(windows)
        for number, (base, mask) in enumerate(self.windows):
            await self.write(REG["MEM_MASK"] + MEM_WINDOW_STRIDE * number, mask & ~3)
            await self.write(REG["MEM_BASE"] + MEM_WINDOW_STRIDE * number, base & ~3 | 1)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    def _addr(self, register):
        return REG[register] if isinstance(register, str) else register

    async def write(self, register, data, error_expected=False):
        """APB write of a register by name or offset."""
        self.apb_busy += 1
        try:
            await self.apb.write(self._addr(register), data & 0xFFFFFFFF,
                                 error_expected=error_expected)
        finally:
            self.apb_busy -= 1

    async def read(self, register, error_expected=False):
        """APB read of a register by name or offset, as an integer."""
        self.apb_busy += 1
        try:
            value = await self.apb.read(self._addr(register), error_expected=error_expected)
        finally:
            self.apb_busy -= 1
        if isinstance(value, (bytes, bytearray)):
            value = int.from_bytes(value, "little")
        return int(value)

    async def arm_inject(self, core, group, bit):
        """Arm the one-shot INJECT flip of a payload bit of one core's group."""
        await self.write("INJECT", 1 | core << 1 | group << 2 | bit << 8)

    async def fatal_cause(self):
        cause = await self.read("CAUSE")
        return cause >> 12 & 0xF if cause >> 8 & 1 else 0

    # -------------------------------------------------------------------------
    # Faults at the core side
    # -------------------------------------------------------------------------

    def flip(self, core, group, bit, cycle=0, permanent=False, anytime=False, when=None,
             until=None):
        """Schedule a Flip (see the class) and return it."""
        if not self.bit_exists(group, bit):
            raise ValueError(f"bit {bit} outside group {GROUP_NAMES[group]}")
        flip = Flip(core, group, bit, cycle, permanent, anytime, when, until)
        self.flips.append(flip)
        return flip

    def bit_exists(self, group, bit):
        """A payload bit that reaches a port of this build, or the valid bit (payload width)."""
        limit = cm.payload_bits(group, self.aux_out_width)
        if group == GROUP_AUX:
            return 0 <= bit < limit
        if group == GROUP_RETIRE and 64 <= bit < 70:
            return bit - 64 < width(self.dut.lead_retire_index_i)
        return 0 <= bit <= limit

    def random_bit(self, group, rng, valid_too=False):
        """A random payload bit of a group that reaches the ports (or its valid bit)."""
        limit = cm.payload_bits(group, self.aux_out_width)
        while True:
            bit = rng.randrange(limit + (1 if valid_too and group != GROUP_AUX else 0))
            if self.bit_exists(group, bit):
                return bit

    def _apply_flips(self, number, out):
        """Outputs of core number as driven, after the flips due in this cycle."""
        active = [flip for flip in self.flips if flip.core == number and not flip.done]
        if not active:
            return out
        driven = cm.CoreOut(**vars(out))
        now = self.cycle + 1
        for flip in active:
            if now < flip.cycle:
                continue
            if flip.until is not None and now > flip.until:
                flip.done = True
                continue
            valid = self.models[number].group_valid(flip.group)
            if not flip.holding:
                if not (valid or flip.anytime):
                    continue
                # A request is only hit from its first cycle, as a changed waiting
                # fetch would reach the system bus through the pass-through
                if (valid and flip.group in (GROUP_FETCH, GROUP_DATA) and not flip.anytime
                        and self._open[number][flip.group]):
                    continue
                if flip.when is not None and not flip.when(self, out):
                    continue
            limit = cm.payload_bits(flip.group, self.aux_out_width)
            if flip.bit == limit:
                name = ("fetch_req_valid", "data_req_valid", "retire_valid")[flip.group]
                setattr(driven, name, getattr(driven, name) ^ 1)
            else:
                value = cm.payload(driven, flip.group) ^ (1 << flip.bit)
                cm.set_payload(driven, flip.group, value)
            flip.applied.append(now)
            self.stats[f"flip_{CORE_NAMES[number]}_{GROUP_NAMES[flip.group].lower()}"] += 1
            request = flip.group in (GROUP_FETCH, GROUP_DATA) and flip.bit != limit and valid
            flip.holding = request
            if not request and not flip.permanent:
                flip.done = True
            if flip.bit == limit and flip.group != GROUP_RETIRE:
                # A spurious request may draw an answer the model does not expect
                self.models[number].tolerate_stray = True
        return driven

    def _release_flips(self, number, taken):
        for flip in self.flips:
            if flip.core == number and flip.holding and taken[flip.group]:
                flip.holding = False
                if not flip.permanent:
                    flip.done = True

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    async def cycles(self, count):
        """Wait count cycles of the loop (falling edges)."""
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def _cycle_loop(self):
        dut = self.dut
        try:
            while True:
                await RisingEdge(dut.clk_i)
                self._drive_cycle()
                await FallingEdge(dut.clk_i)
                self._sample_cycle()
        except TestbenchError as error:
            self.errors.append(str(error))
            raise

    def _drive_cycle(self):
        dut = self.dut
        self._driven = []
        for number in (LEAD, TRAIL):
            out = self._apply_flips(number, self.models[number].outputs())
            for hook in self.hooks:
                out = hook(self, number, out) or out
            self._driven.append(out)
            handles = self.core_out_handles[number]
            for name, handle in handles.items():
                value = getattr(out, name)
                if name == "retire_index":
                    value &= self.index_mask
                self._drive(handle, value)

        # System readies and responses
        for bus, config in ((0, self.fetch_bus), (1, self.data_bus)):
            ready = int(not self.in_reset and self.rng.random() < config.ready_chance)
            self._ready[bus] = ready
        self._drive(dut.sys_fetch_req_ready_i, self._ready[0])
        self._drive(dut.sys_data_req_ready_i, self._ready[1])
        self._answer(self._fetch_pending, dut.sys_fetch_rsp_valid_i, dut.sys_fetch_rsp_data_i,
                     dut.sys_fetch_rsp_error_i, 0)
        self._answer(self._data_pending, dut.sys_data_rsp_valid_i, dut.sys_data_rsp_rdata_i,
                     dut.sys_data_rsp_error_i, 1)

        irq = (self.system.irq | self.static_irq) & ((1 << self.irq_width) - 1)
        if self.irq_o_line is not None:
            irq |= self._irq_o << self.irq_o_line
        self._irq_driven = irq
        self._drive(dut.irq_i, irq)
        self._drive(dut.aux_i, self.system.aux & ((1 << self.aux_in_width) - 1))

    def _answer(self, pending, valid, data, error, bus):
        if pending and pending[0][0] <= self.cycle + 1:
            _, word, err = pending.popleft()
            self._drive(valid, 1)
            self._drive(data, word)
            self._drive(error, err)
            self._outstanding[bus] -= 1
        else:
            self._drive(valid, 0)

    def _sample_cycle(self):
        dut = self.dut
        self.cycle += 1
        if self.cycle > self.max_cycles:
            self.fail(f"watchdog: no end after {self.max_cycles} cycles (step {self.step}); "
                      f"{self.describe()}")

        # Core side: inputs of the models
        inputs = []
        taken = []
        for number in (LEAD, TRAIL):
            handles = self.core_in_handles[number]
            inp = CoreIn()
            for name in ("fetch_req_ready", "fetch_rsp_valid", "data_req_ready",
                         "data_rsp_valid", "flush", "restore_valid", "restart"):
                setattr(inp, name, int(handles[name].value))
            if inp.fetch_rsp_valid:
                inp.fetch_rsp_data = int(handles["fetch_rsp_data"].value)
                inp.fetch_rsp_error = int(handles["fetch_rsp_error"].value)
            if inp.data_rsp_valid:
                inp.data_rsp_rdata = int(handles["data_rsp_rdata"].value)
                inp.data_rsp_error = int(handles["data_rsp_error"].value)
            if inp.restore_valid:
                inp.restore_index = int(handles["restore_index"].value)
                inp.restore_data = int(handles["restore_data"].value)
            if inp.restart:
                inp.restart_pc = int(handles["restart_pc"].value)
            inp.irq = int(handles["irq"].value)
            inp.aux_in = int(handles["aux_in"].value)
            inputs.append(inp)
            out = self._driven[number]
            taken.append((out.fetch_req_valid and inp.fetch_req_ready,
                          out.data_req_valid and inp.data_req_ready, False, False))
            own = self.models[number].outputs()
            self._open[number] = [bool(own.fetch_req_valid and not inp.fetch_req_ready),
                                  bool(own.data_req_valid and not inp.data_req_ready)]

        recovering = self.step in ("FLUSH", "DRAIN", "RESTORE", "RESTART")
        fatal = int(dut.fatal_o.value)
        self._track_steps(inputs, fatal)
        self._trace_segment(taken)
        if recovering and not inputs[TRAIL].restart:
            for number, inp in enumerate(inputs):
                if inp.fetch_req_ready or inp.data_req_ready:
                    self.fail(f"{CORE_NAMES[number]} request ready high during recovery "
                              f"(step {self.step})")
        if self.in_reset:
            for inp in inputs:
                if inp.fetch_req_ready or inp.data_req_ready:
                    self.fail("a core request ready is high during reset")
                if not inp.flush:
                    self.fail("flush is low during reset")

        # System side
        self._system_fetch()
        self._system_data()
        self._irq_o = int(dut.irq_o.value)
        if fatal:
            if not self._irq_o:
                self.fail("irq_o low while fatal_o is high")
            if not (inputs[LEAD].flush and inputs[TRAIL].flush):
                self.fail("a core is not held in flush while fatal_o is high")
            self.fatal_seen = True
        elif self.fatal_seen and not self.in_reset:
            self.fail("fatal_o fell without a reset")

        # Step the models
        for number in (LEAD, TRAIL):
            self._release_flips(number, taken[number])
            model = self.models[number]
            if self.in_reset:
                model.reset()
                model.flush()
                continue
            out = self._driven[number]
            if out.retire_valid and out.retire_last:
                self.stats[f"beats_{self._beats[number] + 1}"] += 1
                self._beats[number] = 0
            elif out.retire_valid:
                self._beats[number] += 1
            before = len(model.errors)
            model.clock(inputs[number])
            if len(model.errors) > before:
                self.fail(f"{CORE_NAMES[number]} core: {model.errors[before]}")

    def _track_steps(self, inputs, fatal):
        lead, trail = inputs
        if lead.flush != trail.flush or lead.restore_valid != trail.restore_valid:
            self.fail("flush or restore differs between the cores")
        if lead.restore_valid and (lead.restore_index != trail.restore_index
                                   or lead.restore_data != trail.restore_data):
            self.fail("restore payload differs between the cores")
        step = self.step
        if self.in_reset:
            step = "RESET"
        elif fatal:
            step = "FATAL"
        elif lead.flush:
            if step in ("RUN", "RESTART"):
                step = "FLUSH"
                self.rollbacks += 1
                self._rolling = True
            elif step == "RESET":
                step = "START"
        elif step == "FLUSH":
            step = "DRAIN"
        if lead.restore_valid:
            step = "RESTORE"
            self._restored.add(lead.restore_index)
        if lead.restart:
            if self._rolling and self._restored != set(range(self.nstate)):
                missing = sorted(set(range(self.nstate)) - self._restored)
                self.fail(f"restart after a restore that missed entries {missing[:8]}")
            self._restored = set()
            self._rolling = False
            step = "RESTART"
            self.restarts += 1
        if trail.restart:
            step = "RUN"
            self.segment = Segment(self.cycle)
        if fatal and not self.in_reset:
            step = "FATAL"
        if step != self.step:
            self.steps.append((self.cycle, step))
            self.step = step
            self.stats[f"step_{step.lower()}"] += 1

    def _trace_segment(self, taken):
        lead = self._driven[LEAD]
        if taken[LEAD][GROUP_DATA]:
            self.segment.requests.append((self.cycle, lead.data_req_addr, lead.data_req_write))
        trail = self._driven[TRAIL]
        if trail.retire_valid and trail.retire_last and trail.retire_access:
            self.segment.access_beats.append(self.cycle)

    def device_read_in_flight(self, flag):
        """A device read released before the flag cycle whose last beat the trail had not
        presented at least one cycle before it (fatal DEVICE_READ is then due).

        Works on the run segment since the last restart: the k-th write or device read
        on the system bus is the k-th such request of the lead, and the n-th data
        request of the lead belongs to the n-th last beat with the access flag.
        """
        segment = self.segment
        queued = [number for number, (_, addr, write) in enumerate(segment.requests)
                  if write or not self.system.is_memory(addr)]
        position = 0
        for cycle, addr, write in segment.presented:
            if not write and self.system.is_memory(addr):
                continue
            position += 1
            if cycle > flag:
                break
            if write:
                continue
            if position - 1 >= len(queued):
                return True
            number = queued[position - 1]
            beats = segment.access_beats
            if number >= len(beats) or beats[number] >= flag - 1:
                return True
        return False

    def _system_fetch(self):
        dut = self.dut
        valid = int(dut.sys_fetch_req_valid_o.value)
        addr = int(dut.sys_fetch_req_addr_o.value) if valid else None
        self._protocol(0, valid, (addr,))
        if valid and self._ready[0]:
            word, error = self.system.fetch(addr)
            self._accept(0, self._fetch_pending, self.fetch_bus, addr, False, word, error)

    def _system_data(self):
        dut = self.dut
        valid = int(dut.sys_data_req_valid_o.value)
        if not valid:
            self._protocol(1, 0, None)
            return
        addr = int(dut.sys_data_req_addr_o.value)
        write = int(dut.sys_data_req_write_o.value)
        be = int(dut.sys_data_req_be_o.value)
        wdata = int(dut.sys_data_req_wdata_o.value)
        if self._held[1] is None:
            self.segment.presented.append((self.cycle, addr, write))
        self._protocol(1, 1, (addr, write, be, wdata))
        if not self._ready[1]:
            return
        memory = self.system.is_memory(addr)
        if write:
            error = self.system.write(addr, wdata, be)
            self.events.append(cm.bus_event(True, addr, be, wdata))
            self.event_cycles.append(self.cycle)
            self._accept(1, self._data_pending, self.data_bus, addr, True, 0, error)
        else:
            word, error = self.system.read(addr, be)
            if not memory:
                self.events.append(cm.bus_event(False, addr, be, word))
                self.event_cycles.append(self.cycle)
            self._accept(1, self._data_pending, self.data_bus, addr, False, word, error)
        self.stats["sys_write" if write else ("sys_memory_read" if memory else "sys_device_read")] += 1

    def _accept(self, bus, pending, config, addr, write, word, error):
        if config.error is not None and config.error(addr, write):
            error = True
        delay = config.slow.get(addr & ~3) or self.rng.randint(*config.delay)
        due = max(self.cycle + delay, self._last_due[bus] + 1)
        self._last_due[bus] = due
        pending.append((due, word, int(error)))
        self._outstanding[bus] += 1
        limit = self.params.get("MAX_OUTSTANDING")
        if limit and self._outstanding[bus] > limit:
            self.fail(f"{('fetch', 'data')[bus]} bus: {self._outstanding[bus]} requests "
                      f"outstanding, MAX_OUTSTANDING is {limit}")

    def _protocol(self, bus, valid, payload):
        """A request stays with a stable payload until taken (reset withdraws it)."""
        held = self._held[bus]
        name = ("system fetch", "system data")[bus]
        if held is not None and not self.in_reset:
            if not valid:
                self.fail(f"{name} request withdrawn before it was taken: {held}")
            if payload != held:
                self.fail(f"{name} request changed while waiting: {held} to {payload}")
        if valid and self.in_reset:
            self.fail(f"{name} request valid during reset")
        if valid and held is None and self.fatal_seen and not self.in_reset:
            self.fail(f"{name} request issued after fatal_o rose")
        self._held[bus] = payload if valid and not self._ready[bus] else None

    # -------------------------------------------------------------------------
    # Running to the end
    # -------------------------------------------------------------------------

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        raise TestbenchError(f"cycle {self.cycle}: {message}")

    def describe(self):
        """One line per core model and bus, for failure messages."""
        parts = []
        for number, model in enumerate(self.models):
            parts.append(
                f"{CORE_NAMES[number]}: running {int(model.running)} halted {int(model.halted)} "
                f"issue 0x{model.issue_pc:08x} fetch 0x{model.fetch_pc:08x} "
                f"fetches owed {len(model.fetch_outstanding)} buffered {len(model.fetch_buffer)} "
                f"data owed {len(model.data_outstanding)} "
                f"pending {int(model.data_pending is not None)} rob {len(model.rob)} "
                f"load wait {int(model.load_wait)} retired {model.retired_count}")
        parts.append(f"system answers owed: fetch {len(self._fetch_pending)} "
                     f"data {len(self._data_pending)}, events {len(self.events)}")
        return "; ".join(parts)

    @property
    def halted(self):
        return all(model.idle for model in self.models)

    def _bus_quiet(self):
        return not self._fetch_pending and not self._data_pending and self._held == [None, None]

    async def run(self, quiet_cycles=40, stop_on_fatal=True, until=None):
        """Run until both cores halted and the buses stayed quiet, or fatal_o, or until(env).

        Returns a RunResult. A watchdog failure or any protocol or model
        failure raises TestbenchError.
        """
        quiet = 0
        last_events = len(self.events)
        while True:
            await FallingEdge(self.dut.clk_i)
            await Timer(1, unit="ps")
            if self._loop.done():
                self._loop.result()
            if until is not None and until(self):
                break
            if stop_on_fatal and self.fatal_seen:
                await self.cycles(quiet_cycles)
                break
            if (self.halted and self.step == "RUN" and self._bus_quiet()
                    and len(self.events) == last_events and not self.apb_busy):
                quiet += 1
                if quiet >= quiet_cycles:
                    break
            else:
                quiet = 0
            last_events = len(self.events)
        if self._loop.done():
            self._loop.result()
        return RunResult(list(self.events), list(self.event_cycles),
                         [list(model.arch) for model in self.models], self.cycle,
                         self.fatal_seen, self.halted, self.rollbacks, list(self.steps),
                         Counter(self.stats))

    async def run_cycles(self, count):
        await self.cycles(count)
        if self._loop.done():
            self._loop.result()

    # -------------------------------------------------------------------------
    # Reference and oracle
    # -------------------------------------------------------------------------

    def reference(self):
        """Fault-free run of the golden executor on the same program, reset values and system."""
        system = cm.System(self.program.image, self.windows)
        executor = Executor(self.program, self.nstate, self.state_reset, self.boot_addr,
                            self.irq_width, self.aux_in_width, system,
                            static_irq=self.static_irq,
                            max_beats=self.params.get("MAX_BEATS") or 4)
        return executor.run()

    def check_oracle(self, result, reference=None):
        """The bus saw exactly the fault-free writes and device reads, in order, and both
        cores end in the fault-free state."""
        reference = reference or self.reference()
        if result.fatal:
            self.fail("fatal_o rose in a run that must recover")
        self._compare_events(result.events, reference.events, prefix=False)
        for number, state in enumerate(result.states):
            if state != reference.state:
                diff = [f"{index}: 0x{got:08x} (want 0x{want:08x})"
                        for index, (got, want) in enumerate(zip(state, reference.state))
                        if got != want]
                self.fail(f"{CORE_NAMES[number]} core final state differs: {diff[:6]}")
        if not result.halted:
            self.fail("the cores did not halt")

    def check_prefix(self, result, reference=None):
        """After a fatal stop: what reached the bus is a prefix of the fault-free sequence."""
        reference = reference or self.reference()
        self._compare_events(result.events, reference.events, prefix=True)

    def _compare_events(self, got, want, prefix):
        for number, (event_got, event_want) in enumerate(zip(got, want)):
            if event_got != event_want:
                self.fail(f"bus event {number} at cycle {self.event_cycles[number]}: "
                          f"{fmt_event(event_got)}, fault-free run has {fmt_event(event_want)}")
        if len(got) > len(want):
            self.fail(f"{len(got) - len(want)} bus events beyond the fault-free run, first "
                      f"{fmt_event(got[len(want)])}")
        if not prefix and len(got) < len(want):
            self.fail(f"{len(want) - len(got)} bus events missing, first "
                      f"{fmt_event(want[len(got)])}")


def fmt_event(event):
    kind, addr, be, data = event
    return f"{kind} 0x{addr:08x} be {be:x} data 0x{data:08x}"
