# =============================================================================
# tb_ls_run.py : fault-free runs of the lockstep top against the golden executor
# =============================================================================

import os
import random

import cocotb

from ls_env import BusConfig, LockstepEnv
from model.lockstep import core, progen

# Fixed seeds of the constrained-random runs, overridable for exploration,
# e.g. TKS_LS_SEEDS=0x10,0x11
SEEDS = [int(seed, 0) for seed in
         os.environ.get("TKS_LS_SEEDS", "0xA11CE,0xB0B,0xC0FFEE,0xD1CE,0xE66,0xF00D,0x1EAF,"
                        "0x2B1D").split(",")]
BLOCKS = int(os.environ.get("TKS_LS_BLOCKS", "60"))
# Reads and writes of an unmapped address, answered with an error by the system
ERROR_WEIGHTS = {"load_error": 1, "store_error": 1}


def random_buses(seed):
    """Backpressure and response delays drawn per run, from none to heavy."""
    draw = random.Random(seed ^ 0xB05)
    buses = []
    for _ in range(2):
        ready = draw.choice((1.0, 0.8, 0.5, 0.3))
        low = draw.choice((1, 1, 2))
        buses.append(BusConfig(ready, (low, low + draw.choice((0, 2, 6, 12)))))
    return buses


async def run_oracle(dut, program, **options):
    env = LockstepEnv(dut, program, **options)
    await env.start()
    result = await env.run()
    env.check_oracle(result)
    dut._log.info("%s: %d cycles, %d bus events, rollbacks %d", program.meta.get("name"),
                  result.cycles, len(result.events), result.rollbacks)
    return env, result


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_directed_cases(dut):
    """Every directed program, fault-free, with moderate backpressure."""
    for number, name in enumerate(progen.case_names()):
        nstate = 1 << len(dut.lead_retire_index_i)
        program = progen.load_case(name, nstate)
        env, result = await run_oracle(dut, program, seed=0x100 + number)
        assert result.rollbacks == 0, f"{name}: rollback in a fault-free run"


@cocotb.test()
async def test_random_programs(dut):
    """Constrained-random programs, random timing, backpressure and delays on both buses."""
    nstate = 1 << len(dut.lead_retire_index_i)
    for seed in SEEDS:
        program = progen.random_program(seed, nstate, blocks=BLOCKS,
                                        irq_width=len(dut.irq_i), aux_width=len(dut.aux_i),
                                        weights=ERROR_WEIGHTS)
        fetch_bus, data_bus = random_buses(seed)
        env, result = await run_oracle(dut, program, seed=seed, fetch_bus=fetch_bus,
                                       data_bus=data_bus)
        assert result.rollbacks == 0, f"seed 0x{seed:x}: rollback in a fault-free run"
        await check_bus_errors(env, result)


async def check_bus_errors(env, result):
    """A write that the system answered with an error is in CAUSE.BUS_ERROR and BUS_ERR_ADDR."""
    failed = [event for event in result.events if event[0] == "write"
              and not env.system.has_memory(event[1])
              and not core.DEVICE_BASE <= event[1] < core.DEVICE_BASE + core.DEVICE_SIZE]
    cause = await env.read("CAUSE")
    if not failed:
        assert not cause >> 7 & 1, "CAUSE.BUS_ERROR set without a failed write"
        return
    assert cause >> 7 & 1, "CAUSE.BUS_ERROR clear after a failed write"
    address = await env.read("BUS_ERR_ADDR")
    assert address == failed[-1][1], \
        f"BUS_ERR_ADDR 0x{address:08x}, last failed write 0x{failed[-1][1]:08x}"
    assert int(env.dut.irq_o.value), "irq_o low with CAUSE.BUS_ERROR set"


@cocotb.test()
async def test_full_speed(dut):
    """No backpressure, one-cycle answers and a core without bubbles."""
    nstate = 1 << len(dut.lead_retire_index_i)
    program = progen.load_case("store_burst", nstate)
    env = LockstepEnv(dut, program, seed=7, timing=core.Timing.fast(),
                      fetch_bus=BusConfig(1.0, (1, 1)), data_bus=BusConfig(1.0, (1, 1)))
    await env.start()
    result = await env.run()
    env.check_oracle(result)
