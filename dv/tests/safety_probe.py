# =============================================================================
# safety_probe.py : trip latency and pin timing probes
# =============================================================================

import math

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model.scu.regs_model import LATENCY_LIMIT
from safety_apb import LevelMonitor, now_ps, resolve
from tb_env import SYS_PERIOD_PS

LATENCY_RESULTS = []


def pins_low(dut):
    return resolve(dut.brake_en_o) == 0 and resolve(dut.chain_en_o) == 0


class LatencyProbe:
    """Records clk_sys edge times until all four pins read low after an edge."""

    def __init__(self, dut, limit=4000):
        self.dut = dut
        self.limit = limit
        self.times = []
        self.low_time = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        self.energized = not pins_low(self.dut)
        for _ in range(self.limit):
            await RisingEdge(self.dut.clk_sys_i)
            await ReadOnly()
            self.times.append(now_ps())
            if pins_low(self.dut):
                self.low_time = self.times[-1]
                return

    async def wait(self):
        await self.task
        if not self.energized:
            raise AssertionError("pins were not energized when the probe started")
        # leave the read-only phase the probe ended in
        await Timer(1, unit="ps")
        if self.low_time is None:
            raise AssertionError(f"pins still energized {self.limit} clk_sys cycles later")

    def latency(self, event_time):
        return sum(1 for time in self.times if time > event_time)


def report_latency(name, cycles, limit=LATENCY_LIMIT, note=""):
    """Print a latency figure and check it against the limit."""
    verdict = "ok" if cycles <= limit else "OVER"
    line = f"LATENCY {name:<34} {cycles:>5} clk_sys cycles (limit {limit}) {verdict} {note}"
    print(line)
    cocotb.log.info(line)
    LATENCY_RESULTS.append((name, cycles, limit))
    assert cycles <= limit, line


def cycles_between(start_ps, end_ps, period_ps=SYS_PERIOD_PS):
    """Nominal clk_sys cycles from an event to the first edge at or after end_ps."""
    return math.ceil((end_ps - start_ps) / period_ps)


class PinWatch:
    """Times at which the pins fall and sys_rst_req_o changes."""

    def __init__(self, dut):
        self.dut = dut
        self.pins = LevelMonitor([dut.brake_en_o, dut.chain_en_o], lambda: not pins_low(dut))
        self.request = LevelMonitor([dut.sys_rst_req_o], lambda: resolve(dut.sys_rst_req_o) == 1)

    def stop(self):
        self.pins.stop()
        self.request.stop()


async def wait_ps(time_ps):
    await Timer(time_ps, unit="ps")
