# =============================================================================
# tb_ls_regs.py : lockstep register file tests at the top level
# =============================================================================

import cocotb

from ls_check_bench import config_from_env, reference, start_bench
from ls_env import GROUP_AUX, GROUP_RETIRE, LEAD, TRAIL, LockstepEnv
from ls_check_script import SCRIPT_BASE, alu, read, script_pc, trap, write
from model.lockstep import checker_model as cm
from model.lockstep import progen
from model.lockstep.core import DATA_BASE, DEVICE_BASE

UNMAPPED = (0x050, 0x054, 0x07C, 0x0FC, 0x200, 0x400, 0x800, 0xFFC)
MISALIGNED = (0x001, 0x002, 0x013, 0x101)
WRITABLE = (cm.CTRL, cm.RETRY, cm.BUS_TIMEOUT)


def all_registers(config):
    addrs = sorted(cm.REGISTERS)
    for index in range(config.mem_windows):
        addrs += [cm.MEM_BASE + cm.WINDOW_STRIDE * index, cm.MEM_MASK + cm.WINDOW_STRIDE * index]
    return addrs


def straight_line(count, index=8):
    """Instructions without access, one state write each."""
    return [alu(index + number % 8, 0x100 + number) for number in range(count)]


async def read_all(bench, skip=()):
    for addr in all_registers(bench.config):
        if addr not in skip:
            await bench.read_checked(addr)


# -----------------------------------------------------------------------------
# Reset values and access types
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_values(dut):
    """Every register after reset, STATUS.STEP in START and then RUN."""
    bench = await start_bench(dut, windows=False)
    status = await bench.read(cm.STATUS, expect_error=False)
    if status & 7 != cm.START:
        bench.error(f"STATUS.STEP {status & 7} in the first cycles after reset, START expected")
    await bench.until(bench.running, 4 * bench.config.nstate, "trail restart after reset")
    await read_all(bench)
    bench.check()


@cocotb.test()
async def test_access_types(dut):
    """Field masks, read-only registers, partial strobes, unmapped addresses."""
    bench = await start_bench(dut, windows=False)
    await bench.until(bench.running, 4 * bench.config.nstate, "trail restart after reset")

    # Every writable field both ways
    for addr in WRITABLE + (cm.MEM_BASE, cm.MEM_MASK + 8 * (bench.config.mem_windows - 1)):
        for value in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A):
            await bench.write_checked(addr, value)
            await bench.read_checked(addr)
    await bench.write_checked(cm.CTRL, 0x00000001)
    await bench.write_checked(cm.RETRY, 0x01000003)
    await bench.write_checked(cm.BUS_TIMEOUT, 0x1000)

    # Read-only registers refuse writes and keep their value
    for addr, (access, *_rest) in cm.REGISTERS.items():
        if access == "RO":
            await bench.write_checked(addr, 0xFFFFFFFF)
            await bench.read_checked(addr)

    # A write with any strobe other than 0xF changes nothing
    for strobe in range(15):
        await bench.write_checked(cm.CTRL, 0x7F00, strb=strobe)
        await bench.write_checked(cm.BUS_TIMEOUT, 0x55, strb=strobe)
        await bench.write_checked(cm.CAUSE, 0xFF, strb=strobe)
    await bench.read_checked(cm.CTRL)
    await bench.read_checked(cm.BUS_TIMEOUT)

    # Unmapped addresses, windows beyond MEM_WINDOWS included
    beyond = cm.MEM_BASE + cm.WINDOW_STRIDE * bench.config.mem_windows
    for addr in UNMAPPED + (beyond, beyond + 4):
        await bench.read_checked(addr)
        await bench.write_checked(addr, 0xFFFFFFFF)
    await read_all(bench)
    bench.check()


@cocotb.test()
async def test_misaligned_addresses(dut):
    """Addresses off a word boundary are outside the map."""
    bench = await start_bench(dut, windows=False)
    for addr in MISALIGNED:
        await bench.read_checked(addr)
        await bench.write_checked(addr, 0)
    await read_all(bench)
    bench.check()


@cocotb.test()
async def test_lock(dut):
    """LOCK is set only, locks CTRL, RETRY, BUS_TIMEOUT and the windows, nothing else."""
    bench = await start_bench(dut, windows=False)
    await bench.write_checked(cm.LOCK, 0)
    await bench.read_checked(cm.LOCK)
    await bench.write_checked(cm.RETRY, 0x00200005)
    await bench.write_checked(cm.MEM_BASE, 0x00020001)
    await bench.write_checked(cm.LOCK, 0xFFFFFFFF)
    await bench.read_checked(cm.LOCK)
    await bench.read_checked(cm.STATUS, mask=1 << 8)

    # Locked fields refuse any write, LOCK refuses a second write
    for addr in WRITABLE + (cm.MEM_BASE, cm.MEM_MASK, cm.MEM_BASE + 8 * 3):
        await bench.write_checked(addr, 0x12345678)
        await bench.write_checked(addr, bench.model.peek(addr))
    await bench.write_checked(cm.LOCK, 1)
    await bench.write_checked(cm.LOCK, 0)

    # Fields outside the lock stay writable
    await bench.write_checked(cm.CAUSE, 0xFF)
    await bench.write_checked(cm.INJECT, 0x0)
    await read_all(bench)
    bench.check()


@cocotb.test()
async def test_hwcfg_against_build(dut):
    bench = await start_bench(dut, windows=False)
    config = bench.config
    expected = {
        cm.HWCFG0: config.skew | config.nstate << 8 | config.queue_depth << 16
        | config.max_beats << 24,
        cm.HWCFG1: config.mem_windows | config.max_outstanding << 8 | config.irq_w << 16
        | config.aux_in_w << 24,
        cm.HWCFG2: config.aux_out_w,
    }
    for addr, value in expected.items():
        read_value = await bench.read(addr, expect_error=False)
        if read_value != value:
            bench.error(f"{cm.REGISTER_NAMES[addr]} 0x{read_value:08x}, build gives 0x{value:08x}")
    bench.check()


# -----------------------------------------------------------------------------
# Windows
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_window_decode(dut):
    """Reads inside a window go out at once, reads outside wait for their compare."""
    ops = straight_line(4) + [read(DATA_BASE + 0x10, 8), read(DATA_BASE + 0x800, 9),
                              read(DEVICE_BASE + 0x20, 10), read(DATA_BASE + 0x14, 11)]
    ops += straight_line(4)
    bench = await start_bench(dut, ops=ops, windows=False)

    # Window 1 covers only the first half of the data region, window 0 the code
    await bench.write_checked(cm.MEM_MASK + 8, 0xFFFFF800)
    await bench.write_checked(cm.MEM_BASE + 8, DATA_BASE | 1 | 2)
    await bench.read_checked(cm.MEM_BASE + 8)
    bench.system.windows = [(DATA_BASE, 0xFFFFF800)]
    await bench.until(bench.done, 2000, "script end")
    await bench.cycles(8)

    # Issue delay of every read after its lead request was taken
    takes = [cycle for cycle, out in bench.lead_requests]
    issues = [cycle for cycle, request in bench.sys_presented["data"]]
    # The last read is memory but waits behind the device reads
    kinds = ["memory", "device", "device", "behind"]
    cocotb.log.info(f"requests taken {takes}, presented {issues}")
    if len(takes) != 4 or len(issues) != 4:
        bench.error(f"{len(takes)} requests taken and {len(issues)} presented, four expected")
        bench.check()
    for number, kind in enumerate(kinds):
        delay = issues[number] - takes[number]
        if kind == "memory" and delay != 1:
            bench.error(f"memory read {number} issued {delay} cycles after it was taken")
        if kind in ("device", "behind") and delay <= bench.config.skew:
            bench.error(f"device read {number} issued {delay} cycles after it was taken, "
                        f"before its compare")
    expected = reference(bench, ops)
    if bench.sys_events != expected.events:
        bench.error(f"system events {bench.sys_events}, reference {expected.events}")
    bench.check()


@cocotb.test()
async def test_window_decode_random(dut):
    """Reads classified by four random windows, seen by when they reach the system."""
    import random
    generator = random.Random(0x3D)
    config = config_from_env()
    windows = []
    for index in range(config.mem_windows):
        size = 4 << generator.randrange(2, 10)
        base = DATA_BASE + size * generator.randrange(0x1000 // size)
        windows.append((base, ~(size - 1) & 0xFFFFFFFC))
    addrs = [DATA_BASE + 4 * generator.randrange(0x400) for _ in range(24)]
    ops = straight_line(4) + [read(addr, 8 + number % 8, gap=8)
                              for number, addr in enumerate(addrs)] + straight_line(4)
    bench = await start_bench(dut, ops=ops, windows=False)
    for index, (base, mask) in enumerate(windows):
        enable = 1 if index != 2 else 0
        await bench.write_checked(cm.MEM_MASK + 8 * index, mask)
        await bench.write_checked(cm.MEM_BASE + 8 * index, base | enable)
    bench.system.windows = [window for index, window in enumerate(windows) if index != 2]
    await bench.until(bench.done, 4000, "script end")
    await bench.cycles(8)
    takes = [cycle for cycle, out in bench.lead_requests]
    shown = [cycle for cycle, request in bench.sys_presented["data"]]
    kinds = []
    for number, addr in enumerate(addrs):
        memory = bench.model.is_memory(addr)
        kinds.append(memory)
        delay = shown[number] - takes[number]
        if memory and delay != 1:
            bench.error(f"read 0x{addr:08x} in a window issued {delay} cycles after it was taken")
        if not memory and delay <= bench.config.skew:
            bench.error(f"read 0x{addr:08x} outside the windows issued {delay} cycles after it "
                        f"was taken")
    cocotb.log.info(f"{sum(kinds)} of {len(kinds)} reads inside a window")
    if not 0 < sum(kinds) < len(kinds):
        bench.error("the addresses did not fall both inside and outside the windows")
    expected = reference(bench, ops)
    if bench.sys_events != expected.events:
        bench.error("system events differ from the fault-free run")
    bench.check()


# -----------------------------------------------------------------------------
# Interrupt rule and CAUSE
# -----------------------------------------------------------------------------

async def inject_rollback(bench, group=cm.AUX, bit=0, core=0):
    """Arm INJECT and wait for the rollback it causes."""
    count = len(bench.rollbacks)
    bench.expect_groups = 1 << group
    await bench.write_checked(cm.INJECT, 1 | core << 1 | group << 2 | bit << 8)
    await bench.until(lambda: len(bench.rollbacks) > count, 2000, "rollback after INJECT")
    bench.model.inject_applied()


@cocotb.test()
async def test_irq_rule(dut):
    """irq_o follows fatal, BUS_ERROR and the enabled CAUSE bits."""
    ops = straight_line(400)
    bench = await start_bench(dut, ops=ops)
    await bench.until(bench.running, 400, "restart")

    async def expect_irq(what):
        await bench.cycles(4)
        if bench.samples[-1].irq != int(bench.model.irq):
            bench.error(f"irq_o {bench.samples[-1].irq} {what}, model {int(bench.model.irq)}")

    await expect_irq("after reset")
    await inject_rollback(bench)
    await bench.read_checked(cm.CAUSE)
    await expect_irq("after a rollback with IRQ_EN clear")
    for bit in range(7):
        await bench.write_checked(cm.CTRL, 1 | (1 << bit) << 8)
        await expect_irq(f"with IRQ_EN bit {bit}")
    await bench.write_checked(cm.CTRL, 1 | 0x7F << 8)
    await bench.write_checked(cm.CAUSE, cm.CAUSE_ROLLBACK)
    await bench.read_checked(cm.CAUSE)
    await expect_irq("after W1C of the rollback cause")
    await bench.write_checked(cm.CAUSE, 0xFF)
    await bench.read_checked(cm.CAUSE)
    await expect_irq("with CAUSE clear")
    bench.check()


@cocotb.test()
async def test_w1c_and_event_in_one_cycle(dut):
    """A bus error in the cycle its CAUSE bit is cleared leaves the bit set."""
    bad = DEVICE_BASE + 0x80
    ops = straight_line(4) + [write(bad, 0x11)] + straight_line(30) + [write(bad, 0x22)]
    ops += straight_line(300)
    bench = await start_bench(dut, ops=ops,
                               data_error=lambda request: request["addr"] == bad)
    await bench.until(lambda: bench.samples[-1].irq, 600, "irq_o after the first bus error")
    bench.model.bus_error(bad)
    await bench.read_checked(cm.CAUSE)

    # The second error's answer is held back and then given in the cycle of the
    # access phase of a W1C write that clears BUS_ERROR
    gate = {"open": False}

    def held(cycle):
        if not gate["open"]:
            return True
        entry = bench.apb_queue[0] if bench.apb_queue else None
        return not (bench.apb_state == "access" and entry and entry["addr"] == cm.CAUSE)

    await bench.until(lambda: len([r for r in bench.data_bus.accepted if r["addr"] == bad]) == 2,
                      600, "second write to the error address accepted")
    bench.data_bus.hold = held
    await bench.cycles(3)
    gate["open"] = True
    await bench.write_checked(cm.CAUSE, cm.CAUSE_BUS_ERROR, events=cm.CAUSE_BUS_ERROR)
    answer = bench.data_bus.answered[-1][0]
    access = bench.apb_log[-1][0]
    bench.data_bus.hold = False
    if answer != access:
        bench.error(f"error answered in cycle {answer}, W1C access phase in cycle {access}")
    await bench.cycles(4)
    if not bench.samples[-1].irq:
        bench.error("irq_o low: the W1C won over the bus error of the same cycle")
    await bench.read_checked(cm.CAUSE)
    await bench.read_checked(cm.BUS_ERR_ADDR)
    bench.check()


# -----------------------------------------------------------------------------
# INJECT and SELFTEST registers
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_inject_register(dut):
    """Range rule per group, ARM until applied, replacement of an armed selection."""
    bench = await start_bench(dut, ops=straight_line(600))
    await bench.until(bench.running, 400, "restart")
    config = bench.config
    for group in range(4):
        limit = config.payload_width(group)
        for bit in sorted({0, limit - 1, limit, limit + 1, 127} & set(range(128))):
            # ARM clear, so the range rule is checked without arming a flip
            await bench.write_checked(cm.INJECT, 0 | 1 << 1 | group << 2 | bit << 8)
            await bench.read_checked(cm.INJECT)
    await bench.read_checked(cm.STATUS, mask=1 << 9)

    # Armed, replaced, then applied at the next retire beat
    await bench.write_checked(cm.INJECT, 1 | cm.DATA << 2 | 3 << 8)
    await bench.read_checked(cm.INJECT)
    await bench.read_checked(cm.STATUS, mask=1 << 9)
    bench.expect_groups = 1 << cm.RETIRE
    await bench.write_checked(cm.INJECT, 1 | cm.RETIRE << 2 | 5 << 8)
    await bench.until(lambda: bench.rollbacks, 400, "rollback after INJECT")
    bench.model.inject_applied()
    await bench.read_checked(cm.INJECT)
    await bench.read_checked(cm.MISMATCH_GROUP)
    await bench.read_checked(cm.CAUSE)
    bench.check()


@cocotb.test()
async def test_selftest_register(dut):
    """START reads zero, STATE runs to PASS, START while running is ignored."""
    bench = await start_bench(dut, ops=straight_line(2000))
    await bench.until(bench.running, 400, "restart")
    await bench.write_checked(cm.SELFTEST_REG, 1)
    await bench.read_checked(cm.SELFTEST_REG)
    await bench.write_checked(cm.SELFTEST_REG, 1)
    await bench.write_checked(cm.RETRY, 0x00400002)
    await bench.read_checked(cm.RETRY)
    cycles = bench.model.budgets.selftest_cycles
    await bench.cycles(cycles + 16)
    bench.model.selftest_run_cycles(cycles)
    await bench.read_checked(cm.SELFTEST_REG)
    await bench.read_checked(cm.STATUS)
    bench.check()


# -----------------------------------------------------------------------------
# Counters
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_counters_after_rollbacks(dut):
    """Counters, MISMATCH_PC and CHECKPOINT_PC after a script with flips on both cores."""
    ops = (straight_line(20) + [write(DATA_BASE + 4 * n, n) for n in range(6)]
           + [trap([(n, 0x1000 + n) for n in range(2, 6)])] + straight_line(200))
    bench = await start_bench(dut, ops=ops)
    await bench.until(bench.running, 400, "restart")
    bench.flip_once(0, cm.RETIRE, 3, lambda cycle, out: out.retire_valid and cycle > 300)
    bench.flip_once(1, cm.DATA, 40, lambda cycle, out: out.data_req_valid)
    await inject_rollback(bench, cm.FETCH, 7, core=1)
    await bench.until(bench.done, 6000, "script end")
    await bench.cycles(16)
    expected = reference(bench, ops)
    if bench.sys_events != expected.events:
        bench.error(f"system events {bench.sys_events}, reference {expected.events}")
    for core in (bench.lead, bench.trail):
        if core.arch != expected.state:
            bench.error(f"{core.name} final state differs from the fault-free run")
    if bench.model.count_instr != len(ops):
        bench.error(f"model counted {bench.model.count_instr} instructions of {len(ops)}")
    for addr in (cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.COUNT_CORRECTED, cm.COUNT_INSTR,
                 cm.CHECKPOINT_PC, cm.MISMATCH_PC, cm.MISMATCH_GROUP, cm.CAUSE, cm.STATUS):
        await bench.read_checked(addr)
    if bench.model.checkpoint_pc != script_pc(len(ops)):
        bench.error(f"model checkpoint 0x{bench.model.checkpoint_pc:08x} at the end")
    if SCRIPT_BASE != bench.config.boot_addr:
        bench.error("scripts start at the boot address")
    bench.check()


@cocotb.test()
async def test_status_steps_in_rollback(dut):
    """STATUS.STEP runs through the recovery steps in order during a rollback."""
    ops = straight_line(300)
    bench = await start_bench(dut, ops=ops)
    await bench.until(bench.running, 400, "restart")
    start = bench.cycle + 10
    bench.flip_once(1, cm.AUX, 0, lambda cycle, out: cycle >= start)
    steps = []
    while len(steps) < 2 or steps[-1] != cm.RUN or len(bench.rollbacks) < 1:
        step = await bench.read(cm.STATUS) & 7
        if not steps or steps[-1] != step:
            steps.append(step)
        if bench.cycle > start + 400:
            break
    names = [cm.STEP_NAMES[step] for step in steps]
    cocotb.log.info(f"STATUS.STEP seen: {names}")
    order = [cm.RUN, cm.FLUSH, cm.DRAIN, cm.RESTORE, cm.RESTART, cm.RUN]
    position = 0
    for step in steps:
        while position < len(order) and order[position] != step:
            position += 1
        if position == len(order):
            bench.error(f"steps out of order: {names}")
            break
    if cm.RESTORE not in steps or steps[-1] != cm.RUN:
        bench.error(f"RESTORE and the return to RUN not both seen: {names}")
    bench.check()


# -----------------------------------------------------------------------------
# Retry policy
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_retry_window_boundary(dut):
    """The count clears after exactly RETRY.WINDOW equal instructions since the restart."""
    window = 8
    ops = straight_line(400)
    bench = await start_bench(dut, ops=ops)
    await bench.write_checked(cm.RETRY, window << 16 | 1)
    await bench.until(bench.running, 400, "restart")

    # The trail's n-th last beat after its latest restart differs, so n - 1
    # instructions have compared equal when the flag is raised
    plan = [window + 4, window + 1, window]
    state = {"step": 0, "beats": 0, "restart": None}

    def nth_beat(cycle, out):
        restart = bench.last_restart_cycle("trail")
        if restart != state["restart"]:
            state["restart"], state["beats"] = restart, 0
        if state["step"] >= len(plan) or not (out.retire_valid and out.retire_last):
            return False
        state["beats"] += 1
        if state["beats"] == plan[state["step"]]:
            state["step"] += 1
            return True
        return False

    bench.flips.append((1, cm.RETIRE, 0, nth_beat))
    await bench.until(lambda: bench.samples[-1].fatal or bench.done(), 4000, "end")
    await bench.cycles(10)
    cocotb.log.info(f"rollbacks {len(bench.rollbacks)}, fatal {bench.samples[-1].fatal}, "
                    f"model {cm.FATAL_NAMES[bench.model.fatal_cause]}")
    if len(bench.rollbacks) != 2 or bench.model.fatal_cause != cm.PERMANENT:
        bench.error("expected two rollbacks and fatal PERMANENT at the third flag")
    for addr in (cm.CAUSE, cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.STATUS):
        await bench.read_checked(addr)
    bench.check()


# -----------------------------------------------------------------------------
# Counters after a program run in the testbench environment
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_counters_after_random_program(dut):
    """COUNT_*, CAUSE, MISMATCH_GROUP and CHECKPOINT_PC after flips in a random program."""
    config = config_from_env()
    program = progen.random_program(0x7C0, config.nstate, blocks=12, irq_width=len(dut.irq_i),
                                    aux_width=len(dut.aux_i),
                                    weights={"device": 0, "interrupt": 0, "aux": 0,
                                             "load_error": 0})
    env = LockstepEnv(dut, program, seed=0x7C0)
    await env.start()
    await env.run(until=lambda env: env.step == "RUN")
    flips = [(TRAIL, GROUP_RETIRE, 3, env.cycle + 40), (LEAD, GROUP_AUX, 1, env.cycle + 200)]
    for core, group, bit, cycle in flips:
        env.flip(core, group, bit, cycle=cycle)
    result = await env.run()
    reference_run = env.reference()
    env.check_oracle(result, reference_run)

    # Every instruction compares equal exactly once, before or after a rollback
    model = cm.CheckerModel(config)
    model.start_done()
    for core, group, bit, cycle in flips[:result.rollbacks]:
        model.flag(groups=1 << group)
        model.rollback_done()
    for record in reference_run.retired:
        model.instruction_compared(record.next_pc)
    if result.rollbacks != len(flips):
        env.log.error(f"{result.rollbacks} rollbacks for {len(flips)} flips")
    errors = []
    for addr in (cm.COUNT_INSTR, cm.COUNT_ROLLBACK, cm.COUNT_MISMATCH, cm.COUNT_CORRECTED,
                 cm.CAUSE, cm.MISMATCH_GROUP, cm.CHECKPOINT_PC, cm.STATUS):
        value = await env.read(addr)
        if value != model.peek(addr):
            errors.append(f"{cm.REGISTER_NAMES[addr]} 0x{value:08x}, model "
                          f"0x{model.peek(addr):08x}")
    assert result.rollbacks == len(flips) and not errors, "; ".join(errors)
