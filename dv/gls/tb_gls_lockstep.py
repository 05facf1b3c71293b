# =============================================================================
# tb_gls_lockstep.py : lockstep gate-level run with one rollback
# =============================================================================

import cocotb

from gls_watch import OutputWatch, write_summary
from ls_env import GROUP_RETIRE, TRAIL, BusConfig, LockstepEnv
from model.lockstep import progen
from model.lockstep.core import DATA_BASE

SEED = 0x6150
PROGRAM = "smoke"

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
# Test
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_gate_level_rollback(dut):
    """A fault-free program with one INJECT flip, rolled back and run to the end."""
    nstate = 1 << len(dut.lead_retire_index_i)
    program = progen.load_case(PROGRAM, nstate)
    watch = OutputWatch(dut, CONTROL_OUTPUTS, LEVEL_OUTPUTS, PAYLOADS)

    # The synthesized build keeps the default STATE_RESET of zeros
    env = LockstepEnv(dut, program, seed=SEED, state_reset=[0] * nstate,
                      fetch_bus=BusConfig(0.75, (1, 4)), data_bus=BusConfig(0.75, (1, 4)))
    await env.start()
    watch.check_known()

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
    summary = write_summary(watch, {
        "program": PROGRAM,
        "rollbacks": result.rollbacks,
        "events": [list(event) for event in result.events],
        "steps": [list(step) for step in result.steps],
        "registers": registers,
    })
    dut._log.info("gate-level run: %d cycles, %d after reset, %d bus events, one rollback",
                  summary["cycles"], summary["cycles_after_reset"], len(result.events))
