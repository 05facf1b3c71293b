# =============================================================================
# ls_check_bench.py : cycle bench for the lockstep register and ordering checks
# =============================================================================

import json
import os
import re
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer

from model.lockstep import checker_model as cm
from model.lockstep.checker_model import CheckerModel, Config
from model.lockstep import progen
from model.lockstep.core import CoreIn, CoreOut, System

from ls_check_script import SCRIPT_BASE, ScriptCore, run_script

MASK32 = 0xFFFFFFFF
PERIOD_PS = 3000

CORE_INPUTS = ("fetch_req_ready", "fetch_rsp_valid", "fetch_rsp_data", "fetch_rsp_error",
               "data_req_ready", "data_rsp_valid", "data_rsp_rdata", "data_rsp_error",
               "irq", "aux_in", "flush", "restore_valid", "restore_index", "restore_data",
               "restart", "restart_pc")
CORE_OUTPUTS = ("fetch_req_valid", "fetch_req_addr", "data_req_valid", "data_req_addr",
                "data_req_write", "data_req_be", "data_req_wdata", "retire_valid", "retire_we",
                "retire_index", "retire_data", "retire_last", "retire_next_pc",
                "retire_access", "aux_out")
SYS_FETCH_OUT = ("valid", "addr")
SYS_DATA_OUT = ("valid", "addr", "write", "be", "wdata")

GROUP_NAMES = ("FETCH", "DATA", "RETIRE", "AUX")


def value_of(handle):
    """Integer value of a handle, with X and Z read as zero."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        text = str(value)
        for letter in "xXzZuUwWlLhH-":
            text = text.replace(letter, "0")
        return int(text, 2)


def config_from_env():
    """Build parameters as the pytest entry passes them in TKS_LS_PARAMS."""
    params = json.loads(os.environ.get("TKS_LS_PARAMS", "{}"))
    config = Config(skew=params.get("SKEW", 2), nstate=params.get("NSTATE", 64),
                    queue_depth=params.get("QUEUE_DEPTH", 12), boot_addr=SCRIPT_BASE)
    config.state_reset = progen.build_state_reset(config.nstate)
    return config


def budget_line(name, measured, limit, build):
    """Fixed-format line collected by the budget report."""
    verdict = "ok" if measured <= limit else "over"
    line = f"BUDGET {name} build={build} measured={measured} limit={limit} {verdict}"
    print(line, flush=True)
    cocotb.log.info(line)
    return measured <= limit


# -----------------------------------------------------------------------------
# Payloads as the comparators number them
# -----------------------------------------------------------------------------

def group_valid(out, group):
    return (out.fetch_req_valid, out.data_req_valid, out.retire_valid, 1)[group]


def group_payload(out, group):
    if group == cm.FETCH:
        return out.fetch_req_addr
    if group == cm.DATA:
        return (out.data_req_addr | out.data_req_wdata << 32 | out.data_req_be << 64
                | out.data_req_write << 68)
    if group == cm.RETIRE:
        return (out.retire_data | out.retire_next_pc << 32 | out.retire_index << 64
                | out.retire_we << 70 | out.retire_last << 71 | out.retire_access << 72)
    return out.aux_out


def flip_payload(out, group, bit):
    """Copy of a core's outputs with one payload bit flipped."""
    flipped = CoreOut(**vars(out))
    value = group_payload(out, group) ^ (1 << bit)
    if group == cm.FETCH:
        flipped.fetch_req_addr = value & MASK32
    elif group == cm.DATA:
        flipped.data_req_addr = value & MASK32
        flipped.data_req_wdata = value >> 32 & MASK32
        flipped.data_req_be = value >> 64 & 0xF
        flipped.data_req_write = value >> 68 & 1
    elif group == cm.RETIRE:
        flipped.retire_data = value & MASK32
        flipped.retire_next_pc = value >> 32 & MASK32
        flipped.retire_index = value >> 64 & 0x3F
        flipped.retire_we = value >> 70 & 1
        flipped.retire_last = value >> 71 & 1
        flipped.retire_access = value >> 72 & 1
    else:
        flipped.aux_out = value
    return flipped


def differing_groups(lead, trail):
    """Mask of groups whose comparison differs between two output sets."""
    mask = 0
    for group in range(4):
        lead_valid, trail_valid = group_valid(lead, group), group_valid(trail, group)
        if lead_valid != trail_valid:
            mask |= 1 << group
        elif (lead_valid or trail_valid) and group_payload(lead, group) != group_payload(
                trail, group):
            mask |= 1 << group
    return mask


# -----------------------------------------------------------------------------
# System bus
# -----------------------------------------------------------------------------

class SystemBus:
    """System side of one checker bus.

    ready(cycle) gives the request ready of a cycle and latency(request) the
    cycles from acceptance to the answer, at least one. Answers stay in order,
    one per cycle. With hold set nothing is answered."""

    def __init__(self, name, system, ready=None, latency=None, error=None):
        self.name = name
        self.system = system
        self.ready = ready or (lambda cycle: 1)
        self.latency = latency or (lambda request: 1)
        self.error = error or (lambda request: False)
        self.hold = False
        self.accepted = []
        self.answers = deque()
        self.last_due = -1
        self.answered = []
        self.drive_ready = 0
        self.drive_answer = None

    def reset(self):
        self.answers.clear()
        self.last_due = -1

    def accept(self, cycle, request):
        """request is a dict of the sampled payload; returns the answer tuple."""
        request = dict(request, cycle=cycle)
        if self.name == "fetch":
            data, error = self.system.fetch(request["addr"])
        elif request["write"]:
            error = self.system.write(request["addr"], request["wdata"], request["be"])
            data = 0
        else:
            data, error = self.system.read(request["addr"], request["be"])
        error = bool(error) or bool(self.error(request))
        request["rdata"], request["error"] = data, error
        self.accepted.append(request)
        due = max(cycle + max(1, self.latency(request)), self.last_due + 1)
        self.last_due = due
        self.answers.append((due, data, error, request))
        return request

    def plan(self, cycle):
        """Ready and answer driven in a cycle."""
        self.drive_ready = int(bool(self.ready(cycle)))
        self.drive_answer = None
        held = self.hold(cycle) if callable(self.hold) else self.hold
        if self.answers and self.answers[0][0] <= cycle and not held:
            self.drive_answer = self.answers.popleft()
            self.answered.append((cycle, self.drive_answer[3]))
        return self.drive_ready, self.drive_answer

    @property
    def owed(self):
        return len(self.answers)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

@dataclass
class Sample:
    """Signals of one cycle, sampled before the closing clock edge."""

    cycle: int
    reset: bool
    lead_in: CoreIn
    trail_in: CoreIn
    lead_out: CoreOut
    trail_out: CoreOut
    fetch: dict
    data: dict
    fetch_ready: int
    data_ready: int
    fetch_answer: tuple
    data_answer: tuple
    irq: int
    fatal: int


@dataclass
class Rollback:
    first_difference: int = None
    groups: int = 0
    flush: int = None
    restore_first: int = None
    restore_last: int = None
    lead_restart: int = None
    trail_restart: int = None
    last_response: int = None
    restored: dict = field(default_factory=dict)
    restart_pc: int = None


class Bench:
    """Clock, reset, two cores, both system buses and an APB requester.

    Every cycle the bench drives after the rising edge and samples at the
    falling edge, so a sample holds the values the next edge will see. The
    cores are any objects with outputs() and clock(CoreIn)."""

    def __init__(self, dut, config=None, lead=None, trail=None, system=None,
                 fetch_ready=None, data_ready=None, fetch_latency=None, data_latency=None,
                 data_error=None):
        self.dut = dut
        self.config = config or config_from_env()
        self.model = CheckerModel(self.config)
        self.lead = lead
        self.trail = trail
        self.system = system or System()
        self.fetch_bus = SystemBus("fetch", self.system, fetch_ready, fetch_latency)
        self.data_bus = SystemBus("data", self.system, data_ready, data_latency, data_error)
        self.cycle = 0
        self.samples = deque(maxlen=64)
        self.errors = []
        self.flips = []             # (core, group, bit, predicate(cycle, out))
        self.in_reset = True
        self.hooks_sample = []
        self.hooks_drive = []
        self.apb_queue = deque()
        self.apb_state = None
        self.apb_log = []
        self.lead_driven = deque(maxlen=8)
        self.compare_active = False
        self.rollbacks = []
        self.current = None
        self.fatal_cycle = None
        self.sys_events = []
        self.pending_fetch = None
        self.pending_data = None
        self.sys_presented = {"fetch": [], "data": []}
        self.outstanding = {"fetch": 0, "data": 0}
        self.max_outstanding = {"fetch": 0, "data": 0}
        self.lead_requests = []
        self.trail_requests = []
        self.lead_beats = []
        self.trail_beats = []
        self.restart_cycles = {"lead": [], "trail": []}
        self.response_log = {"lead_fetch": [], "lead_data": [], "trail_fetch": [],
                             "trail_data": []}
        self._driven = {"lead": CoreOut(), "trail": CoreOut()}
        self.skew_history = deque(maxlen=16)
        self.hooks_presented = []
        self.release_pending = False
        self.release_cycle = None
        self.delayed = []
        self.delayed_issue = []
        self.staged = []
        self.flag_outcome = None
        self.expect_parity = False
        self.expect_groups = 0
        self.expect_fatal = None
        self.expect_causes = ()
        self.known_issues = []
        self.known_seen = []
        self.track_order = True
        self.handles = self._handles()

    # -------------------------------------------------------------------------
    # Handles
    # -------------------------------------------------------------------------

    def _handles(self):
        dut = self.dut
        handles = {}
        for core in ("lead", "trail"):
            handles[core + "_in"] = {name: getattr(dut, f"{core}_{name}_o")
                                     for name in CORE_INPUTS}
            handles[core + "_out"] = {name: getattr(dut, f"{core}_{name}_i")
                                      for name in CORE_OUTPUTS}
        handles["fetch"] = {name: getattr(dut, f"sys_fetch_req_{name}_o") for name in SYS_FETCH_OUT}
        handles["data"] = {name: getattr(dut, f"sys_data_req_{name}_o") for name in SYS_DATA_OUT}
        return handles

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self, reset_cycles=4):
        """Power-on reset, then the bench loop."""
        dut = self.dut
        self.idle_inputs()
        dut.clk_i.value = 0
        dut.rst_ni.value = 1
        await Timer(1, unit="ps")
        dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        self.clock = Clock(dut.clk_i, PERIOD_PS, unit="ps")
        self.clock.start(start_high=False)
        self.reset_models()
        self.loop_task = cocotb.start_soon(self._loop())
        await self.cycles(reset_cycles)
        await self.release_reset()

    def stop(self):
        """Stop the loop and the clock, so that another bench can start on the DUT."""
        self.loop_task.cancel()
        self.clock.stop()

    def idle_inputs(self):
        dut = self.dut
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pprot_i",
                     "sys_fetch_req_ready_i", "sys_fetch_rsp_valid_i", "sys_fetch_rsp_data_i",
                     "sys_fetch_rsp_error_i", "sys_data_req_ready_i", "sys_data_rsp_valid_i",
                     "sys_data_rsp_rdata_i", "sys_data_rsp_error_i", "irq_i", "aux_i"):
            getattr(dut, name).value = 0
        dut.pstrb_i.value = 0xF
        dut.boot_addr_i.value = self.config.boot_addr
        for core in ("lead", "trail"):
            for name, handle in self.handles[core + "_out"].items():
                handle.value = 0

    def reset_models(self):
        self.model.reset()
        for core in (self.lead, self.trail):
            if core is not None:
                core.reset()
        self.fetch_bus.reset()
        self.data_bus.reset()
        self.pending_fetch = self.pending_data = None
        self.outstanding = {"fetch": 0, "data": 0}
        self.compare_active = False
        self.lead_driven.clear()
        self.current = None
        self.delayed = []
        self.delayed_issue = []
        self.staged = []
        self.fatal_cycle = None
        self.skew_history.clear()

    async def release_reset(self):
        """Release rst_ni just after a rising edge, synchronous to clk_i.

        The loop releases it at the start of its next cycle, ahead of the APB
        and the drive hooks, so an access queued now starts in the first cycle
        after reset."""
        self.release_pending = True
        await self.until(lambda: not self.release_pending, 4, "reset release")
        return self.release_cycle

    async def assert_reset(self, cycles=3):
        """Asynchronous reset in mid-cycle, held for some cycles."""
        await FallingEdge(self.dut.clk_i)
        await Timer(PERIOD_PS // 4, unit="ps")
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.reset_models()
        await self.cycles(cycles)
        return await self.release_reset()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def until(self, condition, limit, what):
        """Wait for a condition on the bench, failing after limit cycles."""
        for _ in range(limit):
            if condition():
                return self.cycle
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{what}: not reached within {limit} cycles (cycle {self.cycle})")

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    async def apb(self, addr, data=None, strb=0xF):
        """One APB access; returns (read data, pslverr). A write when data is given."""
        done = Event()
        entry = {"addr": addr, "data": data, "strb": strb, "done": done, "result": None,
                 "wait": 0}
        self.apb_queue.append(entry)
        await done.wait()
        return entry["result"]

    async def write(self, addr, data, expect_error=None, strb=0xF):
        _, error = await self.apb(addr, data & MASK32, strb)
        if expect_error is not None and error != expect_error:
            self.error(f"write 0x{addr:03x} = 0x{data:08x} strobe {strb:x}: "
                       f"PSLVERR {int(error)}, expected {int(expect_error)}")
        return error

    async def read(self, addr, expect_error=None):
        value, error = await self.apb(addr)
        if expect_error is not None and error != expect_error:
            self.error(f"read 0x{addr:03x}: PSLVERR {int(error)}, expected {int(expect_error)}")
        return value

    async def write_checked(self, addr, data, strb=0xF, events=0):
        """Write through the model too; PSLVERR must agree. events are CAUSE bits
        raised in the cycle the write takes effect."""
        expected = self.model.write_error(addr, data & MASK32, strb) is not None
        error = await self.write(addr, data, expect_error=expected, strb=strb)
        self.model.write(addr, data, strb, events=events)
        return error

    async def read_checked(self, addr, mask=MASK32, what=None):
        expected, expected_error = self.model.read(addr)
        value = await self.read(addr, expect_error=expected_error)
        if not expected_error and (value & mask) != (expected & mask):
            name = what or cm.REGISTER_NAMES.get(addr, f"0x{addr:03x}")
            self.error(f"{name} read 0x{value:08x}, model 0x{expected:08x} (mask 0x{mask:08x})")
        return value

    def _apb_drive(self):
        dut = self.dut
        if self.in_reset:
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            self.apb_state = None
            return
        if self.apb_state is None and self.apb_queue:
            entry = self.apb_queue[0]
            self.apb_state = "setup"
            dut.psel_i.value = 1
            dut.penable_i.value = 0
            dut.paddr_i.value = entry["addr"]
            dut.pwrite_i.value = int(entry["data"] is not None)
            dut.pwdata_i.value = entry["data"] or 0
            dut.pstrb_i.value = entry["strb"] if entry["data"] is not None else 0
        elif self.apb_state == "setup":
            self.apb_state = "access"
            dut.penable_i.value = 1
        elif self.apb_state is None:
            dut.psel_i.value = 0
            dut.penable_i.value = 0

    def _apb_sample(self):
        if self.apb_state != "access":
            return
        dut = self.dut
        entry = self.apb_queue[0]
        if value_of(dut.pready_o):
            entry["result"] = (value_of(dut.prdata_o), bool(value_of(dut.pslverr_o)))
            self.apb_log.append((self.cycle, entry["addr"], entry["data"], entry["result"]))
            self.apb_queue.popleft()
            self.apb_state = None
            entry["done"].set()
        else:
            entry["wait"] += 1
            if entry["wait"] > 16:
                self.error(f"APB access 0x{entry['addr']:03x}: no PREADY in 16 cycles")
                entry["result"] = (0, True)
                self.apb_queue.popleft()
                self.apb_state = None
                entry["done"].set()

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        for pattern, note in self.known_issues:
            if re.search(pattern, text):
                cocotb.log.warning(f"KNOWN ISSUE ({note}): {message}")
                self.known_seen.append((note, message))
                return
        cocotb.log.error(message)
        self.errors.append(message)

    def known_issue(self, pattern, note):
        """Errors matching pattern are logged as a listed known issue, not failed."""
        self.known_issues.append((pattern, note))

    def check(self):
        """Fail with every error the bench and the cores found."""
        errors = list(self.errors)
        for core in (self.lead, self.trail):
            if core is not None:
                errors += [f"{getattr(core, 'name', 'core')}: {text}" for text in core.errors]
        assert not errors, "\n".join(errors[:40])

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            self._drive()
            await FallingEdge(dut.clk_i)
            self._sample()

    def _drive(self):
        dut = self.dut
        if self.release_pending:
            dut.rst_ni.value = 1
            self.in_reset = False
            self.release_pending = False
            self.release_cycle = self.cycle
        self._apb_drive()
        for core, name in ((self.lead, "lead"), (self.trail, "trail")):
            out = CoreOut(**vars(core.outputs())) if core is not None else CoreOut()
            for core_index, group, bit, predicate in self.flips:
                if core_index == (0 if name == "lead" else 1) and predicate(self.cycle, out):
                    out = flip_payload(out, group, bit)
            self._driven[name] = out
            handles = self.handles[name + "_out"]
            for field_name in CORE_OUTPUTS:
                handles[field_name].value = getattr(out, field_name)
        ready, answer = self.fetch_bus.plan(self.cycle)
        dut.sys_fetch_req_ready_i.value = ready
        dut.sys_fetch_rsp_valid_i.value = int(answer is not None)
        dut.sys_fetch_rsp_data_i.value = answer[1] if answer else 0
        dut.sys_fetch_rsp_error_i.value = int(answer[2]) if answer else 0
        ready, answer = self.data_bus.plan(self.cycle)
        dut.sys_data_req_ready_i.value = ready
        dut.sys_data_rsp_valid_i.value = int(answer is not None)
        dut.sys_data_rsp_rdata_i.value = answer[1] if answer else 0
        dut.sys_data_rsp_error_i.value = int(answer[2]) if answer else 0
        for hook in self.hooks_drive:
            hook(self)

    def _read_core(self, name):
        handles = self.handles[name + "_in"]
        return CoreIn(**{field_name: value_of(handles[field_name]) for field_name in CORE_INPUTS})

    def _sample(self):
        dut = self.dut
        lead_in = self._read_core("lead")
        trail_in = self._read_core("trail")
        fetch = {name: value_of(handle) for name, handle in self.handles["fetch"].items()}
        data = {name: value_of(handle) for name, handle in self.handles["data"].items()}
        sample = Sample(self.cycle, self.in_reset, lead_in, trail_in,
                        self._driven["lead"], self._driven["trail"], fetch, data,
                        self.fetch_bus.drive_ready, self.data_bus.drive_ready,
                        self.fetch_bus.drive_answer, self.data_bus.drive_answer,
                        value_of(dut.irq_o), value_of(dut.fatal_o))
        self.samples.append(sample)
        self._apb_sample()
        if not self.in_reset:
            self._check_system_protocol(sample)
            self._observe(sample)
        for hook in self.hooks_sample:
            hook(self, sample)

        # Clock the cores and the system with what the edge will see
        if self.in_reset:
            return

        # An answer with nothing outstanding is dropped by the checker and
        # recorded in CAUSE
        answers = {"fetch": sample.fetch_answer, "data": sample.data_answer}
        stray = {bus: answer is not None and self.outstanding[bus] == 0
                 for bus, answer in answers.items()}
        if self.lead is not None:
            self.lead.clock(lead_in)
        if self.trail is not None:
            self.trail.clock(trail_in)
        if fetch["valid"] and sample.fetch_ready:
            self.fetch_bus.accept(self.cycle, fetch)
            self.outstanding["fetch"] += 1
        if data["valid"] and sample.data_ready:
            request = self.data_bus.accept(self.cycle, data)
            self.outstanding["data"] += 1
            if request["write"] or not self.system.is_memory(request["addr"]):
                self.sys_events.append(("write" if request["write"] else "read",
                                        request["addr"], request["be"],
                                        request["wdata"] if request["write"]
                                        else request["rdata"]))
        for bus, answer in answers.items():
            if stray[bus]:
                self.model.stray_response(bus)
            elif answer is not None:
                self.outstanding[bus] -= 1

    # -------------------------------------------------------------------------
    # System bus protocol
    # -------------------------------------------------------------------------

    def _check_system_protocol(self, sample):
        for bus, now, ready, fields in (("fetch", sample.fetch, sample.fetch_ready,
                                         SYS_FETCH_OUT),
                                        ("data", sample.data, sample.data_ready, SYS_DATA_OUT)):
            pending = self.pending_fetch if bus == "fetch" else self.pending_data
            if pending is not None:
                if not now["valid"]:
                    self.error(f"system {bus} request 0x{pending['addr']:08x} withdrawn")
                elif any(now[name] != pending[name] for name in fields):
                    self.error(f"system {bus} request changed while waiting: {pending} -> {now}")
            if now["valid"] and pending is None:
                self.sys_presented[bus].append((sample.cycle, dict(now)))
                self._presented(bus, sample.cycle, now)
            pending = dict(now) if now["valid"] and not ready else None
            if bus == "fetch":
                self.pending_fetch = pending
            else:
                self.pending_data = pending
            if now["valid"] and ready:
                # An answer in the same cycle frees its place
                answer = sample.fetch_answer if bus == "fetch" else sample.data_answer
                count = self.outstanding[bus] + 1 - int(answer is not None)
                self.max_outstanding[bus] = max(self.max_outstanding[bus], count)
                if count > self.config.max_outstanding:
                    self.error(f"{count} system {bus} requests outstanding, more than "
                               f"MAX_OUTSTANDING {self.config.max_outstanding}")
            if now["valid"] and self.sys_presented[bus][-1][0] == sample.cycle and sample.fatal:
                self.error(f"system {bus} request 0x{now['addr']:08x} issued in FATAL")

    def _presented(self, bus, cycle, request):
        """First cycle a system request is presented."""
        self._issue(bus, cycle, request)
        for hook in self.hooks_presented:
            hook(self, bus, cycle, request)

    # -------------------------------------------------------------------------
    # Observation of the checker's core ports
    # -------------------------------------------------------------------------

    def _observe(self, sample):
        lead_in, trail_in = sample.lead_in, sample.trail_in
        lead_out, trail_out = sample.lead_out, sample.trail_out
        cycle = sample.cycle
        skew = self.config.skew
        self.lead_driven.append(lead_out)
        flush = bool(lead_in.flush and trail_in.flush)
        if lead_in.flush != trail_in.flush:
            self.error("flush differs between the cores")

        # A compare result of cycle t takes effect in cycle t + 1. The flag is
        # raised in the last RUN cycle F, the one before FLUSH, and from F on no
        # compare result counts as equal. A system request of cycle i sees the
        # compare results that took effect up to i.
        first_fatal = bool(sample.fatal) and self.fatal_cycle is None
        flagged = self.current is not None or self.expect_groups or self.expect_parity
        if self.compare_active and first_fatal and not flagged:
            # A fatal cause that is not a flag: compares up to its cycle count
            self._take_compares(cycle - 2)
            self._take_issues(cycle - 1)
            if self.expect_fatal:
                self.model.go_fatal(self.expect_fatal)
            self.delayed = []
        elif first_fatal and not self.compare_active and self.expect_fatal:
            self.model.go_fatal(self.expect_fatal)
        elif self.compare_active and (flush or first_fatal):
            self._take_compares(cycle - 3)
            self._take_issues(cycle - 2)
            self._flag(cycle - 1)
            self.delayed = []
            if self.current is None:
                self.current = Rollback()
            if flush and not first_fatal:
                self.current.flush = cycle
                self.model.flushed()
            outcome = cm.FATAL_OUTCOME if first_fatal else cm.ROLLBACK
            if self.flag_outcome != outcome:
                self.error(f"flag in cycle {cycle - 1} ended in {outcome}, the model gives "
                           f"{self.flag_outcome} (fatal cause {self.model.fatal_cause})")
        self._take_compares(cycle - 2)
        self._take_issues(cycle - 1)
        if flush and (lead_in.data_rsp_valid or lead_in.fetch_rsp_valid):
            self.error("response delivered to the lead core in the flush cycle")
        if sample.data_answer and self.track_order and self.outstanding["data"]:
            try:
                self.dport.system_response(sample.data_answer[1], sample.data_answer[2])
            except cm.OrderError as failure:
                self.error(f"system data response: {failure}")

        # Reference comparison of trail outputs against the lead's SKEW cycles back
        if self.compare_active and len(self.lead_driven) > skew:
            lead_then = self.lead_driven[-1 - skew]
            groups = differing_groups(lead_then, trail_out)
            if groups:
                if self.current is None:
                    self.current = Rollback(first_difference=cycle, groups=groups)
                elif cycle == self.current.first_difference:
                    self.current.groups |= groups
            self._compare_events(cycle, lead_then, trail_out, groups)
        self._check_skew(sample)

        # Requests and beats at the core ports
        if lead_out.data_req_valid and lead_in.data_req_ready:
            self.lead_requests.append((cycle, lead_out))
        if trail_out.data_req_valid and trail_in.data_req_ready:
            self.trail_requests.append((cycle, trail_out))
        if lead_out.retire_valid:
            self.lead_beats.append((cycle, lead_out))
        if trail_out.retire_valid:
            self.trail_beats.append((cycle, trail_out))

        # Lead requests enter the data port model in program order
        if lead_out.data_req_valid and lead_in.data_req_ready and self.track_order:
            self.dport.take(lead_out.data_req_addr, lead_out.data_req_write,
                            lead_out.data_req_be, lead_out.data_req_wdata)
        if lead_in.data_rsp_valid and self.track_order:
            try:
                self.dport.core_response(lead_in.data_rsp_rdata, lead_in.data_rsp_error)
            except cm.OrderError as failure:
                self.error(f"lead data response: {failure}")
        for name, core_in in (("lead", lead_in), ("trail", trail_in)):
            if core_in.fetch_rsp_valid:
                self.response_log[name + "_fetch"].append(
                    (cycle, core_in.fetch_rsp_data, core_in.fetch_rsp_error))
            if core_in.data_rsp_valid:
                self.response_log[name + "_data"].append(
                    (cycle, core_in.data_rsp_rdata, core_in.data_rsp_error))

        # Recovery steps as the core ports show them
        rollback = self.current
        if flush and rollback is not None and rollback.flush is not None and \
                cycle > rollback.flush and not sample.fatal:
            self.error(f"flush high again {cycle - rollback.flush} cycles into a rollback")
        if lead_in.restore_valid:
            if self.current is not None and self.current.flush is not None:
                if self.current.restore_first is None:
                    self.current.restore_first = cycle
                    self.model.drained()
                self.current.restore_last = cycle
                self.current.restored[lead_in.restore_index] = lead_in.restore_data
            if (trail_in.restore_valid, trail_in.restore_index, trail_in.restore_data) != (
                    1, lead_in.restore_index, lead_in.restore_data):
                self.error("restore differs between the cores")
        if lead_in.restart:
            self.restart_cycles["lead"].append((cycle, lead_in.restart_pc))
            if self.current is not None and self.current.flush is not None:
                self.current.lead_restart = cycle
                self.current.restart_pc = lead_in.restart_pc
                self._check_restore(self.current)
                self.model.restored()
        if trail_in.restart:
            self.restart_cycles["trail"].append((cycle, trail_in.restart_pc))
            lead_cycle, lead_pc = self.restart_cycles["lead"][-1] if \
                self.restart_cycles["lead"] else (None, None)
            if lead_cycle is None or cycle - lead_cycle != skew or lead_pc != trail_in.restart_pc:
                self.error(f"trail restart at {cycle} pc 0x{trail_in.restart_pc:08x}, lead "
                           f"restart at {lead_cycle} pc {lead_pc}")
            self.compare_active = True
            if self.model.step == cm.START:
                self.model.start_done()
            else:
                self.model.restarted()
            if self.current is not None and self.current.flush is not None:
                self.current.trail_restart = cycle
                self.rollbacks.append(self.current)
                self.current = None
        if sample.fetch_answer or sample.data_answer:
            if self.current is not None and self.current.lead_restart is None:
                self.current.last_response = cycle
        if sample.fatal and self.fatal_cycle is None:
            self.fatal_cycle = cycle
            self.compare_active = False

    def _flag(self, cycle):
        """The checker raised a flag in this cycle, as the model sees it."""
        groups = self.current.groups if self.current is not None else 0
        if not groups and self.expect_groups:
            groups, self.expect_groups = self.expect_groups, 0
        parity = self.expect_parity or not groups
        self.expect_parity = False
        self.flag_outcome = self.model.flag(groups=groups, parity=parity,
                                            fatal_causes=self.expect_causes,
                                            device_read_open=self.dport.device_read_open())
        self.expect_causes = ()
        self.compare_active = False

    def _compare_events(self, cycle, lead_then, trail_out, groups):
        """Queue the equal compares of a cycle until they take effect."""
        if trail_out.retire_valid and not groups & (1 << cm.RETIRE):
            beat = CoreOut(**vars(trail_out))
            self.delayed.append((cycle, lambda beat=beat: self._beat_equal(beat)))
        if self.track_order and trail_out.data_req_valid and not groups & (1 << cm.DATA):
            trail_in = self.samples[-1].trail_in
            if trail_in.data_req_ready:
                self.delayed.append((cycle, self._request_equal))

    def _take_compares(self, last):
        while self.delayed and self.delayed[0][0] <= last:
            self.delayed.pop(0)[1]()

    def _take_issues(self, last):
        while self.delayed_issue and self.delayed_issue[0][0] <= last:
            self.delayed_issue.pop(0)[1]()

    def _beat_equal(self, beat):
        if self.model.step != cm.RUN:
            return
        if beat.retire_we:
            self.staged.append((beat.retire_index, beat.retire_data))
        if beat.retire_last:
            self.model.instruction_compared(beat.retire_next_pc, self.staged)
            self.staged = []
            if beat.retire_access and self.track_order:
                try:
                    self.dport.retired()
                except cm.OrderError as failure:
                    self.error(f"retire: {failure}")

    def _request_equal(self):
        try:
            self.dport.compared()
        except cm.OrderError as failure:
            self.error(f"trail request: {failure}")

    def _check_restore(self, rollback):
        """Restored state and restart PC against the model's checkpoint."""
        self.staged = []
        expected = self.model.shadow
        wrong = [(index, value, expected[index]) for index, value in rollback.restored.items()
                 if value != expected[index]]
        if len(rollback.restored) != self.config.nstate:
            self.error(f"{len(rollback.restored)} entries restored, NSTATE is "
                       f"{self.config.nstate}")
        if wrong:
            self.error("restored entries differ from the model: " + ", ".join(
                f"[{index}] 0x{value:08x} model 0x{model:08x}" for index, value, model in wrong[:6]))
        if rollback.restart_pc != self.model.checkpoint_pc:
            self.error(f"restart at 0x{rollback.restart_pc:08x}, model checkpoint "
                       f"0x{self.model.checkpoint_pc:08x}")

    def _check_skew(self, sample):
        """The trail core sees the lead's inputs exactly SKEW cycles later.

        A cycle is checked four cycles late, once it is known that no flag,
        flush or fatal stop fell between the two cycles compared, because the
        readies of both cores drop from the flag on."""
        skew = self.config.skew
        quiet = self.compare_active and not sample.lead_in.flush and not sample.fatal
        self.skew_history.append((sample.cycle, sample.lead_in, sample.trail_in, quiet))
        late = 4
        if len(self.skew_history) < late + skew + 1:
            return
        window = list(self.skew_history)[-(late + skew + 1):]
        if not all(entry[3] for entry in window):
            return
        then, now = window[0][1], window[skew][2]
        fields = ["fetch_req_ready", "fetch_rsp_valid", "data_req_ready", "data_rsp_valid",
                  "irq", "aux_in"]
        if then.fetch_rsp_valid:
            fields += ["fetch_rsp_data", "fetch_rsp_error"]
        if then.data_rsp_valid:
            fields += ["data_rsp_rdata", "data_rsp_error"]
        wrong = [name for name in fields if getattr(now, name) != getattr(then, name)]
        if wrong:
            self.error(f"trail inputs of cycle {window[skew][0]} differ from the lead's of "
                       f"cycle {window[0][0]}: " + ", ".join(
                           f"{name} {getattr(now, name):#x}/{getattr(then, name):#x}"
                           for name in wrong))

    @property
    def dport(self):
        return self.model.dport

    async def program_windows(self, lock=False):
        """Memory windows of the checker set to those of the system model."""
        for index, (base, mask) in enumerate(self.system.windows):
            await self.write_checked(cm.MEM_MASK + cm.WINDOW_STRIDE * index, mask)
            await self.write_checked(cm.MEM_BASE + cm.WINDOW_STRIDE * index, base | 1)
        if lock:
            await self.write_checked(cm.LOCK, 1)

    def last_restart_cycle(self, core):
        cycles = self.restart_cycles[core]
        return cycles[-1][0] if cycles else 0

    def _issue(self, bus, cycle, request):
        if bus != "data" or not self.track_order:
            return

        def issue(request=dict(request), cycle=cycle):
            try:
                self.dport.issue(request["addr"], request["write"], request["be"],
                                 request["wdata"])
            except cm.OrderError as failure:
                self.error(f"system data request presented at {cycle}: {failure}")
        self.delayed_issue.append((cycle, issue))

    # -------------------------------------------------------------------------
    # Helpers for tests
    # -------------------------------------------------------------------------

    def flip_once(self, core, group, bit, when):
        """Flip one payload bit of a core's group while when(cycle, out) holds, once.

        For a request the flip lasts from its first valid cycle until it is
        taken, for a retire beat or the aux outputs one cycle."""
        state = {"cycle": None, "done": False}

        def predicate(cycle, out):
            if state["done"]:
                return False
            if state["cycle"] is not None:
                if group in (cm.FETCH, cm.DATA) and group_valid(out, group):
                    return True
                state["done"] = True
                return False
            if when(cycle, out) and group_valid(out, group):
                state["cycle"] = cycle
                if group in (cm.RETIRE, cm.AUX):
                    state["done"] = True
                return True
            return False

        self.flips.append((core, group, bit, predicate))
        return state

    def flip_always(self, core, group, bit):
        self.flips.append((core, group, bit, lambda cycle, out: group_valid(out, group)))

    def running(self):
        return self.compare_active

    def done(self):
        cores = [core for core in (self.lead, self.trail) if core is not None]
        return all(getattr(core, "idle", False) for core in cores)


async def start_bench(dut, ops=(), windows=True, lock=False, core_options=None, **options):
    """Bench with a scripted core pair, started and running."""
    config = options.pop("config", None) or config_from_env()
    core_options = dict(core_options or {})
    lead = ScriptCore(ops, config.nstate, config.state_reset, config.aux_out_w, name="lead",
                      **core_options)
    trail = ScriptCore(ops, config.nstate, config.state_reset, config.aux_out_w, name="trail",
                       **core_options)
    bench = Bench(dut, config=config, lead=lead, trail=trail, **options)
    await bench.start()
    if windows:
        await bench.program_windows(lock)
    return bench


def reference(bench, ops):
    """Fault-free run of a script on a fresh system like the bench's."""
    system = System(windows=bench.system.windows)
    return run_script(ops, system, bench.config.nstate, bench.config.state_reset)


def check_run(bench, ops, fatal=False):
    """System events and final state against the fault-free run of the script.

    A run that ends fatal must have put a prefix of the fault-free events on
    the system data bus."""
    expected = reference(bench, ops)
    if fatal:
        if bench.sys_events != expected.events[:len(bench.sys_events)]:
            bench.error(f"system events {bench.sys_events} are not a prefix of "
                        f"{expected.events}")
    else:
        if bench.sys_events != expected.events:
            bench.error(f"system events {bench.sys_events}, fault-free {expected.events}")
        for core in (bench.lead, bench.trail):
            if core.arch != expected.state:
                wrong = [index for index, (got, want) in enumerate(zip(core.arch, expected.state))
                         if got != want]
                bench.error(f"{core.name} final state differs in entries {wrong[:8]}")
    bench.check()


async def finish(bench, limit=6000):
    """Run until the script ends or the checker stops, then 20 cycles more."""
    await bench.until(lambda: bench.done() or bench.samples[-1].fatal, limit, "script end")
    await bench.cycles(20)
