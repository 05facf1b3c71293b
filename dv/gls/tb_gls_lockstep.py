# =============================================================================
# tb_gls_lockstep.py : lockstep gate-level run with one rollback
# =============================================================================

import hashlib
import json

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb.utils import get_sim_time

from ls_env import GROUP_RETIRE, TRAIL, BusConfig, LockstepEnv
from model.lockstep import progen
from model.lockstep.core import DATA_BASE

SEED = 0x6150
PROGRAM = "smoke"
SUMMARY = "gls_summary.json"

# Outputs that must be known from the end of reset on
CONTROL_OUTPUTS = tuple(f"{core}_{name}_o" for core in ("lead", "trail")
                        for name in ("fetch_req_ready", "data_req_ready", "fetch_rsp_valid",
                                     "data_rsp_valid", "flush", "restore_valid", "restart")) + \
    ("sys_fetch_req_valid_o", "sys_data_req_valid_o", "fatal_o", "irq_o", "pready_o",
     "pslverr_o")

# Outputs traced in every cycle, and payloads traced while their valid is high
LEVEL_OUTPUTS = tuple(f"{core}_{name}_o" for core in ("lead", "trail")
                      for name in ("irq", "aux_in"))
PAYLOADS = {
    "sys_fetch_req_valid_o": ("sys_fetch_req_addr_o",),
    "sys_data_req_valid_o": ("sys_data_req_addr_o", "sys_data_req_write_o", "sys_data_req_be_o",
                             "sys_data_req_wdata_o"),
    **{f"{core}_fetch_rsp_valid_o": (f"{core}_fetch_rsp_data_o", f"{core}_fetch_rsp_error_o")
       for core in ("lead", "trail")},
    **{f"{core}_data_rsp_valid_o": (f"{core}_data_rsp_rdata_o", f"{core}_data_rsp_error_o")
       for core in ("lead", "trail")},
    **{f"{core}_restore_valid_o": (f"{core}_restore_index_o", f"{core}_restore_data_o")
       for core in ("lead", "trail")},
    **{f"{core}_restart_o": (f"{core}_restart_pc_o",) for core in ("lead", "trail")},
}

REGISTERS = ("CAUSE", "STATUS", "COUNT_ROLLBACK", "COUNT_MISMATCH", "COUNT_INSTR",
             "MISMATCH_GROUP", "MISMATCH_PC", "CHECKPOINT_PC")
CAUSE_ROLLBACK = 1 << 4


# -----------------------------------------------------------------------------
# Output watch
# -----------------------------------------------------------------------------

class OutputWatch:
    """Control outputs known at every clk_i edge after reset, and a per-cycle trace."""

    def __init__(self, dut):
        self.dut = dut
        self.controls = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
        self.levels = [(name, getattr(dut, name)) for name in LEVEL_OUTPUTS]
        self.payloads = {name: [getattr(dut, field) for field in fields]
                         for name, fields in PAYLOADS.items()}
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
            in_reset = self.dut.rst_ni.value != 1
            if not in_reset and rising and self.release_edge is None:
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
        def text(handle):
            return str(handle.value)

        while True:
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            if self.release_edge is None:
                continue
            entry = [text(handle) for _, handle in self.controls + self.levels]
            for name, handle in self.controls:
                if name in self.payloads and handle.value.is_resolvable and int(handle.value):
                    entry += [text(field) for field in self.payloads[name]]
            if self.dut.psel_i.value == 1 and self.dut.penable_i.value == 1 and \
                    self.dut.pready_o.value == 1 and self.dut.pwrite_i.value == 0:
                entry.append(text(self.dut.prdata_o))
            self.trace.append(" ".join(entry))

    def stop(self):
        for task in self.tasks:
            task.cancel()
        assert self.release_edge is not None, "rst_ni never rose"
        assert not self.unknown, f"{len(self.unknown)} unknown control output samples after " \
            f"reset, first {self.unknown[0]}"


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_gate_level_rollback(dut):
    """A fault-free program with one INJECT flip, rolled back and run to the end."""
    nstate = 1 << len(dut.lead_retire_index_i)
    program = progen.load_case(PROGRAM, nstate)
    watch = OutputWatch(dut)

    # The synthesized build keeps the default STATE_RESET of zeros
    env = LockstepEnv(dut, program, seed=SEED, state_reset=[0] * nstate,
                      fetch_bus=BusConfig(0.75, (1, 4)), data_bus=BusConfig(0.75, (1, 4)))
    await env.start()
    known = [name for name, handle in watch.controls if handle.value.is_resolvable]
    assert len(known) == len(watch.controls), "control outputs unknown after reset"

    # One flip of a trail retire beat after the last device read of the program
    await env.run(until=lambda env: any(event[1] == DATA_BASE + 8 for event in env.events))
    await env.arm_inject(TRAIL, GROUP_RETIRE, 3)
    result = await env.run()
    env.check_oracle(result)
    assert result.rollbacks == 1, f"{result.rollbacks} rollbacks, one expected"

    registers = {name: await env.read(name) for name in REGISTERS}
    assert registers["COUNT_ROLLBACK"] == 1 and registers["COUNT_MISMATCH"] == 1, \
        f"counters after one rollback: {registers}"
    assert registers["MISMATCH_GROUP"] == 1 << GROUP_RETIRE, \
        f"MISMATCH_GROUP 0x{registers['MISMATCH_GROUP']:x}, the retire group expected"
    assert registers["CAUSE"] & (CAUSE_ROLLBACK | 1 << GROUP_RETIRE) == \
        CAUSE_ROLLBACK | 1 << GROUP_RETIRE and not registers["CAUSE"] >> 8 & 1, \
        f"CAUSE 0x{registers['CAUSE']:x} after one rollback"

    await env.cycles(4)
    env.stop()
    watch.stop()
    trace = watch.trace
    summary = {
        "program": PROGRAM,
        "cycles": watch.edges,
        "cycles_after_reset": watch.edges - watch.release_edge,
        "checked_edges": watch.checks,
        "unknown_after_reset": len(watch.unknown),
        "unknown_in_reset": watch.unknown_in_reset,
        "control_outputs": list(CONTROL_OUTPUTS),
        "rollbacks": result.rollbacks,
        "events": [list(event) for event in result.events],
        "steps": [list(step) for step in result.steps],
        "registers": registers,
        "trace_cycles": len(trace),
        "trace_digest": hashlib.sha256("\n".join(trace).encode()).hexdigest(),
        "sim_time_ps": get_sim_time("ps"),
        "trace": trace,
    }
    with open(SUMMARY, "w") as record:
        json.dump(summary, record, indent=1)
    dut._log.info("gate-level run: %d cycles, %d after reset, %d bus events, one rollback",
                  summary["cycles"], summary["cycles_after_reset"], len(result.events))
