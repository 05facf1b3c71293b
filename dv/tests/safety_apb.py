# =============================================================================
# safety_apb.py : cycle-exact APB driver and clock-edge monitors
# =============================================================================

import bisect
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from model.scu.regs_model import BRIDGE_PERFORM_EDGE

ACCESS_LIMIT = 4000
REFERENCE_BASE = 0x800


def now_ps():
    return get_sim_time("ps")


def resolve(handle):
    """Integer value of a handle, with X and Z read as zero."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return int(str(value).replace("x", "0").replace("X", "0").replace("z", "0")
                   .replace("Z", "0"), 2)


# -----------------------------------------------------------------------------
# Reference clock edge counter
# -----------------------------------------------------------------------------

class EdgeCounter:
    """Counts rising edges of a clock and keeps their times."""

    def __init__(self, clock):
        self.clock = clock
        self.count = 0
        self.times = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            self.count += 1
            self.times.append(now_ps())

    def index_at(self, time_ps):
        """Index of the last edge at or before time_ps (0 when none)."""
        return bisect.bisect_right(self.times, time_ps)

    def time_of(self, index):
        return self.times[index - 1]

    async def wait_for(self, index):
        while self.count < index:
            await RisingEdge(self.clock)
        # let the counter task run in this time step
        while self.count < index:
            await Timer(1, unit="ps")

    def stop(self):
        self.task.cancel()

    def restart(self, edges_missed, period_ps):
        """Resume after a stretch in which edges were not watched."""
        last = self.times[-1] if self.times else 0
        for index in range(1, edges_missed + 1):
            self.times.append(last + index * period_ps)
        self.count += edges_missed
        self.task = cocotb.start_soon(self._run())


# -----------------------------------------------------------------------------
# Level change monitor
# -----------------------------------------------------------------------------

class LevelMonitor:
    """Records the times at which a condition on the DUT changes."""

    def __init__(self, signals, condition):
        self.condition = condition
        self.changes = []
        self.level = condition()
        self.tasks = [cocotb.start_soon(self._watch(signal)) for signal in signals]

    async def _watch(self, signal):
        while True:
            await signal.value_change
            level = self.condition()
            if level != self.level:
                self.level = level
                self.changes.append((now_ps(), level))

    def rises(self):
        return [time for time, level in self.changes if level]

    def falls(self):
        return [time for time, level in self.changes if not level]

    def stop(self):
        for task in self.tasks:
            task.cancel()


# -----------------------------------------------------------------------------
# APB driver
# -----------------------------------------------------------------------------

@dataclass
class ApbResult:
    addr: int
    write: bool
    data: int
    error: bool
    setup_time: int           # rising edge that ends the setup phase
    access_time: int          # rising edge that ends the first access-phase cycle
    end_time: int             # rising edge that completes the transfer
    wait_cycles: int
    perform_edge: int = None  # clk_ref edge of a bridged access, when counted


def check_idle_data(addr, write, error, rdata):
    """PRDATA is zero except when it completes an error-free read."""
    if (write or error) and rdata != 0:
        kind = "write" if write else "refused read"
        raise AssertionError(f"PRDATA 0x{rdata:08x} on a {kind} of 0x{addr:03x}")


class ApbDriver:
    """APB4 requester with exact phase timing and returned PSLVERR."""

    def __init__(self, dut, ref_edges=None):
        self.dut = dut
        self.clock = dut.clk_sys_i
        self.ref_edges = ref_edges
        self.period_ps = 3000

    def _idle(self):
        dut = self.dut
        dut.psel_i.value = 0
        dut.penable_i.value = 0

    async def access(self, addr, write=False, data=0, strobe=0xF, hold=False):
        """One transfer, setup phase in the next clk_sys cycle.

        Call it right after a clk_sys rising edge for exact timing. With hold the
        select stays high after completion, for a back-to-back transfer."""
        dut = self.dut
        dut.paddr_i.value = addr
        dut.pwrite_i.value = int(write)
        dut.pwdata_i.value = data & 0xFFFFFFFF if write else 0
        dut.pstrb_i.value = strobe if write else 0
        dut.pprot_i.value = 0
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        await RisingEdge(self.clock)
        setup_time = now_ps()
        dut.penable_i.value = 1

        # access phase
        wait_cycles = 0
        access_time = None
        while True:
            await FallingEdge(self.clock)
            ready = resolve(dut.pready_o)
            error = resolve(dut.pslverr_o)
            rdata = resolve(dut.prdata_o)
            await RisingEdge(self.clock)
            if access_time is None:
                access_time = now_ps()
            if ready:
                break
            wait_cycles += 1
            if wait_cycles > ACCESS_LIMIT:
                self._idle()
                raise AssertionError(f"APB access to 0x{addr:03x} hung for {ACCESS_LIMIT} cycles")
        if not hold:
            self._idle()
        check_idle_data(addr, write, error, rdata)
        result = ApbResult(addr, write, data if write else rdata, bool(error), setup_time,
                           access_time, now_ps(), wait_cycles)
        if self.ref_edges is not None and addr >= REFERENCE_BASE:
            result.perform_edge = self.ref_edges.index_at(access_time) + BRIDGE_PERFORM_EDGE
        return result

    async def write(self, addr, data, strobe=0xF):
        return await self.access(addr, True, data, strobe)

    async def begin(self, addr, write=False, data=0):
        """Drive a transfer up to the edge that ends its first access-phase cycle.

        The select stays high, so the transfer can be finished with complete() or
        cut by a reset."""
        dut = self.dut
        dut.paddr_i.value = addr
        dut.pwrite_i.value = int(write)
        dut.pwdata_i.value = data & 0xFFFFFFFF if write else 0
        dut.pstrb_i.value = 0xF if write else 0
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        await RisingEdge(self.clock)
        dut.penable_i.value = 1
        await FallingEdge(self.clock)
        ready = resolve(dut.pready_o)
        await RisingEdge(self.clock)
        access_time = now_ps()
        perform_edge = None
        if self.ref_edges is not None and addr >= REFERENCE_BASE:
            perform_edge = self.ref_edges.index_at(access_time) + BRIDGE_PERFORM_EDGE
        return access_time, perform_edge, bool(ready)

    async def complete(self, addr, write=False, data=0, access_time=None):
        """Finish a transfer started with begin() and return its result.

        Give access_time from begin() to have the wait cycles counted from it."""
        dut = self.dut
        wait_cycles = 1
        while True:
            await FallingEdge(self.clock)
            ready = resolve(dut.pready_o)
            error = resolve(dut.pslverr_o)
            rdata = resolve(dut.prdata_o)
            await RisingEdge(self.clock)
            if ready:
                break
            wait_cycles += 1
            if wait_cycles > ACCESS_LIMIT:
                self._idle()
                raise AssertionError(f"APB access to 0x{addr:03x} hung for {ACCESS_LIMIT} cycles")
        self._idle()
        check_idle_data(addr, write, error, rdata)
        if access_time is not None:
            wait_cycles = round((now_ps() - access_time) / self.period_ps)
        return ApbResult(addr, write, data if write else rdata, bool(error), None, access_time,
                         now_ps(), wait_cycles)

    def abort(self):
        self._idle()

    async def read(self, addr):
        return await self.access(addr, False)

    async def access_at_ref_edge(self, edge, addr, write=False, data=0):
        """Access the reference bank so that it is performed at clk_ref edge."""
        counter = self.ref_edges
        if counter.count > edge - 3:
            raise AssertionError(f"ref edge {edge} is too close, counter at {counter.count}")
        await counter.wait_for(edge - 3)
        await RisingEdge(self.clock)
        result = await self.access(addr, write, data)
        if result.perform_edge != edge:
            raise AssertionError(f"bridged access placed at ref edge {result.perform_edge}, "
                                 f"wanted {edge}")
        return result

    async def write_at_ref_edge(self, edge, addr, data):
        return await self.access_at_ref_edge(edge, addr, True, data)

    async def read_at_ref_edge(self, edge, addr):
        return await self.access_at_ref_edge(edge, addr)

