# =============================================================================
# tb_ls_reset.py : lockstep reset alone, in traffic and in recovery
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, Timer

from ls_check_bench import PERIOD_PS, reference, start_bench, value_of
from ls_check_script import pad as script_pad, read, script_pc, write
from model.lockstep import checker_model as cm
from model.lockstep.core import DATA_BASE, DEVICE_BASE

COUNTER = DEVICE_BASE + 0x20
WIDE = {"fetch_depth": 8, "data_depth": 4, "rob_depth": 12}
REGISTERS = (cm.ID, cm.CTRL, cm.LOCK, cm.STATUS, cm.CAUSE, cm.RETRY, cm.BUS_TIMEOUT,
             cm.SELFTEST_REG, cm.INJECT, cm.CHECKPOINT_PC, cm.MISMATCH_PC, cm.MISMATCH_GROUP,
             cm.BUS_ERR_ADDR, cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.COUNT_CORRECTED,
             cm.COUNT_INSTR, cm.MEM_BASE, cm.MEM_MASK)


def pad(count, index=24):
    return script_pad(count, index, 0x700)


def traffic():
    ops = pad(4)
    for number in range(12):
        ops += [write(DATA_BASE + 4 * number, number), read(DATA_BASE + 4 * number, 8),
                read(COUNTER, 9)]
    return ops + pad(10)


class ResetWatch:
    """Checks on every port while rst_ni is low and from its release to the restarts."""

    def __init__(self, bench):
        self.bench = bench
        self.release = None
        self.armed = False
        bench.hooks_sample.append(self.sample)

    def sample(self, bench, sample):
        dut = bench.dut
        self.armed = self.armed or sample.reset
        if not self.armed:
            return
        if sample.reset:
            self.release = None
            quiet = {
                "lead_fetch_req_ready": sample.lead_in.fetch_req_ready,
                "lead_data_req_ready": sample.lead_in.data_req_ready,
                "trail_fetch_req_ready": sample.trail_in.fetch_req_ready,
                "trail_data_req_ready": sample.trail_in.data_req_ready,
                "sys_fetch_req_valid": sample.fetch["valid"],
                "sys_data_req_valid": sample.data["valid"],
                "pready": value_of(dut.pready_o),
            }
            for name, value in quiet.items():
                if value:
                    bench.error(f"{name} high during reset")
            if not (sample.lead_in.flush and sample.trail_in.flush):
                bench.error("flush low during reset")
            return
        if self.release is None:
            self.release = sample.cycle
        lead_started = any(cycle >= self.release for cycle, _pc in bench.restart_cycles["lead"])
        trail_started = any(cycle >= self.release
                            for cycle, _pc in bench.restart_cycles["trail"])
        for core, started, core_in in (("lead", lead_started, sample.lead_in),
                                       ("trail", trail_started, sample.trail_in)):
            if started:
                continue
            if core_in.fetch_req_ready or core_in.data_req_ready:
                bench.error(f"{core} request ready high before its restart")
            if core_in.fetch_rsp_valid or core_in.data_rsp_valid:
                bench.error(f"{core} response before its restart")
            if sample.cycle == self.release and not core_in.flush:
                bench.error(f"{core} flush low in the first cycle after reset")
        if not lead_started and (sample.fetch["valid"] or sample.data["valid"]):
            bench.error("system request before the lead restart")


def check_start(bench, release):
    """Restart of both cores after a reset released at the given cycle."""
    restarts = [(cycle, pc) for cycle, pc in bench.restart_cycles["lead"] if cycle > release]
    if not restarts:
        bench.error("no lead restart after reset")
        return
    cycle, pc = restarts[0]
    if pc != bench.config.boot_addr:
        bench.error(f"lead restarted at 0x{pc:08x}, boot address 0x{bench.config.boot_addr:08x}")
    if cycle - release < bench.config.nstate:
        bench.error(f"lead restarted {cycle - release} cycles after reset, before the "
                    f"{bench.config.nstate} entries of the shadow state were loaded")
    cocotb.log.info(f"lead restart {cycle - release} cycles after reset release")


async def reset_now(bench, cycles=3):
    return await bench.assert_reset(cycles)


async def registers_after_reset(bench):
    for addr in REGISTERS:
        if addr in (cm.STATUS,):
            continue
        await bench.read_checked(addr)


def check_rerun(bench, ops, before):
    """After a mid-run reset the script runs again from the start."""
    expected = reference(bench, ops)
    after = bench.sys_events[before:]
    if after != expected.events:
        bench.error(f"events after reset {after}, fault-free {expected.events}")
    for core in (bench.lead, bench.trail):
        if core.arch != expected.state:
            bench.error(f"{core.name} final state differs after the reset")


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_alone(dut):
    ops = pad(20)
    bench = await start_bench(dut, ops=ops, windows=False)
    ResetWatch(bench)
    await bench.until(bench.running, 400, "restart")
    check_start(bench, 0)
    release = await reset_now(bench)
    await bench.until(lambda: bench.restart_cycles["trail"][-1][0] > release, 400,
                      "restart after reset")
    check_start(bench, release)
    await bench.until(bench.done, 600, "script end")
    await bench.cycles(10)
    await registers_after_reset(bench)
    bench.check()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset with writes queued drops them and the script runs again from boot."""
    ops = traffic()
    hold = {"on": False}
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               data_ready=lambda cycle: not hold["on"] or cycle % 3 == 0)
    ResetWatch(bench)
    await bench.until(lambda: len(bench.data_bus.accepted) >= 8, 2000, "traffic")
    hold["on"] = True
    await bench.cycles(7)
    release = await reset_now(bench)
    hold["on"] = False
    before = len(bench.sys_events)
    bench.system.device.counter = 0
    for index in range(16):
        bench.system.memory.pop(DATA_BASE + 4 * index, None)
    await bench.program_windows()
    await bench.until(bench.done, 6000, "script end after reset")
    await bench.cycles(20)
    check_start(bench, release)
    check_rerun(bench, ops, before)
    await bench.read_checked(cm.COUNT_INSTR)
    bench.check()


async def reset_in_step(dut, step):
    ops = pad(8) + [write(DATA_BASE + 0x40, 7)] + pad(60)
    bench = await start_bench(dut, ops=ops, core_options=WIDE)
    ResetWatch(bench)
    await bench.until(bench.running, 400, "restart")
    start = bench.cycle + 16
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle > start)

    def reached():
        rollback = bench.current
        if step == "FATAL":
            return bench.samples[-1].fatal
        if rollback is None or rollback.flush is None:
            return False
        if step == "FLUSH":
            return bench.samples[-1].lead_in.flush
        if step == "DRAIN":
            return rollback.restore_first is None and bench.cycle > rollback.flush
        if step == "RESTORE":
            return rollback.restore_first is not None and rollback.lead_restart is None
        return rollback.lead_restart is not None

    if step == "FATAL":
        await bench.write_checked(cm.CTRL, 0)
    await bench.until(reached, 600, f"step {step}")
    before = len(bench.sys_events)
    release = await reset_now(bench)
    bench.system.memory.clear()
    bench.system.device.counter = 0
    await bench.program_windows()
    await bench.until(bench.done, 4000, "script end after reset")
    await bench.cycles(20)
    check_start(bench, release)
    check_rerun(bench, ops, before)
    if bench.samples[-1].fatal:
        bench.error(f"fatal_o high after a reset in {step}")
    await bench.read_checked(cm.COUNT_ROLLBACK)
    await bench.read_checked(cm.CAUSE)
    bench.stop()
    bench.check()


@cocotb.test()
async def test_reset_in_each_recovery_step(dut):
    for step in ("FLUSH", "DRAIN", "RESTORE", "RESTART", "FATAL"):
        await reset_in_step(dut, step)


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """APB access and core requests from the first cycle after reset."""
    ops = pad(10)
    bench = await start_bench(dut, ops=ops, windows=False)
    await bench.until(bench.running, 400, "restart")
    ResetWatch(bench)
    stray = {"until": None}

    def drive(bench):
        # Spurious answers and requests from the cycle rst_ni rises until the restart
        if stray["until"] is None or bench.cycle > stray["until"] or bench.in_reset:
            return
        dut = bench.dut
        for core in ("lead", "trail"):
            getattr(dut, f"{core}_fetch_req_valid_i").value = 1
            getattr(dut, f"{core}_fetch_req_addr_i").value = 0x100
            getattr(dut, f"{core}_data_req_valid_i").value = 1
            getattr(dut, f"{core}_data_req_addr_i").value = DATA_BASE
            getattr(dut, f"{core}_data_req_write_i").value = 1

    bench.hooks_drive.append(drive)
    await FallingEdge(dut.clk_i)
    await Timer(PERIOD_PS // 4, unit="ps")
    dut.rst_ni.value = 0
    bench.in_reset = True
    bench.reset_models()
    await bench.cycles(3)
    stray["until"] = 1 << 30
    read_task = cocotb.start_soon(bench.apb(cm.ID))
    release = await bench.release_reset()
    stray["until"] = release + bench.config.nstate // 2

    # APB read placed in the first cycle after release
    value, error = await read_task
    first = bench.apb_log[-1][0]
    if first > release + 2:
        bench.error(f"APB read started in the first cycle after reset took until {first}")
    if (value, error) != (cm.BLOCK_ID, False):
        bench.error(f"ID read 0x{value:08x}/{error} right after reset")
    cocotb.log.info(f"reset released at {release}, first APB access done at {first}")
    status = await bench.read(cm.STATUS)
    if status & 7 != cm.START:
        bench.error(f"STATUS.STEP {status & 7} shortly after reset")
    await bench.until(lambda: bench.cycle > stray["until"], 200, "stray span")
    await bench.until(lambda: bench.restart_cycles["trail"][-1][0] > release, 400, "restart")
    check_start(bench, release)
    await bench.until(bench.done, 2000, "script end")
    await bench.cycles(10)
    if bench.sys_presented["data"]:
        bench.error(f"data requests reached the system: {bench.sys_presented['data']}")
    stray_fetches = [request for cycle, request in bench.sys_presented["fetch"]
                     if release <= cycle <= stray["until"]]
    if stray_fetches:
        bench.error(f"fetches issued before the restart: {stray_fetches}")
    if bench.samples[-1].fatal:
        bench.error("fatal_o after requests in the first cycles after reset")
    expected = reference(bench, ops)
    for core in (bench.lead, bench.trail):
        if core.arch != expected.state:
            bench.error(f"{core.name} final state differs")
    bench.check()


@cocotb.test()
async def test_checkpoint_pc_after_reset(dut):
    """CHECKPOINT_PC reads the boot address after reset and the last PC at the end."""
    ops = pad(12)
    bench = await start_bench(dut, ops=ops, windows=False)
    await bench.read_checked(cm.CHECKPOINT_PC)
    await bench.until(bench.done, 600, "script end")
    await bench.cycles(10)
    await bench.read_checked(cm.CHECKPOINT_PC)
    if bench.model.checkpoint_pc != script_pc(len(ops)):
        bench.error("model checkpoint not at the script end")
    bench.check()


async def answers_owed_across_reset(dut, bus):
    """Answers owed from before a reset of the checker alone arrive on one bus in the
    first cycles after it. The checker drops them, records them in CAUSE and runs on."""
    ops = traffic()
    bench = await start_bench(dut, ops=ops, core_options=WIDE,
                               fetch_latency=lambda request: 6,
                               data_latency=lambda request: 6)
    ResetWatch(bench)
    target = bench.fetch_bus if bus == "fetch" else bench.data_bus
    await bench.until(lambda: target.owed >= 2, 2000, f"answers owed on the {bus} bus")
    owed = list(target.answers)
    release = await reset_now(bench, cycles=1)
    before = len(bench.sys_events)

    # The system was not reset, so it answers what it owes from the first cycle
    for number, (_due, data, error, request) in enumerate(owed):
        target.answers.append((release + number, data, error, request))
    bench.system.device.counter = 0
    bench.system.memory.clear()
    await bench.program_windows()
    await bench.until(bench.done, 6000, "script end after reset")
    await bench.cycles(20)
    check_start(bench, release)
    check_rerun(bench, ops, before)
    if bench.samples[-1].fatal:
        bench.error(f"fatal_o after {bus} answers owed across a reset")
    cocotb.log.info(f"{len(owed)} {bus} answers owed across the reset, first at {release}")

    # Recorded in CAUSE with irq_o, and cleared by software
    await bench.read_checked(cm.CAUSE)
    if bench.samples[-1].irq != int(bench.model.irq) or not bench.model.irq:
        bench.error(f"irq_o {bench.samples[-1].irq} after stray {bus} answers")
    await bench.write_checked(cm.CAUSE, cm.CAUSE_STRAY)
    await bench.cycles(2)
    await bench.read_checked(cm.CAUSE)
    if bench.samples[-1].irq != int(bench.model.irq):
        bench.error(f"irq_o {bench.samples[-1].irq} after CAUSE was cleared")
    bench.check()


@cocotb.test()
async def test_fetch_answers_owed_across_reset(dut):
    await answers_owed_across_reset(dut, "fetch")


@cocotb.test()
async def test_data_answers_owed_across_reset(dut):
    await answers_owed_across_reset(dut, "data")
