# =============================================================================
# test_checker_model.py : unit tests of the lockstep checker model
# =============================================================================

import random
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from model.lockstep import checker_model as cm  # noqa: E402
from model.lockstep.checker_model import CheckerModel, Config, OrderError  # noqa: E402

BUILDS = ["2-64-12", "1-32-4", "4-64-12"]


def model(name="2-64-12", **others):
    return CheckerModel(Config.from_name(name, **others))


def running(name="2-64-12", **others):
    checker = model(name, **others)
    checker.start_done()
    return checker


# -----------------------------------------------------------------------------
# SECDED
# -----------------------------------------------------------------------------

def test_secded_columns():
    columns = cm.SECDED_COLUMNS
    assert columns[:8] == [3, 5, 6, 7, 9, 10, 11, 12]
    assert len(set(columns)) == 32
    assert all(bin(column).count("1") >= 2 for column in columns)
    assert columns == sorted(columns)


def test_secded_round_trip_and_single_errors():
    generator = random.Random(7)
    values = [0, cm.MASK32, 0xDEADBEEF, 1, 1 << 31] + [generator.getrandbits(32)
                                                       for _ in range(200)]
    for value in values:
        code = cm.secded_encode(value)
        assert code >> 39 == 0
        assert cm.secded_decode(code) == (value, cm.CODE_CLEAN)
        for bit in range(39):
            assert cm.secded_decode(code ^ (1 << bit)) == (value, cm.CODE_CORRECTED)


def test_secded_double_errors_detected():
    generator = random.Random(8)
    for value in [0, cm.MASK32] + [generator.getrandbits(32) for _ in range(20)]:
        code = cm.secded_encode(value)
        for first in range(39):
            for second in range(first + 1, 39):
                _, status = cm.secded_decode(code ^ (1 << first) ^ (1 << second))
                assert status == cm.CODE_DOUBLE


def test_secded_matches_package(tmp_path):
    """The package functions give the same code words and decode results."""
    verilator = shutil.which("verilator")
    assert verilator, "verilator is needed to run the package functions"
    generator = random.Random(9)
    vectors = []
    for _ in range(300):
        data = generator.getrandbits(32)
        code = cm.secded_encode(generator.getrandbits(32))
        flips = generator.choice([0, 1, 2])
        for bit in generator.sample(range(39), flips):
            code ^= 1 << bit
        vectors.append((data, code))
    (tmp_path / "vectors.hex").write_text("".join(f"{d:08x} {c:010x}\n" for d, c in vectors))
    bench = tmp_path / "secded_bench.sv"
    bench.write_text("""
module secded_bench;
  import tks_ls_pkg::*;
  int file;
  logic [CodeW-1:0] code;
  logic [DataW-1:0] data;
  secded_result_t result;
  initial begin
    file = $fopen("vectors.hex", "r");
    while ($fscanf(file, "%h %h\\n", data, code) == 2) begin
      result = secded_decode(code);
      $display("VEC %h %h %0d %0d", secded_encode(data), result.data, result.single_error,
               result.double_error);
    end
    $finish;
  end
endmodule
""")
    subprocess.run([verilator, "--binary", "-Wno-fatal", "-O1", "--Mdir", str(tmp_path / "obj"),
                    str(REPO / "rtl/lockstep/tks_ls_pkg.sv"), str(bench),
                    "--top-module", "secded_bench"], check=True, capture_output=True)
    output = subprocess.run([str(tmp_path / "obj" / "Vsecded_bench")], cwd=tmp_path, check=True,
                            capture_output=True, text=True).stdout
    lines = [line.split()[1:] for line in output.splitlines() if line.startswith("VEC ")]
    assert len(lines) == len(vectors)
    for (data, code), (encoded, decoded, single, double) in zip(vectors, lines):
        assert int(encoded, 16) == cm.secded_encode(data)
        expected, status = cm.secded_decode(code)
        flips = bin(code ^ cm.secded_encode(expected)).count("1")
        if flips <= 1:
            assert int(decoded, 16) == expected
            assert (single, double) == (str(int(status == cm.CODE_CORRECTED)), "0")
        else:
            assert double == "1"


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("name", BUILDS)
def test_reset_values(name):
    checker = model(name, boot_addr=0x1000)
    config = checker.config
    expected = {
        cm.ID: 0x544B4C53,
        cm.HWCFG0: config.skew | config.nstate << 8 | config.queue_depth << 16 | 4 << 24,
        cm.HWCFG1: 4 | 4 << 8 | 16 << 16 | 8 << 24,
        cm.HWCFG2: 8,
        cm.CTRL: 1,
        cm.LOCK: 0,
        cm.STATUS: 0,
        cm.CAUSE: 0,
        cm.RETRY: 0x01000003,
        cm.BUS_TIMEOUT: 0x1000,
        cm.SELFTEST_REG: 0,
        cm.INJECT: 0,
        cm.CHECKPOINT_PC: 0x1000,
    }
    for addr, value in expected.items():
        assert checker.read(addr) == (value, False), cm.REGISTER_NAMES[addr]
    for addr in range(cm.MISMATCH_PC, cm.COUNT_INSTR + 4, 4):
        assert checker.read(addr) == (0, False)
    for index in range(4):
        assert checker.read(cm.MEM_BASE + 8 * index) == (0, False)
        assert checker.read(cm.MEM_MASK + 8 * index) == (0, False)


def test_read_only_and_unmapped():
    checker = running()
    for addr, (access, *_rest) in cm.REGISTERS.items():
        if access == "RO":
            before = checker.peek(addr)
            assert checker.write(addr, 0xFFFFFFFF)
            assert checker.peek(addr) == before
    for addr in (0x050, 0x0FC, 0x120, 0x124, 0xFFC, 0x002, 0x011):
        assert checker.read(addr)[1]
        assert checker.write(addr, 0)


def test_partial_strobes_change_nothing():
    checker = running()
    for strb in range(15):
        assert checker.write(cm.CTRL, 0, strb)
        assert checker.write(cm.CAUSE, 0xFF, strb)
    assert checker.ctrl == 1
    assert not checker.write(cm.CTRL, 0x7F00, 0xF)
    assert checker.ctrl == 0x7F00


def test_lock_is_set_only_and_locks_fields():
    checker = running()
    assert not checker.write(cm.LOCK, 0)
    assert checker.lock == 0
    assert not checker.write(cm.LOCK, 0xFFFFFFFF)
    assert checker.read(cm.LOCK) == (1, False)
    assert checker.peek(cm.STATUS) >> 8 & 1
    assert checker.write(cm.LOCK, 0)
    assert checker.write(cm.LOCK, 1)
    for addr in (cm.CTRL, cm.RETRY, cm.BUS_TIMEOUT, cm.MEM_BASE, cm.MEM_MASK + 24):
        before = checker.peek(addr)
        assert checker.write(addr, 0x12345678)
        assert checker.peek(addr) == before
    assert not checker.write(cm.CAUSE, 0xFF)
    assert not checker.write(cm.INJECT, 0x1)
    assert not checker.write(cm.SELFTEST_REG, 0x1)


def test_field_masks():
    checker = running()
    checker.write(cm.CTRL, 0xFFFFFFFF)
    assert checker.peek(cm.CTRL) == 0x7F01
    checker.write(cm.RETRY, 0xFFFFFFFF)
    assert checker.peek(cm.RETRY) == 0xFFFF00FF
    checker.write(cm.BUS_TIMEOUT, 0xFFFFFFFF)
    assert checker.peek(cm.BUS_TIMEOUT) == 0x00FFFFFF
    checker.write(cm.MEM_BASE + 8, 0xFFFFFFFF)
    checker.write(cm.MEM_MASK + 8, 0xFFFFFFFF)
    assert checker.peek(cm.MEM_BASE + 8) == 0xFFFFFFFD
    assert checker.peek(cm.MEM_MASK + 8) == 0xFFFFFFFC
    checker.write(cm.SELFTEST_REG, 0xFFFFFFFE)
    assert checker.peek(cm.SELFTEST_REG) == 0


def test_cause_w1c_event_wins():
    checker = running()
    checker.raise_events(0xFF)
    assert not checker.write(cm.CAUSE, 0x0F)
    assert checker.cause == 0xF0
    assert not checker.write(cm.CAUSE, 0xF0, events=cm.CAUSE_ROLLBACK)
    assert checker.cause == cm.CAUSE_ROLLBACK


@pytest.mark.parametrize("aux_out_w", [1, 8, 32])
def test_inject_range_rule(aux_out_w):
    checker = running(aux_out_w=aux_out_w)
    limits = {cm.FETCH: 32, cm.DATA: 69, cm.RETIRE: 73, cm.AUX: aux_out_w}
    for group, limit in limits.items():
        for bit in (0, limit - 1, limit, 127):
            value = 1 | 1 << 1 | group << 2 | bit << 8
            checker.inject = cm.Inject()
            error = checker.write(cm.INJECT, value)
            assert error == (bit >= limit)
            assert checker.inject.armed == (bit < limit)
            if bit < limit:
                assert checker.peek(cm.INJECT) == value
                assert checker.peek(cm.STATUS) >> 9 & 1


def test_inject_replaced_and_kept_through_rollback():
    checker = running()
    checker.write(cm.INJECT, 1 | cm.DATA << 2 | 5 << 8)
    checker.write(cm.INJECT, 1 | 1 << 1 | cm.RETIRE << 2 | 70 << 8)
    assert checker.inject_target() == (1, cm.RETIRE, 70)
    assert checker.flag(groups=1) == cm.ROLLBACK
    checker.rollback_done()
    assert checker.inject_target() == (1, cm.RETIRE, 70)
    checker.inject_applied()
    assert checker.peek(cm.INJECT) & 1 == 0


def test_windows():
    checker = running()
    assert not checker.is_memory(0x0)
    checker.write(cm.MEM_MASK, 0xFFFF0000)
    assert not checker.is_memory(0x20000004)
    checker.write(cm.MEM_BASE, 0x20000000 | 1)
    assert checker.is_memory(0x20000004)
    assert checker.is_memory(0x2000FFFC)
    assert not checker.is_memory(0x20010000)
    checker.write(cm.MEM_BASE + 8 * 3, 0x80000000 | 1)
    checker.write(cm.MEM_MASK + 8 * 3, 0xFFFFFFFC)
    assert checker.is_memory(0x80000003)
    assert not checker.is_memory(0x80000004)
    checker.write(cm.MEM_BASE + 8 * 3, 0x80000000)
    assert not checker.is_memory(0x80000000)
    assert checker.read(cm.MEM_BASE + 8 * 4)[1]


def test_irq_rule():
    checker = running()
    assert not checker.irq
    checker.raise_events(cm.CAUSE_ROLLBACK)
    assert not checker.irq
    checker.write(cm.CTRL, 1 | cm.CAUSE_ROLLBACK << 8)
    assert checker.irq
    checker.write(cm.CAUSE, cm.CAUSE_ROLLBACK)
    assert not checker.irq
    checker.bus_error(0x40)
    assert checker.irq and checker.peek(cm.BUS_ERR_ADDR) == 0x40
    checker.write(cm.CAUSE, cm.CAUSE_BUS_ERROR)
    assert not checker.irq
    checker.go_fatal(cm.TIMEOUT)
    assert checker.irq and checker.fatal


# -----------------------------------------------------------------------------
# Recovery
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("limit", [0, 1, 3, 5])
def test_retry_limit(limit):
    checker = running()
    checker.write(cm.RETRY, 0x0100 << 16 | limit)
    for _ in range(limit):
        assert checker.flag(groups=1 << cm.RETIRE) == cm.ROLLBACK
        checker.rollback_done()
        checker.instruction_compared(0x100)
    assert checker.flag(groups=1 << cm.RETIRE) == cm.FATAL_OUTCOME
    assert checker.fatal_cause == cm.PERMANENT
    assert checker.count_rollback == limit
    assert checker.count_mismatch == limit + 1
    assert checker.peek(cm.CAUSE) >> 12 == cm.PERMANENT
    assert checker.peek(cm.STATUS) & 7 == cm.FATAL


def test_retry_window_clears_count():
    checker = running()
    checker.write(cm.RETRY, 4 << 16 | 1)
    for _ in range(10):
        assert checker.flag(groups=1) == cm.ROLLBACK
        checker.rollback_done()
        for _ in range(4):
            checker.instruction_compared()
    assert checker.flag(groups=1) == cm.ROLLBACK
    checker.rollback_done()
    for _ in range(3):
        checker.instruction_compared()
    assert checker.flag(groups=1) == cm.FATAL_OUTCOME
    assert checker.fatal_cause == cm.PERMANENT


def test_rollback_disabled_and_causes():
    checker = running()
    checker.write(cm.CTRL, 0)
    assert checker.flag(groups=1 << cm.AUX) == cm.FATAL_OUTCOME
    assert checker.fatal_cause == cm.MISMATCH
    assert checker.count_rollback == 0

    checker = running()
    assert checker.flag(groups=1, device_read_open=True) == cm.FATAL_OUTCOME
    assert checker.fatal_cause == cm.DEVICE_READ

    checker = running()
    checker.go_fatal(cm.TIMEOUT, cm.QUEUE, cm.CHECKPOINT)
    assert checker.fatal_cause == cm.QUEUE
    checker.go_fatal(cm.COMPARE)
    assert checker.fatal_cause == cm.QUEUE


def test_flag_records():
    checker = running(boot_addr=0x200)
    checker.instruction_compared(0x204)
    assert checker.flag(groups=0b0101, parity=True) == cm.ROLLBACK
    assert checker.peek(cm.MISMATCH_GROUP) == 0b0101
    assert checker.peek(cm.MISMATCH_PC) == 0x204
    assert checker.peek(cm.CAUSE) == 0b0101 | cm.CAUSE_ROLLBACK | cm.CAUSE_PARITY
    assert checker.count_mismatch == 1
    assert checker.peek(cm.STATUS) & 7 == cm.FLUSH

    # Parity outside RUN starts nothing
    assert checker.flag(parity=True) is None
    checker.rollback_done()
    assert checker.flag(parity=True) == cm.ROLLBACK
    assert checker.peek(cm.MISMATCH_GROUP) == 0
    assert checker.count_mismatch == 1
    assert checker.count_rollback == 2


def test_restore_reads():
    checker = running()
    checker.flag(groups=1)
    checker.flushed()
    checker.drained()
    checker.restore_read(cm.CODE_CORRECTED)
    checker.restore_read(cm.CODE_CLEAN)
    assert checker.count_corrected == 1 and checker.cause & cm.CAUSE_CORRECTED
    checker.restore_read(cm.CODE_DOUBLE)
    assert checker.fatal_cause == cm.CHECKPOINT


def test_drain_timeout():
    checker = running()
    checker.write(cm.BUS_TIMEOUT, 100)
    checker.flag(groups=1)
    checker.flushed()
    checker.drain_cycles(100)
    assert not checker.fatal
    checker.drain_cycles(101)
    assert checker.fatal_cause == cm.TIMEOUT


def test_counters_saturate_and_wrap():
    checker = running()
    checker.count_rollback = cm.MASK32
    checker.count_instr = cm.MASK32
    checker.count_corrected = cm.MASK32
    checker.write(cm.RETRY, 0xFFFF00FF)
    checker.flag(groups=1)
    checker.corrected()
    checker.rollback_done()
    checker.instruction_compared()
    assert checker.count_rollback == cm.MASK32
    assert checker.count_corrected == cm.MASK32
    assert checker.count_instr == 0


def test_selftest():
    checker = running(aux_out_w=8)
    assert checker.budgets.selftest_cycles == 370
    checker.write(cm.SELFTEST_REG, 1)
    assert checker.peek(cm.SELFTEST_REG) == cm.ST_RUNNING << 1
    checker.selftest_run_cycles(369)
    checker.write(cm.SELFTEST_REG, 1)
    assert checker.selftest == cm.ST_RUNNING
    checker.selftest_run_cycles(1)
    assert checker.peek(cm.STATUS) >> 4 & 3 == cm.ST_PASS
    checker.write(cm.SELFTEST_REG, 1)
    checker.selftest_run_cycles(3, missed=True)
    assert checker.fatal_cause == cm.SELFTEST
    assert checker.selftest == cm.ST_FAIL


@pytest.mark.parametrize("name", BUILDS)
def test_budgets(name):
    config = Config.from_name(name)
    limits = cm.budgets(config)
    assert limits.fetch_added == 0
    assert limits.memory_read_limit(2) == 3
    assert limits.detection == config.skew + 2
    assert limits.rollback == config.nstate + 4 + config.skew + 16


# -----------------------------------------------------------------------------
# Data port ordering
# -----------------------------------------------------------------------------

def memory_checker():
    checker = running()
    checker.write(cm.MEM_BASE, 0x10000000 | 1)
    checker.write(cm.MEM_MASK, 0xFFFF0000)
    return checker, checker.dport


def test_memory_read_waits_for_write_to_its_word():
    _, port = memory_checker()
    write = port.take(0x10000010, True, 0xF, 0x55)
    read = port.take(0x10000010, False)
    assert read.memory and write.memory
    assert "older write" in port.issue_error(read)
    with pytest.raises(OrderError):
        port.issue(0x10000010, False)
    port.compared()
    port.compared()
    port.retired()
    assert port.issue(0x10000010, True, 0xF, 0x55) is write
    assert port.issue(0x10000010, False) is read


def test_memory_read_passes_write_to_other_word():
    _, port = memory_checker()
    port.take(0x10000010, True, 0xF, 0x55)
    read = port.take(0x10000014, False)
    assert port.issue(0x10000014, False) is read


def test_memory_read_never_passes_device_read():
    _, port = memory_checker()
    device = port.take(0x40000000, False)
    read = port.take(0x10000000, False)
    assert not device.memory
    assert "device read" in port.issue_error(read)
    with pytest.raises(OrderError):
        port.issue(0x40000000, False)
    port.compared()
    assert port.issue(0x40000000, False) is device
    assert port.issue(0x10000000, False) is read


def test_queue_in_order_and_commit_needs_both_compares():
    _, port = memory_checker()
    first = port.take(0x10000000, True, 0xF, 1)
    second = port.take(0x40000000, False)
    port.compared()
    port.compared()
    assert "committed" in port.issue_error(first)
    assert "passed" in port.issue_error(second)
    port.retired()
    assert first.committed
    port.issue(0x10000000, True, 0xF, 1)
    port.issue(0x40000000, False)


def test_flag_wins_over_commit_and_release():
    checker, port = memory_checker()
    write = port.take(0x10000000, True, 0xF, 1)
    device = port.take(0x40000000, False)
    port.compared()
    checker.flag(groups=1)
    port.compared()
    port.retired()
    assert not write.committed and not device.compared
    checker.flushed()
    assert write.dropped and device.dropped
    with pytest.raises(OrderError):
        port.issue(0x10000000, True, 0xF, 1)


def test_committed_writes_drain_after_flag():
    checker, port = memory_checker()
    write = port.take(0x10000000, True, 0xF, 1)
    port.compared()
    port.retired()
    checker.flag(groups=1)
    checker.flushed()
    assert port.committed_unissued() == [write]
    port.issue(0x10000000, True, 0xF, 1)
    checker.go_fatal(cm.TIMEOUT)
    assert checker.fatal


def test_responses_in_order_with_posted_writes():
    """Read owed, posted write, read, both reads answered back to back."""
    _, port = memory_checker()
    first = port.take(0x10000000, False)
    write = port.take(0x10000100, True, 0xF, 9)
    third = port.take(0x10000004, False)
    port.issue(0x10000000, False)
    port.issue(0x10000004, False)
    port.system_response(0x11)
    port.system_response(0x33)
    assert port.posted_owed(third) == 1
    assert port.core_response(0x11, False) is first
    assert port.core_response(0, False) is write
    with pytest.raises(OrderError):
        port.core_response(0x11, False)
    assert port.core_response(0x33, False) is third


def test_device_read_open_span():
    checker, port = memory_checker()
    port.take(0x40000000, False)
    port.compared()
    port.issue(0x40000000, False)
    assert port.device_read_open()
    port.retired()
    assert not port.device_read_open()


def test_bus_error_on_released_write():
    checker, port = memory_checker()
    port.take(0x40000010, True, 0xF, 3)
    port.compared()
    port.retired()
    port.issue(0x40000010, True, 0xF, 3)
    port.system_response(0, True)
    assert checker.peek(cm.BUS_ERR_ADDR) == 0x40000010
    assert checker.cause & cm.CAUSE_BUS_ERROR and checker.irq


# -----------------------------------------------------------------------------
# Scripted core of the directed checks
# -----------------------------------------------------------------------------

def run_script_alone(ops, seed, nstate=64):
    """A scripted core straight on the system, random ready and answer delays."""
    sys.path.insert(0, str(REPO / "dv" / "tests"))
    from ls_check_script import ScriptCore, script_pc
    from model.lockstep.core import BusPort, CoreIn, System

    generator = random.Random(seed)
    system = System()
    core = ScriptCore(ops, nstate, data_depth=generator.choice([1, 2, 4]))
    fetch, data = BusPort(generator, 0.7, (1, 4)), BusPort(generator, 0.7, (1, 4))
    events = []
    core.clock(CoreIn(restart=1, restart_pc=script_pc(0)))
    for cycle in range(1, 5000):
        if core.idle:
            break
        out = core.outputs()
        fetch.next_ready()
        data.next_ready()
        inp = CoreIn(fetch_req_ready=fetch.ready, data_req_ready=data.ready)
        answer = fetch.answer(cycle)
        if answer:
            inp.fetch_rsp_valid = 1
        answer = data.answer(cycle)
        if answer:
            inp.data_rsp_valid, inp.data_rsp_rdata, inp.data_rsp_error = 1, answer[1], answer[2]
        if out.fetch_req_valid and fetch.ready:
            fetch.accept(cycle, 0, 0)
        if out.data_req_valid and data.ready:
            addr, be = out.data_req_addr, out.data_req_be
            if out.data_req_write:
                system.write(addr, out.data_req_wdata, be)
                events.append(("write", addr, be, out.data_req_wdata))
                data.accept(cycle, 0, 0)
            else:
                word, error = system.read(addr, be)
                if not system.is_memory(addr):
                    events.append(("read", addr, be, word))
                data.accept(cycle, word, int(error))
        core.clock(inp)
    assert core.idle, "scripted core did not finish"
    assert not core.errors, core.errors
    return events, core.arch


def test_script_core_alone():
    sys.path.insert(0, str(REPO / "dv" / "tests"))
    from ls_check_script import alu, read, run_script, trap, write
    from model.lockstep.core import DATA_BASE, DEVICE_BASE, System

    generator = random.Random(3)
    for seed in range(20):
        ops = []
        for number in range(40):
            choice = generator.randrange(5)
            if choice == 0:
                ops.append(write(DATA_BASE + 4 * generator.randrange(8), number))
            elif choice == 1:
                ops.append(read(DATA_BASE + 4 * generator.randrange(8), 8 + number % 8))
            elif choice == 2:
                ops.append(read(DEVICE_BASE + 0x20, 20))
            elif choice == 3:
                ops.append(trap([(2, number), (3, number), (4, number)]))
            else:
                ops.append(alu(30, number))
        expected = run_script(ops, System())
        events, state = run_script_alone(ops, seed)
        assert events == expected.events
        assert state == expected.state


# -----------------------------------------------------------------------------
# Software header
# -----------------------------------------------------------------------------

def header_values():
    """Plain numeric defines of the lockstep software header."""
    import re
    values = {}
    pattern = re.compile(r"^#define\s+TKS_LS_(\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u\)?\s*$")
    shifted = re.compile(r"^#define\s+TKS_LS_(\w+)\s+\((0x[0-9A-Fa-f]+|\d+)u << (\d+)\)\s*$")
    for line in (REPO / "sw" / "tks_lockstep_regs.h").read_text().splitlines():
        match = shifted.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0) << int(match.group(3))
            continue
        match = pattern.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    assert values, "no defines parsed from the lockstep header"
    return values


def test_header_matches_model():
    values = header_values()
    for addr, name in cm.REGISTER_NAMES.items():
        assert values[name] == addr, name
    assert values["ID_VALUE"] == cm.BLOCK_ID
    assert values["CTRL_RESET"] == cm.REGISTERS[cm.CTRL][2]
    assert values["RETRY_RESET"] == cm.REGISTERS[cm.RETRY][2]
    assert values["BUS_TIMEOUT_RESET"] == cm.REGISTERS[cm.BUS_TIMEOUT][2]
    assert values["CTRL_ROLLBACK_EN"] | values["CTRL_IRQ_EN_MASK"] == cm.REGISTERS[cm.CTRL][3]
    assert values["RETRY_LIMIT_MASK"] | values["RETRY_WINDOW_MASK"] == cm.REGISTERS[cm.RETRY][3]
    assert values["BUS_TIMEOUT_MASK"] == cm.REGISTERS[cm.BUS_TIMEOUT][3]
    assert values["CAUSE_W1C_MASK"] == cm.CAUSE_EVENTS
    assert values["CAUSE_ROLLBACK"] == cm.CAUSE_ROLLBACK
    assert values["CAUSE_CORRECTED"] == cm.CAUSE_CORRECTED
    assert values["CAUSE_PARITY"] == cm.CAUSE_PARITY
    assert values["CAUSE_BUS_ERROR"] == cm.CAUSE_BUS_ERROR
    assert values["CAUSE_FETCH_STRAY"] == cm.CAUSE_FETCH_STRAY
    assert values["CAUSE_DATA_STRAY"] == cm.CAUSE_DATA_STRAY
    assert values["CAUSE_FATAL"] == cm.CAUSE_FATAL
    assert (values["INJECT_ARM"] | values["INJECT_CORE_TRAIL"] | values["INJECT_GROUP_MASK"]
            | values["INJECT_BIT_MASK"]) == cm.REGISTERS[cm.INJECT][3]
    assert values["FETCH_BITS"] == cm.FETCH_PAYLOAD_W
    assert values["DATA_BITS"] == cm.DATA_PAYLOAD_W
    assert values["RETIRE_BITS"] == cm.RETIRE_PAYLOAD_W
    for name, code in cm.FATAL_NAMES.items():
        assert values[f"FATAL_{code}"] == name
    for code, name in cm.STEP_NAMES.items():
        assert values[f"STEP_{name}"] == code
