# =============================================================================
# tb_ls_budget.py : lockstep latency, throughput, detection and rollback budgets
# =============================================================================

import random

import cocotb

from ls_check_bench import budget_line, check_run, finish as finish_script, start_bench
from ls_check_script import pad as script_pad, read, trap, write
from model.lockstep import checker_model as cm
from model.lockstep.core import DATA_BASE, DEVICE_BASE

FAST = {"fetch_depth": 8, "data_depth": 8, "rob_depth": 16}
SCRATCH = DEVICE_BASE


def pad(count, index=24):
    return script_pad(count, index, 0x900)


async def finish(bench, limit=8000):
    await finish_script(bench, limit)


def limit_of(bench):
    return bench.model.budgets.memory_read_added


def build_of(bench):
    return bench.config.name


class PortLog:
    """Handshakes at the lead's ports and on the system buses, cycle by cycle."""

    def __init__(self, bench):
        self.lead_fetch_taken = []
        self.lead_fetch_answer = []
        self.lead_data_taken = []
        self.lead_data_answer = []
        self.lead_fetch_stall = 0
        self.lead_data_stall = 0
        self.lead_write_stall = 0
        bench.hooks_sample.append(self.sample)

    def sample(self, bench, sample):
        # The readies stay low until the trail core restarts, that cycle included
        if sample.reset or not bench.running() or \
                sample.cycle <= bench.last_restart_cycle("trail"):
            return
        out, core_in = sample.lead_out, sample.lead_in
        if out.fetch_req_valid:
            if core_in.fetch_req_ready:
                self.lead_fetch_taken.append(sample.cycle)
            elif sample.fetch_ready:
                self.lead_fetch_stall += 1
                cocotb.log.info(f"fetch stall at {sample.cycle}: outstanding "
                                f"{bench.outstanding['fetch']}, system valid "
                                f"{sample.fetch['valid']}, restarts {bench.restart_cycles}")
        if core_in.fetch_rsp_valid:
            self.lead_fetch_answer.append(sample.cycle)
        if out.data_req_valid:
            if core_in.data_req_ready:
                self.lead_data_taken.append((sample.cycle, out.data_req_write))
            else:
                self.lead_data_stall += 1
                self.lead_write_stall += out.data_req_write
        if core_in.data_rsp_valid:
            self.lead_data_answer.append(sample.cycle)


# -----------------------------------------------------------------------------
# Latency
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_budget_fetch_latency(dut):
    """Fetches pass through: same-cycle request and answer, no cycle added."""
    generator = random.Random(5)
    ops = pad(120)
    bench = await start_bench(dut, ops=ops, core_options=FAST,
                               fetch_latency=lambda request: generator.randint(1, 4))
    log = PortLog(bench)
    await finish(bench)
    system = [(request["cycle"], cycle) for cycle, request in bench.fetch_bus.answered]
    pairs = list(zip(log.lead_fetch_taken, log.lead_fetch_answer))
    added = [(answer - taken) - (sys_answer - sys_taken)
             for (taken, answer), (sys_taken, sys_answer) in zip(pairs, system[-len(pairs):])]
    if len(pairs) < 100:
        bench.error(f"only {len(pairs)} fetches measured")
    measured = max(added) if added else 1 << 30
    if not budget_line("fetch_latency_added", measured, bench.model.budgets.fetch_added,
                       build_of(bench)):
        bench.error(f"fetch latency added {measured} cycles")
    check_run(bench, ops)


@cocotb.test()
async def test_budget_memory_read_latency(dut):
    """Memory reads take one cycle more, plus one per posted answer owed ahead."""
    generator = random.Random(6)
    ops = pad(4)
    for number in range(40):
        if generator.random() < 0.4:
            ops.append(write(DATA_BASE + 0x400 + 4 * generator.randrange(32), number))
        ops.append(read(DATA_BASE + 4 * generator.randrange(64), 8 + number % 8))
        if generator.random() < 0.3:
            ops += pad(1)
    bench = await start_bench(dut, ops=ops, core_options=FAST,
                               data_latency=lambda request: generator.randint(1, 3))
    answered = {}

    def mark(bench, sample):
        if sample.data_answer is not None:
            request = sample.data_answer[3]
            answered[id(request)] = (sample.cycle, request)

    bench.hooks_sample.append(mark)
    await finish(bench)

    # Pair each lead read with its system read, in program order
    requests = [request for request in bench.dport.requests if not request.dropped]
    if len(requests) != len(bench.lead_requests):
        bench.error("requests dropped in a run without a rollback")
    reads = [request for request in requests if not request.write and request.memory]
    system_reads = [request for request in bench.data_bus.accepted if not request["write"]]
    lead_taken = [cycle for cycle, out in bench.lead_requests]
    lead_answers = [cycle for cycle, _data, _error in bench.response_log["lead_data"]]
    plain, with_posted, behind_write = [], [], []
    for position, request in enumerate(requests):
        if request.write or not request.memory:
            continue
        number = reads.index(request)
        system = system_reads[number]
        sys_answer = answered[id(system)][0]
        taken = lead_taken[request.seq]

        # Answers still owed ahead when the read data arrives: posted write
        # answers, and read data that waits behind them
        owed = sum(1 for other in requests[:position] if lead_answers[other.seq] >= sys_answer)
        added = (lead_answers[request.seq] - taken) - (sys_answer - system["cycle"])
        # Bus turns taken by a committed write, or by a request it held back
        writes = [cycle for cycle, other in bench.sys_presented["data"]
                  if taken < cycle < system["cycle"]]
        if writes:
            behind_write.append(added - owed)
        else:
            (with_posted if owed else plain).append(added - owed)
        if added - owed > limit_of(bench):
            cocotb.log.info(f"{request}: taken {taken}, presented to the system at "
                            f"{system['cycle']}, answered {sys_answer}, to the core "
                            f"{lead_answers[request.seq]}, {owed} answers owed ahead, "
                            f"writes presented on the bus {writes}")

    build = build_of(bench)
    limit = limit_of(bench)
    if not plain or not with_posted:
        bench.error(f"reads measured: {len(plain)} alone, {len(with_posted)} behind answers")
    else:
        if not budget_line("memory_read_latency_added", max(plain), limit, build):
            bench.error(f"memory read latency added {max(plain)} cycles")
        if min(plain) != limit:
            bench.error(f"memory read latency added {min(plain)} cycles at best, {limit} stated")
        if not budget_line("memory_read_latency_added_beyond_owed", max(with_posted), limit,
                           build):
            bench.error(f"memory read behind owed answers added {max(with_posted)} cycles "
                        f"more than one per answer")

    # A committed write that takes the bus first delays a younger read by a
    # cycle, which the budget does not state
    if behind_write:
        bench.known_issue("memory read behind a write on the bus",
                          "read latency budget silent on bus turns taken by committed writes")
        if not budget_line("memory_read_latency_added_behind_write", max(behind_write), limit,
                           build):
            bench.error(f"memory read behind a write on the bus added {max(behind_write)} "
                        f"cycles beyond the owed answers")
    check_run(bench, ops)


# -----------------------------------------------------------------------------
# Throughput
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_budget_throughput(dut):
    """One fetch and one data request per cycle, back-to-back writes without a stall."""
    ops = pad(8) + [read(DATA_BASE + 4 * number, 8 + number % 8) for number in range(48)]
    ops += pad(8) + [write(DATA_BASE + 0x200 + 4 * number, number) for number in range(64)]
    ops += pad(8)
    bench = await start_bench(dut, ops=ops, core_options=FAST)
    log = PortLog(bench)
    await finish(bench)
    build = build_of(bench)
    taken = [cycle for cycle, _write in log.lead_data_taken]
    runs = longest_run(taken)
    fetch_runs = longest_run(log.lead_fetch_taken)
    cocotb.log.info(f"longest run of data requests taken on consecutive cycles {runs}, "
                    f"fetches {fetch_runs}")
    budget_line("fetch_stall_cycles", log.lead_fetch_stall, 0, build)
    if log.lead_fetch_stall:
        bench.error(f"{log.lead_fetch_stall} fetch stall cycles with the system ready")
    reads_stall = log.lead_data_stall - log.lead_write_stall
    budget_line("memory_read_stall_cycles", reads_stall, 0, build)
    if reads_stall:
        bench.error(f"{reads_stall} stall cycles on back-to-back memory reads")
    if bench.config.queue_depth >= 12:
        if not budget_line("write_stall_cycles", log.lead_write_stall, 0, build):
            bench.error(f"{log.lead_write_stall} stall cycles on back-to-back writes")
    else:
        cocotb.log.info(f"write stall cycles {log.lead_write_stall} at QUEUE_DEPTH "
                        f"{bench.config.queue_depth}, no target below 12")
    if runs < 40:
        bench.error(f"data requests taken on at most {runs} consecutive cycles")
    check_run(bench, ops)


def longest_run(cycles):
    best = run = 0
    previous = None
    for cycle in cycles:
        run = run + 1 if previous is not None and cycle == previous + 1 else 1
        best = max(best, run)
        previous = cycle
    return best


# -----------------------------------------------------------------------------
# Detection and rollback
# -----------------------------------------------------------------------------

FLIPS = [(0, cm.FETCH, 4), (0, cm.DATA, 0), (0, cm.RETIRE, 0), (0, cm.AUX, 0),
         (1, cm.FETCH, 9), (1, cm.DATA, 40), (1, cm.RETIRE, 71), (1, cm.AUX, 1)]


def rollback_ops():
    ops = pad(6)
    for number in range(12):
        ops += [write(DATA_BASE + 4 * number, number), read(DATA_BASE + 0x100 + 4 * number, 8),
                trap([(10, number), (11, number + 1), (12, number + 2), (1, number)]),
                write(SCRATCH + 4 * (number % 8), number)]
        ops += pad(4)
    return ops + pad(10)


@cocotb.test()
async def test_budget_detection_and_rollback(dut):
    """Each group of each core flipped once; detection and rollback times measured."""
    ops = rollback_ops()
    generator = random.Random(8)
    bench = await start_bench(dut, ops=ops, core_options=FAST,
                               data_latency=lambda request: generator.randint(1, 6),
                               data_ready=lambda cycle: generator.random() < 0.7)
    await bench.write_checked(cm.RETRY, 0x000000FF)
    bench.track_order = False
    await bench.until(bench.running, 400, "restart")
    presented = []
    for core, group, bit in FLIPS:
        count = len(bench.rollbacks)
        start = bench.cycle + 12
        state = bench.flip_once(core, group, bit, lambda cycle, out, start=start: cycle >= start)
        await bench.until(lambda: len(bench.rollbacks) > count or bench.done(), 3000,
                          "rollback")
        if state["cycle"] is None:
            bench.error(f"flip {core}/{group}/{bit} never applied")
            continue
        lead_cycle = state["cycle"] - (bench.config.skew if core else 0)
        presented.append((core, group, lead_cycle))
    await finish(bench)

    build = build_of(bench)
    detection, rollback = [], []
    for (core, group, lead_cycle), record in zip(presented, bench.rollbacks):
        flag = record.flush - 1
        detection.append(flag - lead_cycle)
        start = max(flag, record.last_response or flag)
        rollback.append(record.lead_restart - start)
        cocotb.log.info(f"core {core} group {group}: presented {lead_cycle}, flag "
                        f"{flag}, last response {record.last_response}, lead restart "
                        f"{record.lead_restart}")
    if len(detection) != len(FLIPS):
        bench.error(f"{len(bench.rollbacks)} rollbacks for {len(FLIPS)} flips")
    if detection:
        limits = bench.model.budgets
        if not budget_line("detection_cycles", max(detection), limits.detection, build):
            bench.error(f"detection took {max(detection)} cycles")
        if not budget_line("rollback_cycles", max(rollback), limits.rollback, build):
            bench.error(f"rollback took {max(rollback)} cycles")
    await bench.read_checked(cm.COUNT_ROLLBACK)
    check_run(bench, ops)
