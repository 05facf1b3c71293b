# =============================================================================
# tb_ls_protect.py : upsets, self-test, drain time-out and recovery meetings
# =============================================================================

import os

import cocotb
from cocotb.handle import Force, Release

from ls_check_bench import check_run, finish as finish_script, start_bench
from ls_check_script import pad as script_pad, read, trap, write
from ls_check_upset import (StuckDiff, Upset, code_data_bit, find_field, handle, low_bit,
                            occupancy)
from model.lockstep import checker_model as cm
from model.lockstep.core import DATA_BASE, DEVICE_BASE

COUNTER = DEVICE_BASE + 0x20
SCRATCH = DEVICE_BASE + 0x00
WIDE = {"fetch_depth": 8, "data_depth": 4, "rob_depth": 12}
UNUSED = 30     # state entry the scripts never write
REPORT = (cm.CAUSE, cm.STATUS, cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.COUNT_CORRECTED,
          cm.MISMATCH_GROUP, cm.CHECKPOINT_PC, cm.COUNT_INSTR)
LIVE = (cm.CHECKPOINT_PC, cm.COUNT_INSTR)


def pad(count, index=24):
    return script_pad(count, index, 0x500)


async def finish(bench, limit=6000):
    await finish_script(bench, limit)


async def report(bench, addrs=REPORT):
    """Registers against the model. CHECKPOINT_PC and COUNT_INSTR move while the
    cores run, so they are read only once the script has ended or stopped."""
    stopped = bench.done() or bench.samples[-1].fatal
    for addr in addrs:
        if addr in LIVE and not stopped:
            continue
        await bench.read_checked(addr)


def expect_placed(bench, upset, what):
    if upset.cycle is None:
        bench.error(f"{what}: no occupied entry was found for the upset")
        return False
    return True


# -----------------------------------------------------------------------------
# Upsets with a rollback
# -----------------------------------------------------------------------------

def bit_at(position):
    """bits() for one entry bit, counted from the top when negative."""
    def bits(bench, raw, width):
        return [position % width]
    return bits


async def parity_rollback(dut, ops, path, valid, select=None, options=None,
                          positions=(0, -1, 17)):
    """One run per flipped bit position of an occupied entry, each rolled back."""
    for position in positions:
        bench = await start_bench(dut, ops=ops, core_options=WIDE, **(options or {}))
        await bench.until(bench.running, 400, "restart")
        bench.expect_parity = True
        upset = Upset(bench, path, valid, bit_at(position), select, after=bench.cycle)
        await finish(bench)
        if expect_placed(bench, upset, path):
            if len(bench.rollbacks) != 1:
                bench.error(f"{path} bit {upset.placed_bits}: {len(bench.rollbacks)} rollbacks "
                            f"after one upset")
            await report(bench)
        bench.stop()
        check_run(bench, ops)


@cocotb.test()
async def test_upset_request_stage(dut):
    ops = pad(4) + [write(DATA_BASE + 4 * n, n) for n in range(6)] + pad(8)
    await parity_rollback(dut, ops, "u_dport.stage_q[{i}]", "u_dport.stage_valid")


@cocotb.test()
async def test_upset_queue_not_committed(dut):
    ops = pad(4) + [write(DATA_BASE + 4 * n, n) for n in range(6)] + pad(8)

    def uncommitted(bench, sample, entry):
        return not occupancy(bench.dut, "u_dport.queue_committed") >> entry & 1

    await parity_rollback(dut, ops, "u_dport.queue_q[{i}]", "u_dport.queue_valid", uncommitted)


@cocotb.test()
async def test_upset_read_buffer(dut):
    ops = pad(4)
    slow = {}
    for number in range(4):
        first = DATA_BASE + 0x100 + 8 * number
        ops += [read(first, 8), write(DATA_BASE + 0x200 + 4 * number, number),
                read(first + 4, 9)] + pad(2)
        slow[first] = 4
    options = {"data_latency": lambda request: slow.get(request["addr"], 1)}
    await parity_rollback(dut, ops, "u_dport.rbuf_q[{i}]", "u_dport.rbuf_valid",
                          options=options)


@cocotb.test()
async def test_upset_queue_committed(dut):
    """A committed write on the bus with a flipped bit is fatal QUEUE and stays until taken."""
    ops = pad(4) + [write(DATA_BASE + 4 * n, n) for n in range(6)] + pad(8)
    hold = {"on": False}
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               data_ready=lambda cycle: not hold["on"])
    await bench.until(bench.running, 400, "restart")
    hold["on"] = True

    # The check gates only the first presentation, and an upset placed in that
    # cycle takes the write off the bus before the system samples it. The upset
    # therefore goes into the parity bit of the head once the system has seen
    # it for a full cycle, and the write must stay on the bus until taken.
    def committed_on_bus(bench, sample, entry):
        presented = bench.sys_presented["data"]
        return (entry == 0 and occupancy(bench.dut, "u_dport.queue_committed") & 1
                and bench.pending_data is not None and bench.pending_data["write"]
                and presented and presented[-1][0] < sample.cycle)

    def parity_bit(bench, raw, width):
        return [width - 1]

    bench.expect_fatal = cm.QUEUE
    upset = Upset(bench, "u_dport.queue_q[{i}]", "u_dport.queue_valid", parity_bit,
                  committed_on_bus, after=bench.cycle)
    await bench.until(lambda: upset.cycle is not None, 400, "committed queue entry")
    hold["on"] = False
    await finish(bench)
    if not bench.samples[-1].fatal:
        bench.error("fatal_o low after an upset in a committed queue entry")
    await report(bench)
    check_run(bench, ops, fatal=True)


@cocotb.test()
async def test_upset_held_fetch(dut):
    """A held fetch with a flipped bit sets PARITY, stays presented and starts nothing."""
    ops = pad(40)
    hold = {"from": None, "to": None}

    def ready(cycle):
        return not (hold["from"] is not None and hold["from"] <= cycle < hold["to"])

    bench = await start_bench(dut, ops=ops, core_options=WIDE, fetch_ready=ready)
    await bench.until(bench.running, 400, "restart")
    hold["from"], hold["to"] = bench.cycle + 2, bench.cycle + 60
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle >= hold["from"] + 4)
    upset = Upset(bench, "u_fetch.held_q", "u_fetch.held_valid", low_bit, entries=1,
                  after=bench.cycle)
    await finish(bench)
    if expect_placed(bench, upset, "held fetch"):
        bench.model.raise_events(cm.CAUSE_PARITY)
        if len(bench.rollbacks) != 1:
            bench.error(f"{len(bench.rollbacks)} rollbacks, the held fetch upset must add none")
        await report(bench)
    check_run(bench, ops)


# -----------------------------------------------------------------------------
# Staging, shadow state and checkpoint PC
# -----------------------------------------------------------------------------

TRAP_VALUES = [(21, 0x0BADF00D), (22, 0x13572468), (23, 0x2468ACE0), (1, 0x00000055)]


def staging_ops():
    return pad(6) + [trap(TRAP_VALUES)] + pad(30)


async def rollback_later(bench, delay=20, group=cm.AUX):
    """A trail aux flip some cycles on, to read the shadow state back."""
    start = bench.cycle + delay
    bench.flip_once(1, group, 0, lambda cycle, out: cycle >= start)


@cocotb.test()
async def test_upset_staging_data(dut):
    """A flipped data bit in a staged beat is corrected at the next restore read."""
    ops = staging_ops()
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    upset = Upset(bench, "u_checkpoint.staging_q[{i}]", "u_checkpoint.staging_valid",
                  code_data_bit(TRAP_VALUES[0][1], 5), after=bench.cycle)
    await bench.until(lambda: upset.cycle is not None, 400, "staged beat")
    await rollback_later(bench)
    await finish(bench)
    bench.model.corrected()
    await report(bench)
    check_run(bench, ops)


@cocotb.test()
async def test_upset_staging_index(dut):
    """A flipped index bit in a staged beat is fatal CHECKPOINT."""
    ops = staging_ops()
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    index, value = TRAP_VALUES[1]
    code = cm.secded_encode(value)
    index_width = (bench.config.nstate - 1).bit_length()

    def index_bit(bench, raw, width):
        data = find_field(raw, code, 39, width)
        if len(data) != 1:
            return None
        places = find_field(raw, index, index_width, width, avoid=[(data[0], data[0] + 39)])
        if len(places) != 1:
            cocotb.log.info(f"index field of 0x{raw:x} not unique: {places}")
            return None
        return [places[0]]

    bench.expect_fatal = cm.CHECKPOINT
    upset = Upset(bench, "u_checkpoint.staging_q[{i}]", "u_checkpoint.staging_valid",
                  index_bit, after=bench.cycle)
    await finish(bench)
    if expect_placed(bench, upset, "staging index"):
        if not bench.samples[-1].fatal:
            bench.error("fatal_o low after an index upset in staging")
        await report(bench)
    check_run(bench, ops, fatal=True)


async def shadow_upset(dut, bits, fatal):
    ops = pad(80)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    Upset(bench, f"u_checkpoint.u_shadow.mem_q[{UNUSED}]", None,
          lambda bench, raw, width: bits, entries=1, after=bench.cycle)
    bench.expect_fatal = cm.CHECKPOINT if fatal else None
    await rollback_later(bench, 10)
    await finish(bench)
    if not fatal:
        bench.model.corrected()
    await report(bench)
    check_run(bench, ops, fatal=fatal)


@cocotb.test()
async def test_upset_shadow_single(dut):
    await shadow_upset(dut, [7], fatal=False)


@cocotb.test()
async def test_upset_shadow_check_bit(dut):
    await shadow_upset(dut, [35], fatal=False)


@cocotb.test()
async def test_upset_shadow_double(dut):
    await shadow_upset(dut, [3, 17], fatal=True)


async def checkpoint_pc_upset(dut, bits, fatal):
    ops = pad(60)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    await rollback_later(bench, 10)
    await bench.until(lambda: bench.current is not None and bench.current.restore_first,
                      400, "restore step")
    bench.expect_fatal = cm.CHECKPOINT if fatal else None
    Upset(bench, "u_checkpoint.checkpoint_pc_q", None, lambda bench, raw, width: bits,
          entries=1, after=bench.cycle)
    await finish(bench)
    if not fatal:
        bench.model.corrected()

    # A double error leaves no value to compare CHECKPOINT_PC with
    await report(bench, REPORT if not fatal else tuple(addr for addr in REPORT
                                                       if addr != cm.CHECKPOINT_PC))
    check_run(bench, ops, fatal=fatal)


@cocotb.test()
async def test_upset_checkpoint_pc_single(dut):
    await checkpoint_pc_upset(dut, [2], fatal=False)


@cocotb.test()
async def test_upset_checkpoint_pc_double(dut):
    await checkpoint_pc_upset(dut, [2, 9], fatal=True)


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_selftest_pass_while_running(dut):
    """SELFTEST reaches PASS after its RUN cycle count, with no flag raised."""
    ops = pad(900)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    await bench.write_checked(cm.SELFTEST_REG, 1)
    started = bench.cycle
    cycles = bench.model.budgets.selftest_cycles
    passed = None
    while bench.cycle < started + cycles + 200:
        status = await bench.read(cm.STATUS)
        state = status >> 4 & 3
        if state == cm.ST_PASS:
            passed = bench.cycle
            break
        if state != cm.ST_RUNNING:
            bench.error(f"SELFTEST state {state} while running")
            break
    if passed is None:
        bench.error(f"SELFTEST not PASS {cycles + 200} cycles after START")
    elif passed - started < cycles:
        bench.error(f"SELFTEST PASS after {passed - started} cycles, the walk takes {cycles}")
    cocotb.log.info(f"self-test passed {passed - started if passed else None} cycles "
                    f"after START, {cycles} RUN cycles stated")
    bench.model.selftest_run_cycles(cycles)
    await report(bench)
    if bench.rollbacks:
        bench.error("the self-test raised a flag")
    await finish(bench, 4000)
    check_run(bench, ops)


# Runs in the build whose comparator diff vectors are forceable
FORCEABLE = os.environ.get("TKS_LS_FORCEABLE") == "1"
STUCK = [("u_aux_b", 0), ("u_data_a", cm.DATA_PAYLOAD_W), ("u_retire_b", 64)]


@cocotb.test(skip=not FORCEABLE)
async def test_selftest_fails_on_stuck_comparator(dut):
    """A diff bit forced to zero makes the self-test fatal SELFTEST."""
    ops = pad(900)
    for instance, bit in STUCK:
        bench = await start_bench(dut, ops=ops, core_options=WIDE)
        await bench.until(bench.running, 400, "restart")
        stuck = StuckDiff(bench, instance, bit)
        stuck.apply()
        bench.expect_fatal = cm.SELFTEST
        await bench.write_checked(cm.SELFTEST_REG, 1)
        started = bench.cycle
        await bench.until(lambda: bench.samples[-1].fatal,
                          2 * bench.model.budgets.selftest_cycles, f"fatal SELFTEST, {stuck.path}")
        cocotb.log.info(f"{stuck.path} stuck at 0: fatal {bench.cycle - started} cycles after "
                        f"START")
        stuck.release()
        await bench.cycles(8)
        await report(bench, (cm.CAUSE, cm.STATUS, cm.SELFTEST_REG, cm.COUNT_ROLLBACK))
        bench.stop()
        check_run(bench, ops, fatal=True)


@cocotb.test(skip=not FORCEABLE)
async def test_comparators_disagree(dut):
    """One comparator of a group sees a difference the other does not: fatal COMPARE,
    recorded also when a flag with rollback disabled (MISMATCH) meets it."""
    ops = pad(300)
    for rollback_en in (1, 0):
        bench = await start_bench(dut, ops=ops, core_options=WIDE)
        await bench.write_checked(cm.CTRL, rollback_en)
        await bench.until(bench.running, 400, "restart")
        await bench.cycles(20)
        target = handle(bench.dut, "u_compare.u_fetch_a")._id("diff[3:3]", extended=False)
        bench.expect_groups = 1 << cm.FETCH
        bench.expect_causes = (cm.COMPARE,)
        target.value = Force(1)
        await bench.until(lambda: bench.samples[-1].fatal, 40, "fatal COMPARE")
        target.value = Release()
        await bench.cycles(4)
        cocotb.log.info(f"ROLLBACK_EN {rollback_en}: model {bench.flag_outcome}, "
                        f"{cm.FATAL_NAMES[bench.model.fatal_cause]}")
        await report(bench, (cm.CAUSE, cm.STATUS, cm.COUNT_ROLLBACK))
        bench.stop()
        check_run(bench, ops, fatal=True)


# -----------------------------------------------------------------------------
# Drain time-out and meetings with a rollback
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_drain_timeout(dut):
    """A system that never answers makes DRAIN last past BUS_TIMEOUT: fatal TIMEOUT."""
    ops = pad(4) + [write(SCRATCH + 8, 0x99)] + pad(40)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    timeout = 64
    await bench.write_checked(cm.BUS_TIMEOUT, timeout)
    await bench.until(lambda: bench.data_bus.accepted, 600, "write accepted")
    bench.data_bus.hold = True
    bench.fetch_bus.hold = True
    bench.expect_fatal = cm.TIMEOUT
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: True)
    await bench.until(lambda: bench.samples[-1].fatal, 4 * timeout + 200, "fatal TIMEOUT")
    flush = bench.current.flush if bench.current else None
    measured = bench.fatal_cycle - flush if flush else None
    cocotb.log.info(f"flush at {flush}, fatal at {bench.fatal_cycle}, {measured} cycles")
    if measured is None or not timeout < measured <= timeout + 8:
        bench.error(f"fatal TIMEOUT {measured} cycles after the flush, BUS_TIMEOUT {timeout}")
    await report(bench, (cm.CAUSE, cm.STATUS, cm.COUNT_ROLLBACK))
    bench.check()


async def second_fault(dut, step, core, group):
    """A flip at the core side while the checker is in one recovery step."""
    ops = pad(8) + [write(DATA_BASE + 0x60, 1)] + pad(40)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    start = bench.cycle + 20
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle > start)

    def in_step(cycle, out):
        rollback = bench.current
        if rollback is None or rollback.flush is None:
            return False
        if step == "FLUSH":
            return cycle == rollback.flush
        if step == "DRAIN":
            return rollback.restore_first is None and cycle > rollback.flush
        if step == "RESTORE":
            return rollback.restore_first is not None and rollback.lead_restart is None
        return rollback.lead_restart is not None and cycle > rollback.lead_restart

    bench.flip_once(core, group, 1, in_step)
    await finish(bench)
    cocotb.log.info(f"second fault in {step} on core {core}: rollbacks "
                    f"{[(r.flush, r.lead_restart) for r in bench.rollbacks]}")
    await report(bench)
    bench.stop()
    check_run(bench, ops)


@cocotb.test()
async def test_second_fault_in_each_step(dut):
    for step in ("FLUSH", "DRAIN", "RESTORE", "RESTART"):
        for core in (0, 1):
            await second_fault(dut, step, core, cm.AUX)


@cocotb.test()
async def test_inject_through_rollback(dut):
    """INJECT armed before a rollback flips the first matching beat after the restart."""
    ops = pad(40) + [write(DATA_BASE + 0x70, 5)] + pad(20)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    await bench.write_checked(cm.INJECT, 1 | cm.DATA << 2 | 33 << 8)
    start = bench.cycle + 4
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle > start)
    await bench.until(lambda: bench.rollbacks, 600, "first rollback")
    await bench.read_checked(cm.STATUS, mask=1 << 9)
    bench.expect_groups = 1 << cm.DATA
    await bench.until(lambda: len(bench.rollbacks) > 1, 600, "rollback by INJECT")
    bench.model.inject_applied()
    await finish(bench)
    await report(bench, REPORT + (cm.INJECT,))
    check_run(bench, ops)
