# =============================================================================
# gls_watch.py : output watch and summary of gate-level runs
# =============================================================================

import hashlib
import json

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

SUMMARY = "gls_summary.json"


# -----------------------------------------------------------------------------
# Output watch
# -----------------------------------------------------------------------------

class OutputWatch:
    """Control outputs known at every clk_i edge after reset, and a per-cycle trace."""

    def __init__(self, dut, controls, levels=(), payloads=None):
        self.dut = dut
        self.controls = [(name, getattr(dut, name)) for name in controls]
        self.levels = [(name, getattr(dut, name)) for name in levels]
        self.payloads = {name: [getattr(dut, field) for field in fields]
                         for name, fields in (payloads or {}).items()}
        self.edges = 0
        self.checks = 0
        self.release_edge = None
        self.unknown_in_reset = {}
        self.unknown = []
        self.trace = []
        self.tasks = [cocotb.start_soon(self._edges()), cocotb.start_soon(self._trace())]

    async def _edges(self):
        clock = self.dut.clk_i
        while True:
            await clock.value_change
            await ReadOnly()
            rising = clock.value == 1
            if rising:
                self.edges += 1
            if self.dut.rst_ni.value == 1 and rising and self.release_edge is None:
                self.release_edge = self.edges
            for name, handle in self.controls:
                if handle.value.is_resolvable:
                    continue
                if self.release_edge is None:
                    self.unknown_in_reset[name] = self.edges
                else:
                    self.unknown.append((get_sim_time("ps"), name, str(handle.value)))
            if self.release_edge is not None:
                self.checks += 1

    async def _trace(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if self.release_edge is None:
                continue
            entry = [str(handle.value) for _, handle in self.controls + self.levels]
            for name, handle in self.controls:
                if name in self.payloads and handle.value.is_resolvable and int(handle.value):
                    entry += [str(field.value) for field in self.payloads[name]]
            if dut.psel_i.value == 1 and dut.penable_i.value == 1 and \
                    dut.pready_o.value == 1 and dut.pwrite_i.value == 0:
                entry.append(str(dut.prdata_o.value))
            self.trace.append(" ".join(entry))

    def check_known(self):
        unknown = [name for name, handle in self.controls if not handle.value.is_resolvable]
        assert not unknown, f"control outputs unknown after reset: {unknown}"

    def stop(self):
        for task in self.tasks:
            task.cancel()
        assert self.release_edge is not None, "rst_ni never rose"
        assert not self.unknown, f"{len(self.unknown)} unknown control output samples after " \
            f"reset, first {self.unknown[0]}"


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

def write_summary(watch, results):
    """Summary for run_gls.py, with the trace last because it is long."""
    trace = watch.trace
    summary = {
        "cycles": watch.edges,
        "cycles_after_reset": watch.edges - watch.release_edge,
        "checked_edges": watch.checks,
        "unknown_after_reset": len(watch.unknown),
        "unknown_in_reset": watch.unknown_in_reset,
        "control_outputs": [name for name, _ in watch.controls],
        **results,
        "trace_cycles": len(trace),
        "trace_digest": hashlib.sha256("\n".join(trace).encode()).hexdigest(),
        "sim_time_ps": get_sim_time("ps"),
        "trace": trace,
    }
    with open(SUMMARY, "w") as record:
        json.dump(summary, record, indent=1)
    return summary
