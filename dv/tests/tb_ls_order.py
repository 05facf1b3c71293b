# =============================================================================
# tb_ls_order.py : data port ordering and meeting requests at the top level
# =============================================================================

import random

import cocotb

from ls_check_bench import check_run, config_from_env, finish as finish_script, start_bench
from ls_check_script import pad as script_pad, read, write
from model.lockstep import checker_model as cm
from model.lockstep.core import DATA_BASE, DEVICE_BASE

COUNTER = DEVICE_BASE + 0x20
SCRATCH = DEVICE_BASE + 0x00
WIDE = {"fetch_depth": 8, "data_depth": 4, "rob_depth": 12}


def pad(count, index=24):
    return script_pad(count, index, 0x300)


async def finish(bench, limit=6000):
    await finish_script(bench, limit)


def presented(bench, addr, write_flag=None):
    return [cycle for cycle, request in bench.sys_presented["data"]
            if request["addr"] == addr and (write_flag is None or request["write"] == write_flag)]


def accepted(bench, addr, write_flag=None):
    return [request["cycle"] for request in bench.data_bus.accepted
            if request["addr"] == addr and (write_flag is None
                                            or bool(request["write"]) == write_flag)]


# -----------------------------------------------------------------------------
# Ordering rules
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_read_waits_for_write_to_its_word(dut):
    word = DATA_BASE + 0x10
    ops = pad(4) + [write(word, 0x1234ABCD), read(word, 8)] + pad(8)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await finish(bench)
    write_taken = accepted(bench, word, True)
    read_shown = presented(bench, word, False)
    if not write_taken or not read_shown or read_shown[0] <= write_taken[0]:
        bench.error(f"read of its word presented at {read_shown}, write accepted {write_taken}")
    check_run(bench, ops)


@cocotb.test()
async def test_read_may_pass_write_to_other_word(dut):
    ops = pad(4) + [write(DATA_BASE + 0x10, 0x55), read(DATA_BASE + 0x20, 8)] + pad(8)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await finish(bench)
    first = [request["addr"] for _cycle, request in bench.sys_presented["data"]]
    cocotb.log.info(f"system order {[hex(addr) for addr in first]}")
    check_run(bench, ops)


@cocotb.test()
async def test_read_waits_for_older_device_read(dut):
    ops = pad(4) + [read(COUNTER, 8), read(DATA_BASE + 0x30, 9), read(SCRATCH + 4, 10),
                    read(DATA_BASE + 0x34, 11)] + pad(8)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await finish(bench)
    for device, memory in ((COUNTER, DATA_BASE + 0x30), (SCRATCH + 4, DATA_BASE + 0x34)):
        device_taken = accepted(bench, device)
        memory_shown = presented(bench, memory)
        if not device_taken or not memory_shown or memory_shown[0] <= device_taken[0]:
            bench.error(f"memory read 0x{memory:08x} presented at {memory_shown}, older "
                        f"device read accepted at {device_taken}")
    check_run(bench, ops)


@cocotb.test()
async def test_queue_in_program_order(dut):
    """Writes and device reads leave the queue in program order."""
    generator = random.Random(11)
    ops = pad(2)
    for number in range(24):
        choice = generator.randrange(4)
        if choice == 0:
            ops.append(write(DATA_BASE + 4 * generator.randrange(16), number))
        elif choice == 1:
            ops.append(write(SCRATCH + 4 * generator.randrange(8), number))
        elif choice == 2:
            ops.append(read(COUNTER, 8 + number % 8))
        else:
            ops.append(read(DATA_BASE + 4 * generator.randrange(16), 16 + number % 8))
    ops += pad(8)
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               data_ready=lambda cycle: generator.random() < 0.6,
                               data_latency=lambda request: generator.randint(1, 5))
    await finish(bench)
    check_run(bench, ops)


# -----------------------------------------------------------------------------
# Meeting in one cycle
# -----------------------------------------------------------------------------

async def flip_at_offsets(dut, ops, select, offsets, check, group=cm.AUX, bit=0):
    """A pilot run finds the first lead cycle where select(out) holds, then one run
    per offset flips the lead's group bit that many cycles from there."""
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    anchor = {}

    def find(bench, sample):
        if "cycle" not in anchor and bench.running() and select(sample.lead_out):
            anchor["cycle"] = sample.cycle

    bench.hooks_sample.append(find)
    await finish(bench)
    bench.stop()
    check_run(bench, ops)
    if "cycle" not in anchor:
        raise AssertionError("the pilot run never reached the selected output")

    for offset in offsets:
        target = anchor["cycle"] + offset
        bench = await start_bench(dut, ops=ops, core_options=WIDE)
        state = bench.flip_once(0, group, bit, lambda cycle, out, target=target: cycle == target)
        await finish(bench)
        await check(bench, offset, state)
        bench.stop()


def store_last_beat(out):
    return out.retire_valid and out.retire_last and out.retire_access


@cocotb.test()
async def test_commit_and_flag_in_one_cycle(dut):
    """An aux difference next to the compare of a store's last beat."""
    word = DATA_BASE + 0x40
    ops = pad(4) + [write(word, 0x77)] + pad(12)

    async def check(bench, offset, state):
        cocotb.log.info(f"offset {offset}: flip at {state['cycle']}, "
                        f"rollbacks {len(bench.rollbacks)}, writes {accepted(bench, word)}")
        if len(bench.rollbacks) != 1:
            bench.error(f"offset {offset}: {len(bench.rollbacks)} rollbacks, one expected")
        await bench.read_checked(cm.COUNT_INSTR)
        check_run(bench, ops)

    await flip_at_offsets(dut, ops, store_last_beat, range(-2, 3), check)


@cocotb.test()
async def test_release_and_flag_in_one_cycle(dut):
    """An aux difference next to the compare of a device read's request."""
    ops = pad(4) + [read(COUNTER, 8)] + pad(12)

    async def check(bench, offset, state):
        released = accepted(bench, COUNTER)
        fatal = bench.samples[-1].fatal
        cocotb.log.info(f"offset {offset}: released {released}, fatal {fatal}, rollbacks "
                        f"{len(bench.rollbacks)}, model {bench.flag_outcome}")
        await bench.read_checked(cm.CAUSE)
        await bench.read_checked(cm.STATUS)
        check_run(bench, ops, fatal=bool(fatal))

    span = config_from_env().skew + 4
    await flip_at_offsets(dut, ops, lambda out: out.data_req_valid, range(-1, span), check)


@cocotb.test()
async def test_device_read_last_beat_and_flag(dut):
    """A flag at the compare of a released device read's last beat is fatal DEVICE_READ."""
    ops = pad(4) + [read(COUNTER, 8)] + pad(12)

    async def check(bench, offset, state):
        await bench.read_checked(cm.CAUSE)
        await bench.read_checked(cm.STATUS)
        if offset == 0 and (not bench.samples[-1].fatal or not bench.samples[-1].irq):
            bench.error("fatal_o and irq_o expected high")
        check_run(bench, ops, fatal=bool(bench.samples[-1].fatal))

    await flip_at_offsets(dut, ops, store_last_beat, [0, 1], check)


@cocotb.test()
async def test_two_groups_in_one_cycle(dut):
    """Two differing groups in one cycle give one rollback with both recorded."""
    ops = pad(30)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    target = {}
    start = bench.cycle + 10

    def first_beat(cycle, out):
        if "cycle" not in target and out.retire_valid and cycle > start:
            target["cycle"] = cycle
        return target.get("cycle") == cycle

    bench.flip_once(1, cm.RETIRE, 2, first_beat)
    bench.flip_once(1, cm.AUX, 1, lambda cycle, out: target.get("cycle") == cycle)
    await finish(bench)
    if len(bench.rollbacks) != 1:
        bench.error(f"{len(bench.rollbacks)} rollbacks, one expected")
    for addr in (cm.MISMATCH_GROUP, cm.CAUSE, cm.COUNT_MISMATCH, cm.COUNT_ROLLBACK,
                 cm.MISMATCH_PC):
        await bench.read_checked(addr)
    check_run(bench, ops)


@cocotb.test()
async def test_flag_at_retry_limit(dut):
    """A flag that meets the retry limit is fatal PERMANENT, with its groups recorded."""
    ops = pad(60)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.write_checked(cm.RETRY, 0x01000001)
    await bench.until(bench.running, 400, "restart")
    bench.flip_always(1, cm.RETIRE, 0)
    await finish(bench)
    for addr in (cm.CAUSE, cm.STATUS, cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.MISMATCH_GROUP):
        await bench.read_checked(addr)
    check_run(bench, ops, fatal=True)


# -----------------------------------------------------------------------------
# Responses
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_answers_back_to_back_with_posted_write(dut):
    """Read owed, posted write, read, and the system answers both reads back to back."""
    ops = pad(4)
    latencies = {}
    for number in range(6):
        first, second = DATA_BASE + 0x100 + 8 * number, DATA_BASE + 0x104 + 8 * number
        ops += [read(first, 8), write(DATA_BASE + 0x200 + 4 * number, number), read(second, 9)]
        latencies[first] = 3 + number % 3
        latencies[second] = 1
        ops += pad(3)
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               data_latency=lambda request: latencies.get(request["addr"], 1))
    await finish(bench)
    pairs = 0
    answers = [cycle for cycle, request in bench.data_bus.answered if not request["write"]]
    for before, after in zip(answers, answers[1:]):
        pairs += after == before + 1
    cocotb.log.info(f"read answers back to back: {pairs}")
    if pairs < 3:
        bench.error(f"only {pairs} back-to-back read answers, the case was not reached")
    check_run(bench, ops)


@cocotb.test()
async def test_responses_in_order_random(dut):
    generator = random.Random(21)
    ops = pad(2)
    for number in range(60):
        choice = generator.randrange(5)
        addr = DATA_BASE + 4 * generator.randrange(32)
        if choice < 2:
            ops.append(write(addr, generator.getrandbits(32), be=generator.choice([0xF, 0x3, 1])))
        elif choice < 4:
            ops.append(read(addr, 8 + number % 16))
        else:
            ops.append(read(COUNTER, 8 + number % 16))
        if generator.random() < 0.3:
            ops += pad(generator.randint(1, 3))
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               data_ready=lambda cycle: generator.random() < 0.7,
                               data_latency=lambda request: generator.randint(1, 6),
                               fetch_ready=lambda cycle: generator.random() < 0.8)
    await finish(bench, 10000)
    check_run(bench, ops)


@cocotb.test()
async def test_bus_error_on_released_write(dut):
    bad = SCRATCH + 0x1C
    ops = pad(4) + [write(bad, 0xE1), read(DATA_BASE + 0x8, 8)] + pad(8)
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               data_error=lambda request: request["addr"] == bad)
    await finish(bench)
    for addr in (cm.BUS_ERR_ADDR, cm.CAUSE, cm.COUNT_ROLLBACK):
        await bench.read_checked(addr)
    if not bench.samples[-1].irq:
        bench.error("irq_o low after a bus error on a released write")
    await bench.write_checked(cm.CAUSE, cm.CAUSE_BUS_ERROR)
    await bench.cycles(4)
    if bench.samples[-1].irq:
        bench.error("irq_o high after CAUSE.BUS_ERROR was cleared")
    check_run(bench, ops)


@cocotb.test()
async def test_read_error_reaches_core(dut):
    bad = DEVICE_BASE + 0x90
    ops = pad(4) + [read(bad, 8)] + pad(4)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await finish(bench)
    errors = [entry for entry in bench.response_log["lead_data"] if entry[2]]
    if len(errors) != 1:
        bench.error(f"lead saw {len(errors)} data errors, one expected")
    await bench.read_checked(cm.CAUSE)
    check_run(bench, ops)


# -----------------------------------------------------------------------------
# Flush against held requests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_flush_with_system_ready_low(dut):
    """Requests on both system buses wait across a flush and stay unchanged."""
    ops = pad(6) + [read(DATA_BASE + 0x50, 8)] + pad(20)
    hold = {"from": None, "to": None}

    def ready(cycle):
        return not (hold["from"] is not None and hold["from"] <= cycle < hold["to"])

    bench = await start_bench(dut, ops=ops, core_options=WIDE, fetch_ready=ready,
                               data_ready=ready)
    await bench.until(bench.running, 400, "restart")

    def data_request(bench, sample):
        if sample.lead_out.data_req_valid and hold["from"] is None:
            hold["from"], hold["to"] = sample.cycle + 2, sample.cycle + 40

    bench.hooks_sample.append(data_request)
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: hold["from"] is not None
                    and cycle >= hold["from"] + bench.config.skew + 2)
    await finish(bench)
    held = [cycle for cycle, request in bench.sys_presented["fetch"]
            if hold["from"] <= cycle < hold["to"]]
    cocotb.log.info(f"ready low {hold['from']} to {hold['to']}, fetches presented {held}, "
                    f"rollbacks {[(r.flush, r.lead_restart) for r in bench.rollbacks]}")
    if len(bench.rollbacks) != 1 or not bench.rollbacks[0].flush < hold["to"]:
        bench.error("the flush did not fall in the ready-low span")
    check_run(bench, ops)


# -----------------------------------------------------------------------------
# Scenarios of the data port protocol models
# -----------------------------------------------------------------------------

def device_reads(bench):
    return [request for request in bench.data_bus.accepted if not request["write"]
            and not bench.system.is_memory(request["addr"])]


def check_device_once(bench, ops):
    """Each device read reaches the device at most once and the end is fatal DEVICE_READ."""
    seen = [(request["addr"], request["rdata"]) for request in device_reads(bench)]
    if len(seen) != len(set(seen)):
        bench.error(f"a device read was repeated: {seen}")
    if not bench.samples[-1].fatal:
        bench.error("the run did not end fatal DEVICE_READ")
    check_run(bench, ops, fatal=True)


@cocotb.test()
async def test_model_two_device_reads_released(dut):
    """D0 and D1 released one cycle apart, a flag after D0's beat and before D1's."""
    ops = pad(4) + [read(COUNTER, 8), read(COUNTER, 9)] + pad(12)
    hold = {"until": None}

    def ready(cycle):
        return hold["until"] is None or cycle >= hold["until"]

    bench = await start_bench(dut, ops=ops, core_options=WIDE, data_ready=ready,
                               data_latency=lambda request: 3)
    await bench.until(bench.running, 400, "restart")
    hold["until"] = bench.cycle + 12

    # The trail's aux differs in the cycle it presents D1's last beat, so D0's
    # beat has compared equal and D1's has not when the flag is raised
    count = {"beats": 0}

    def at_second_beat(cycle, out):
        if out.retire_valid and out.retire_last and out.retire_access:
            count["beats"] += 1
        return count["beats"] == 2

    bench.flip_once(1, cm.AUX, 2, at_second_beat)
    await finish(bench)
    requests = device_reads(bench)
    cocotb.log.info(f"device reads accepted at {[r['cycle'] for r in requests]}, fatal at "
                    f"{bench.fatal_cycle}")
    if len(requests) != 2:
        bench.error(f"{len(requests)} device reads accepted, both must be released")
    await bench.read_checked(cm.CAUSE)
    check_device_once(bench, ops)


@cocotb.test()
async def test_model_device_read_held_on_bus(dut):
    """A device read presented while ready is low, and a flag in the next cycle."""
    ops = pad(4) + [read(COUNTER, 8)] + pad(12)
    hold = {"from": None}

    def ready(cycle):
        return hold["from"] is None or not hold["from"] <= cycle < hold["from"] + 20

    async def run(flip_cycle):
        bench = await start_bench(dut, ops=ops, core_options=WIDE, data_ready=ready)
        await bench.until(bench.running, 400, "restart")
        hold["from"] = bench.cycle
        if flip_cycle is not None:
            bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle == flip_cycle)
        await finish(bench)
        bench.stop()
        return bench

    # A pilot run finds the cycle the read is presented, then the trail's aux
    # differs in that cycle, which flags in the next one
    pilot = await run(None)
    check_run(pilot, ops)
    shown = pilot.sys_presented["data"][0][0]
    hold["from"] = None
    bench = await run(shown)
    cocotb.log.info(f"device read presented at {shown}, accepted "
                    f"{[r['cycle'] for r in device_reads(bench)]}, fatal at {bench.fatal_cycle}")
    if len(device_reads(bench)) != 1:
        bench.error("the held device read was not accepted exactly once")
    check_device_once(bench, ops)


@cocotb.test()
async def test_model_store_fault_behind_device_read(dut):
    """A fault in a store presented before the device read's beat compared is fatal."""
    # The store waits until the device read has been released and answered
    gap = config_from_env().skew + 1
    ops = pad(4) + [read(COUNTER, 8), write(DATA_BASE + 0x80, 0x5A, gap=gap)] + pad(12)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    await bench.until(bench.running, 400, "restart")
    bench.flip_once(1, cm.DATA, 40, lambda cycle, out: out.data_req_write)
    await finish(bench)
    device = device_reads(bench)
    beats = [cycle for cycle, out in bench.trail_beats if out.retire_access]
    stores = [cycle for cycle, out in bench.trail_requests if out.data_req_write]
    cocotb.log.info(f"device read accepted {[r['cycle'] for r in device]}, trail store "
                    f"{stores}, trail device beat {beats}, fatal at {bench.fatal_cycle}")
    answered = [cycle for cycle, _data, _error in bench.response_log["lead_data"]]
    if not (stores and beats and answered) or stores[0] > beats[0] or \
            not device or device[0]["cycle"] > stores[0]:
        bench.error("the store was not compared between the device read's release and its "
                    "beat, the case was missed")
    await bench.read_checked(cm.CAUSE)
    check_device_once(bench, ops)
