# =============================================================================
# tb_ls_cover.py : directed lockstep tests for rare checker states
# =============================================================================

import os

import cocotb
from cocotb.handle import Force, Release

from ls_check_bench import Bench, check_run, config_from_env, finish as finish_script, start_bench
from ls_check_script import pad as script_pad, ScriptCore
from ls_check_upset import Upset, handle
from model.lockstep import checker_model as cm

MASK32 = cm.MASK32
WIDE = {"fetch_depth": 8, "data_depth": 4, "rob_depth": 12}
REPORT = (cm.CAUSE, cm.STATUS, cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.COUNT_CORRECTED,
          cm.MISMATCH_GROUP, cm.CHECKPOINT_PC, cm.COUNT_INSTR, cm.INJECT)
COUNTERS = (cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.COUNT_CORRECTED, cm.COUNT_INSTR)

# The pytest entry runs this module on the build with forceable diff vectors
FORCEABLE = os.environ.get("TKS_LS_FORCEABLE") == "1"


def pad(count, index=24):
    return script_pad(count, index, 0x700)


async def finish(bench, limit=4000):
    await finish_script(bench, limit)


async def report(bench, addrs=REPORT):
    for addr in addrs:
        await bench.read_checked(addr)


def rollback_later(bench, delay):
    start = bench.cycle + delay
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle >= start)


# -----------------------------------------------------------------------------
# INJECT written while a request flip waits
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_inject_while_request_flip_waits(dut):
    """A lead fetch flip that waits for the system's ready keeps going, and an INJECT
    written meanwhile waits for it and flips its own beat after the restart."""
    ops = pad(240)
    stall_cycles = 16
    stall = {"armed": None, "from": None}

    # Ready drops in the first armed cycle with a lead fetch, so the flip
    # starts on a fresh request that the system does not take
    def fetch_ready(cycle):
        if (stall["from"] is None and stall["armed"] is not None and cycle >= stall["armed"]
                and bench.lead.outputs().fetch_req_valid):
            stall["from"] = cycle
        return not (stall["from"] is not None and cycle < stall["from"] + stall_cycles)

    bench = await start_bench(dut, ops=ops, core_options=WIDE, fetch_ready=fetch_ready)
    await bench.until(bench.running, 400, "restart")
    await bench.cycles(10)

    flip_bit = 2
    seen = {}

    def watch(bench, sample):
        if sample.cycle == stall["from"]:
            seen["lead"] = sample.lead_out.fetch_req_addr
            seen["system"] = sample.fetch["addr"] if sample.fetch["valid"] else None

    bench.hooks_sample.append(watch)
    bench.expect_groups = 1 << cm.FETCH
    await bench.write_checked(cm.INJECT, 1 | cm.FETCH << 2 | flip_bit << 8)

    # ARM takes effect two cycles after the access phase
    stall["armed"] = bench.apb_log[-1][0] + 2
    await bench.until(lambda: "lead" in seen, 100, "lead fetch under the stall")
    if seen["system"] != seen["lead"] ^ 1 << flip_bit:
        bench.error(f"system fetch 0x{seen['system'] or 0:08x} in the first stall cycle, "
                    f"lead 0x{seen['lead']:08x} with bit {flip_bit} flipped expected")

    await bench.write_checked(cm.INJECT, 1 | 1 << 1 | cm.AUX << 2 | 1 << 8)
    await bench.read_checked(cm.STATUS, mask=1 << 9)
    await bench.until(lambda: bench.rollbacks, 600, "rollback of the fetch flip")
    bench.expect_groups = 1 << cm.AUX
    await bench.until(lambda: len(bench.rollbacks) > 1, 600, "rollback of the second INJECT")
    bench.model.inject_applied()
    await finish(bench)
    await report(bench)
    bench.stop()
    check_run(bench, ops)


# -----------------------------------------------------------------------------
# Fatal cause in the first RESTART cycle
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_fatal_in_first_restart_cycle(dut):
    """Comparators that disagree in the last RESTORE cycle end the rollback fatal COMPARE
    in the cycle of the lead restart, and the trail core is never restarted."""
    assert FORCEABLE, "this test needs the build with forceable comparator diff vectors"
    ops = pad(120)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    last_entry = bench.config.nstate - 1
    target = handle(dut, "u_compare.u_aux_a")._id("diff[0:0]", extended=False)
    forced = {"cycle": None}

    # One comparator bit stuck at differ for exactly the last RESTORE cycle
    def force(bench, sample):
        if (forced["cycle"] is None and sample.lead_in.restore_valid
                and sample.lead_in.restore_index == last_entry):
            target.value = Force(1)
            forced["cycle"] = sample.cycle
            bench.expect_fatal = cm.COMPARE
        elif forced["cycle"] is not None and sample.cycle == forced["cycle"] + 1:
            target.value = Release()

    bench.hooks_sample.append(force)
    rollback_later(bench, 10)
    await bench.until(lambda: bench.samples[-1].fatal, 600, "fatal COMPARE")
    await bench.cycles(2 * bench.config.skew + 8)

    restart = forced["cycle"] + 1
    lead = [cycle for cycle, _ in bench.restart_cycles["lead"]]
    trail = [cycle for cycle, _ in bench.restart_cycles["trail"]]
    if lead[-1] != restart:
        bench.error(f"lead restart at {lead[-1]}, expected {restart} after the last restore")
    if bench.fatal_cycle != restart + 1:
        bench.error(f"fatal_o rose at {bench.fatal_cycle}, expected {restart + 1}")
    if trail[-1] >= restart:
        bench.error(f"trail core restarted at {trail[-1]} after the fatal cause")
    await report(bench)
    bench.stop()
    check_run(bench, ops, fatal=True)


# -----------------------------------------------------------------------------
# Counter limits
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_counters_saturate_and_wrap(dut):
    """Counters preloaded near their limit: COUNT_ROLLBACK, COUNT_MISMATCH and
    COUNT_CORRECTED saturate, COUNT_CORRECTED also when it advances by two in one cycle,
    and COUNT_INSTR wraps."""
    config = config_from_env()
    ops = pad(80)
    cores = [ScriptCore(ops, config.nstate, config.state_reset, config.aux_out_w, name=name,
                        **WIDE) for name in ("lead", "trail")]
    bench = Bench(dut, config=config, lead=cores[0], trail=cores[1])
    await bench.start()

    # Preload in START, while nothing is counted
    preload = {cm.COUNT_ROLLBACK: MASK32, cm.COUNT_MISMATCH: MASK32,
               cm.COUNT_CORRECTED: MASK32 - 1, cm.COUNT_INSTR: MASK32 - 3}
    placed = {}

    def deposit(bench, sample):
        if placed or sample.reset:
            return
        value = 0
        for position, addr in enumerate(reversed(COUNTERS)):
            value |= preload[addr] << (32 * position)
        handle(bench.dut, "u_recovery.counters_q").value = value
        placed["cycle"] = sample.cycle

    bench.hooks_sample.append(deposit)
    await bench.until(lambda: placed, 8, "counter preload")
    model = bench.model
    model.count_rollback = preload[cm.COUNT_ROLLBACK]
    model.count_mismatch = preload[cm.COUNT_MISMATCH]
    model.count_corrected = preload[cm.COUNT_CORRECTED]
    model.count_instr = preload[cm.COUNT_INSTR]
    if model.step != cm.START:
        bench.error("the preload missed the START step")
    await bench.program_windows()
    await report(bench, COUNTERS)

    # The last restored word and the checkpoint PC are both corrected in
    # the last RESTORE cycle
    await bench.until(bench.running, 400, "restart")
    Upset(bench, f"u_checkpoint.u_shadow.mem_q[{config.nstate - 1}]", None,
          lambda bench, raw, width: [7], entries=1, after=bench.cycle)
    rollback_later(bench, 10)
    await bench.until(lambda: bench.current is not None and bench.current.restore_first,
                      400, "restore step")
    pc_upset = Upset(bench, "u_checkpoint.checkpoint_pc_q", None,
                     lambda bench, raw, width: [2], entries=1, after=bench.cycle)
    await finish(bench)
    if pc_upset.cycle is None or len(bench.rollbacks) != 1:
        bench.error(f"{len(bench.rollbacks)} rollbacks, checkpoint PC upset at {pc_upset.cycle}")
    model.corrected(2)
    await report(bench)
    bench.stop()
    check_run(bench, ops)
