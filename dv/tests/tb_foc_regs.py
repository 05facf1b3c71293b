# =============================================================================
# tb_foc_regs.py : register access rules of tks_foc
# =============================================================================

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import First, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import (CLEAR_KEY, REGISTERS, SOFTWARE_TRIP_KEY, FocEnv, Recorder,  # noqa: E402
                     SampleSet, ctrl, field_get)
from tb_foc_motor import per_cycle  # noqa: E402

STOPPED, RUNNING, TRIPPED = 0, 1, 2
RESET_PERIOD = 16650

READ_ONLY = ["ID", "HWCFG", "STATUS", "TRIP", "ID_MEAS", "IQ_MEAS", "VD_CMD", "VQ_CMD", "VDC",
             "THETA", "CMP_A", "CMP_B", "CMP_C", "CMP_PERIOD", "CMP_TRIG_DELAY"]
LOCKED = {"PERIOD": 1000, "DEADTIME": 50, "MIN_PULSE": 100, "SAMPLE_TIMEOUT": 500,
          "TRIP_FILTER": 8, "OC_LIMIT": 1000, "SUM_LIMIT": 100, "VDC_MIN": 10, "VDC_MAX": 4000}
STOPPED_ONLY = {name: value for name, value in LOCKED.items() if name != "PERIOD"}
UNLOCKED = {"TRIG_DELAY": 5, "KP_D": 0x1234, "OFFSET_A": 0xFFF0, "IREF": 0x1000_2000,
            "ADVANCE": 0x1000, "MOD_LIMIT": 30000}
UNMAPPED = [0x038, 0x03C, 0x04C, 0x098, 0x09C, 0x0CC, 0x0DC, 0x0E0, 0x100, 0x800, 0xFFC]
MISALIGNED = [0x009, 0x00A, 0x00B, 0x061, 0x0D2]


class Checker:
    """Collects failed checks so that one run reports all of them."""

    def __init__(self, env):
        self.env = env
        self.failures = []

    def check(self, condition, text):
        if not condition:
            self.env.log.error(text)
            self.failures.append(text)
        return condition

    def done(self):
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"


# -----------------------------------------------------------------------------
# Shared steps
# -----------------------------------------------------------------------------

async def wait_state(env, state, limit):
    """Wait up to limit cycles for state_o; returns the cycle in which it is first seen."""
    dut = env.dut
    deadline = env.cycle + limit
    while not (dut.state_o.value.is_resolvable and int(dut.state_o.value) == state):
        remaining = deadline - env.cycle
        if remaining <= 0:
            raise AssertionError(f"state {state} not reached by cycle {deadline}")
        await First(dut.state_o.value_change, Timer(remaining * 3000, unit="ps"))
    return env.cycle


async def start_running(env, mode="DUTY", period=1000, double=1, extra=0, **registers):
    """Write the registers and start the block; returns the cycle it became RUNNING."""
    current = int((await env.read("PERIOD"))[0])
    if registers.get("MIN_PULSE", 0) * 2 > current:
        await env.write_reg("PERIOD", max(current, 2 * registers["MIN_PULSE"]))
    await env.configure(**registers)
    await env.write_reg("PERIOD", period)
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE=mode, DOUBLE=double) | extra)
    return await wait_state(env, RUNNING, 2 * RESET_PERIOD + 2 * period + 8)


async def software_trip(env):
    await env.write_reg("TRIP_CLEAR", SOFTWARE_TRIP_KEY)
    return env.accesses[-1].cycle


def expected_reset(env):
    values = {name: entry[3] for name, entry in REGISTERS.items()}
    values["HWCFG"] = env.adc_w
    values["STATUS"] = 1 << 5
    values["CMP_PERIOD"] = RESET_PERIOD
    return values


async def expect_refused(env, checker, register, value, strb=0xF, label=""):
    """A write that must complete with PSLVERR and leave the register as it was."""
    before = (await env.read(register))[0] if register in REGISTERS and register not in (
        "TRIP_CLEAR",) else None
    error = await env.write(register, value, strb)
    checker.check(error, f"{label}write of {value:#x} to {register} (strobes {strb:#x}) "
                         f"completed without PSLVERR")
    if before is not None and register not in ("STATUS",):
        after = (await env.read(register))[0]
        checker.check(after == before, f"{label}refused write changed {register} from "
                                       f"{before:#x} to {after:#x}")


async def expect_written(env, checker, register, value, readback=None, label=""):
    error = await env.write(register, value)
    checker.check(not error, f"{label}write of {value:#x} to {register} refused")
    if readback is not False:
        data = (await env.read(register))[0]
        expected = value if readback is None else readback
        checker.check(data == expected, f"{label}{register} reads {data:#x} after a write of "
                                        f"{value:#x}, expected {expected:#x}")


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def reset_values(dut):
    env = FocEnv(dut, seed=1)
    await env.start()
    checker = Checker(env)
    for name, value in expected_reset(env).items():
        data, error = await env.read(name)
        checker.check(not error, f"read of {name} refused")
        checker.check(data == value, f"{name} resets to {data:#x}, expected {value:#x}")
    checker.check(int(dut.state_o.value) == STOPPED, "state_o is not STOPPED after reset")
    checker.check(int(dut.irq_o.value) == 0, "irq_o high after reset")
    checker.done()


@cocotb.test()
async def read_only_and_unmapped(dut):
    env = FocEnv(dut, seed=2)
    await env.start()
    checker = Checker(env)
    prdata = Recorder(env, dut.prdata_o)
    controls = [Recorder(env, getattr(dut, name)) for name in
                ("psel_i", "penable_i", "pwrite_i", "pslverr_o")]
    for recorder in (prdata, *controls):
        recorder.start()
    first = env.cycle

    for name in READ_ONLY:
        await expect_refused(env, checker, name, 0xFFFF_FFFF)
    data, error = await env.read("TRIP_CLEAR")
    checker.check(not error and data == 0, f"TRIP_CLEAR reads {data:#x} with error {error}")

    for address in UNMAPPED + MISALIGNED:
        data, error = await env.read(address)
        checker.check(error and data == 0, f"read of {address:#05x}: data {data:#x}, "
                                           f"PSLVERR {error}")
        error = await env.write(address, 0xFFFF_FFFF)
        checker.check(error, f"write to {address:#05x} completed without PSLVERR")
    # Misaligned writes must not reach the aligned register
    await env.write_reg("KP_D", 0x1111)
    await expect_refused(env, checker, 0x061, 0x2222, label="misaligned ")
    data = await env.read_reg("KP_D")
    checker.check(data == 0x1111, f"KP_D reads {data:#x} after a misaligned write")

    # PRDATA is zero except in a cycle that completes an error-free read
    await env.wait_cycles(2)
    last = env.cycle - 1
    data = per_cycle(env, prdata, first, last)
    select, enable, write, error = (per_cycle(env, recorder, first, last) for recorder in controls)
    allowed = (select == 1) & (enable == 1) & (write == 0) & (error == 0)
    bad = np.nonzero((data != 0) & ~allowed)[0]
    checker.check(len(bad) == 0, f"PRDATA nonzero outside an error-free read in {len(bad)} "
                                 f"cycles, first {first + bad[0] if len(bad) else 0}")
    checker.check(np.count_nonzero(allowed & (data != 0)) > 0, "no read returned data")
    checker.done()


@cocotb.test()
async def carrier_registers(dut):
    """A STOPPED valley takes PERIOD and TRIG_DELAY into the carrier, which
    CMP_PERIOD and CMP_TRIG_DELAY show, and neither takes a write."""
    env = FocEnv(dut, seed=9)
    await env.start()
    checker = Checker(env)
    period = 400

    # From reset the first valley is 2 x 16650 cycles after the first cycle
    await env.write_reg("PERIOD", period)
    first = env.reset_cycle + 2 * RESET_PERIOD
    shown = 0
    for delay, valley in ((123, first), (period - 1, first + 2 * period)):
        await env.write_reg("TRIG_DELAY", delay)
        before = await env.read_at("CMP_TRIG_DELAY", valley - 3)
        after = await env.read_at("CMP_TRIG_DELAY", valley)
        checker.check((before.data, after.data) == (shown, delay),
                      f"CMP_TRIG_DELAY reads {before.data} and {after.data} in cycles v - 3 "
                      f"and v of the STOPPED valley v = {valley}, expected {shown} and {delay}")
        data = await env.read_reg("CMP_PERIOD")
        checker.check(data == period, f"CMP_PERIOD reads {data} after the valley of cycle "
                                      f"{valley}, expected {period}")
        for name in ("CMP_TRIG_DELAY", "CMP_PERIOD"):
            await expect_refused(env, checker, name, 0x1_0055, label="carrier, ")
        shown = delay
    checker.done()


@cocotb.test()
async def strobes_and_lock(dut):
    env = FocEnv(dut, seed=3)
    await env.start()
    checker = Checker(env)

    # Partial strobes
    await env.write_reg("KP_Q", 0x0102)
    for strobe in range(15):
        await expect_refused(env, checker, "KP_Q", 0xA5A5_A5A5, strobe)

    # Lock every locked register and field
    await expect_written(env, checker, "LOCK", 1)
    await expect_written(env, checker, "LOCK", 0, readback=1)
    for name, value in LOCKED.items():
        await expect_refused(env, checker, name, value, label="locked ")
        current = await env.read_reg(name)
        await expect_refused(env, checker, name, current, label="locked, same value, ")
    await expect_refused(env, checker, "CTRL", ctrl(SAFE_STATE="ASC_LOW"), label="locked ")
    for name, value in UNLOCKED.items():
        await expect_written(env, checker, name, value, label="locked block, ")
    await expect_written(env, checker, "CTRL", ctrl(MODE="VOLTAGE", DECOUPLE=1, IE_TRIP=1),
                         label="locked block, safe state kept, ")

    # Only a reset clears LOCK
    await env.reset()
    checker.check(await env.read_reg("LOCK") == 0, "LOCK survives a reset")
    for name, value in LOCKED.items():
        readback = value
        await expect_written(env, checker, name, value, readback=readback, label="after reset, ")
    checker.done()


@cocotb.test()
async def stopped_only(dut):
    env = FocEnv(dut, seed=4)
    await env.start()
    checker = Checker(env)
    await start_running(env, "DUTY", period=1000, DEADTIME=20, MIN_PULSE=40)

    for phase in ("running", "tripped"):
        for name, value in STOPPED_ONLY.items():
            await expect_refused(env, checker, name, value, label=f"{phase}, ")
        running = await env.read_reg("CTRL")
        await expect_refused(env, checker, "CTRL", running ^ (1 << 4), label=f"{phase}, ")
        await expect_refused(env, checker, "CTRL", (running & ~0xC0) | (1 << 6),
                             label=f"{phase}, ")
        if phase == "running":
            # Fields that the write leaves alone are not checked
            await expect_written(env, checker, "CTRL", running | (1 << 5), readback=False,
                                 label=f"{phase}, ")
            await expect_written(env, checker, "PERIOD", 1200, label=f"{phase}, ")
            await software_trip(env)
            await env.wait_cycles(2)
            checker.check(int(dut.state_o.value) == TRIPPED, "software trip did not trip")
        else:
            await expect_refused(env, checker, "CTRL", running | 1, label=f"{phase}, enable ")

    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await env.wait_cycles(2)
    checker.check(int(dut.state_o.value) == STOPPED, "clear did not stop the block")
    for name, value in STOPPED_ONLY.items():
        await expect_written(env, checker, name, value, label="stopped, ")
    checker.done()


@cocotb.test()
async def range_checks(dut):
    env = FocEnv(dut, seed=5)
    await env.start()
    checker = Checker(env)
    refused = lambda name, value: expect_refused(env, checker, name, value)  # noqa: E731
    written = lambda name, value: expect_written(env, checker, name, value)  # noqa: E731

    # PERIOD against its minimum and MIN_PULSE (200 from reset)
    for value in (0, 255, 399):
        await refused("PERIOD", value)
    await written("PERIOD", 400)
    await written("MIN_PULSE", 100)
    await refused("PERIOD", 255)
    await written("PERIOD", 256)
    await written("PERIOD", 65535)

    # MIN_PULSE against PERIOD / 2
    await written("PERIOD", 1001)
    await refused("MIN_PULSE", 501)
    await written("MIN_PULSE", 500)
    await written("MIN_PULSE", 0)
    await written("MIN_PULSE", 200)

    # TRIG_DELAY and PERIOD
    await refused("TRIG_DELAY", 1001)
    await refused("TRIG_DELAY", 1002)
    await written("TRIG_DELAY", 1000)
    await refused("PERIOD", 1000)
    await refused("PERIOD", 999)
    await written("PERIOD", 1002)
    await written("TRIG_DELAY", 0)

    # Zero where one is the minimum
    for name, top in (("DEADTIME", 4095), ("SAMPLE_TIMEOUT", 65535), ("TRIP_FILTER", 4095)):
        await refused(name, 0)
        await written(name, top)
        await written(name, 1)

    # Codes 3 of MODE and SAFE_STATE
    await refused("CTRL", ctrl(MODE=3))
    await refused("CTRL", ctrl(SAFE_STATE=3))
    await written("CTRL", ctrl(MODE="DUTY", SAFE_STATE="ASC_HIGH"))
    checker.done()


@cocotb.test()
async def trip_clear_keys(dut):
    env = FocEnv(dut, seed=6)
    await env.start()
    checker = Checker(env)
    await env.write_reg("CTRL", ctrl(IE_TRIP=1))

    for value in (0, 1, CLEAR_KEY ^ 1, SOFTWARE_TRIP_KEY ^ 0x8000_0000):
        await expect_refused(env, checker, "TRIP_CLEAR", value)
    checker.check(not await env.write("TRIP_CLEAR", CLEAR_KEY), "clear refused while STOPPED")

    # Software trip and clear
    cycle = await software_trip(env)
    await env.wait_cycles(2)
    changed = env.cycle_of(env.state.times[-1])
    checker.check(changed == cycle + 1, f"software trip written in cycle {cycle} shows on "
                                        f"state_o in cycle {changed}")
    causes, first = await env.trip_cause()
    checker.check((causes, first) == (0x80, 7), f"TRIP {causes:#x} first {first} after the "
                                                f"software trip")
    checker.check(int(dut.irq_o.value) == 1, "irq_o low with a trip and IE_TRIP")
    await expect_refused(env, checker, "CTRL", ctrl(ENABLE=1, IE_TRIP=1), label="tripped, ")
    checker.check(not await env.write("TRIP_CLEAR", CLEAR_KEY), "clear refused")
    cycle = env.accesses[-1].cycle
    await env.wait_cycles(2)
    changed = env.cycle_of(env.state.times[-1])
    checker.check(changed == cycle + 1 and int(dut.state_o.value) == STOPPED,
                  f"clear in cycle {cycle} shows on state_o in cycle {changed}")
    checker.check(await env.read_reg("TRIP") == 0, "TRIP not cleared")
    checker.check(int(dut.irq_o.value) == 0, "irq_o high after the clear")

    # trip_ni low refuses the clear, before and after HARDWARE latches
    await env.write_reg("TRIP_FILTER", 100)
    env.trip_low()
    await env.wait_cycles(6)
    status = await env.read_reg("STATUS")
    checker.check(field_get("STATUS", status, "TRIP_N") == 0, "STATUS.TRIP_N high")
    await expect_refused(env, checker, "TRIP_CLEAR", CLEAR_KEY, label="trip_ni low, ")
    env.trip_high()
    await env.wait_cycles(6)
    checker.check(int(dut.state_o.value) == STOPPED, "a short trip_ni pulse tripped")
    checker.check(not await env.write("TRIP_CLEAR", CLEAR_KEY), "clear refused after trip_ni")

    await env.write_reg("TRIP_FILTER", 4)
    env.trip_low()
    await env.wait_cycles(20)
    checker.check(int(dut.state_o.value) == TRIPPED, "trip_ni did not trip")
    await expect_refused(env, checker, "TRIP_CLEAR", CLEAR_KEY, label="HARDWARE, trip_ni low, ")
    env.trip_high()
    await env.wait_cycles(6)
    causes, first = await env.trip_cause()
    checker.check((causes, first) == (1, 0), f"TRIP {causes:#x} first {first} after trip_ni")
    checker.check(not await env.write("TRIP_CLEAR", CLEAR_KEY), "clear refused after trip_ni")
    checker.done()


async def stray_at(env, cycle):
    env.adc.stray(cycle, SampleSet(0, 0, 0))


async def first_visible(env, register, bit_mask, count):
    """Offset after a stray set at which a register first reads nonzero under the mask."""
    for offset in range(0, count):
        await env.write_reg("EVENTS", 0xF)
        await env.write_reg("COUNT_DROPPED", 0)
        start = env.cycle + 8
        await stray_at(env, start)
        access = await env.read_at(register, start + offset)
        if access.data & bit_mask:
            return offset
    raise AssertionError(f"{register} never set after a stray set")


@cocotb.test()
async def events_and_counters(dut):
    env = FocEnv(dut, seed=7)
    await env.start()
    checker = Checker(env)

    # STRAY set while STOPPED
    start = env.cycle + 8
    await stray_at(env, start)
    await env.wait_cycles(12)
    checker.check(await env.read_reg("EVENTS") == 1, "EVENTS.STRAY not set by a stray set")
    checker.check(await env.read_reg("COUNT_DROPPED") == 1, "COUNT_DROPPED not counted")
    await env.write_reg("EVENTS", 0xE)
    checker.check(await env.read_reg("EVENTS") == 1, "W1C of other bits cleared STRAY")
    await env.write_reg("EVENTS", 0x1)
    checker.check(await env.read_reg("EVENTS") == 0, "W1C did not clear STRAY")
    await env.write_reg("COUNT_DROPPED", 0x1234)
    checker.check(await env.read_reg("COUNT_DROPPED") == 0, "a write did not clear the counter")

    # Event and counter against a clear in the same cycle
    event = await first_visible(env, "EVENTS", 1, 8) - 1
    count = await first_visible(env, "COUNT_DROPPED", 0xFFFF_FFFF, 8) - 1
    env.log.info(f"stray set in cycle a sets EVENTS.STRAY in cycle a + {event} and counts in "
                 f"cycle a + {count}")
    for register, offset, clear, cases in (
            ("EVENTS", event, 1, ((-1, 1), (0, 1), (1, 0))),
            ("COUNT_DROPPED", count, 0, ((-1, 1), (0, 0), (1, 0)))):
        for shift, expected in cases:
            await env.write_reg("EVENTS", 0xF)
            await env.write_reg("COUNT_DROPPED", 0)
            start = env.cycle + 8
            await stray_at(env, start)
            await env.write_at(register, clear, start + offset + shift)
            await env.wait_cycles(4)
            value = await env.read_reg(register) & 1
            checker.check(value == expected, f"{register} cleared in cycle a + "
                                             f"{offset + shift}: reads {value}, "
                                             f"expected {expected}")
    checker.done()


@cocotb.test()
async def interrupts(dut):
    env = FocEnv(dut, seed=8)
    await env.start()
    checker = Checker(env)

    # Every event: a late answer gives LATE, and the next trigger's early answer
    # meets its update in flight (OVERRUN)
    env.adc.delay = lambda trigger: 990 if len(env.adc.triggers) % 2 else 5
    await start_running(env, "DUTY", period=1000, double=1, DEADTIME=20, MIN_PULSE=40)
    await env.wait_cycles(4000)
    await env.write_reg("CTRL", ctrl(MODE="DUTY", DOUBLE=1))
    await wait_state(env, STOPPED, 2200)
    env.adc.answer = False
    await env.wait_cycles(300)
    await stray_at(env, env.cycle + 4)
    await env.wait_cycles(10)
    events = await env.read_reg("EVENTS")
    checker.check(events == 0xF, f"EVENTS {events:#x}, expected every event")
    checker.check(int(dut.irq_o.value) == 0, "irq_o high with no enable")

    for bit in range(4):
        await env.write_reg("CTRL", ctrl(MODE="DUTY", IE_EVENTS=1 << bit))
        await env.wait_cycles(2)
        checker.check(int(dut.irq_o.value) == 1, f"irq_o low with event {bit} enabled")
        await env.write_reg("EVENTS", 1 << bit)
        await env.wait_cycles(2)
        checker.check(int(dut.irq_o.value) == 0, f"irq_o high after event {bit} cleared")

    # Trip enable
    await env.write_reg("CTRL", ctrl(MODE="DUTY"))
    await software_trip(env)
    await env.wait_cycles(2)
    checker.check(int(dut.irq_o.value) == 0, "irq_o high with a trip and no IE_TRIP")
    await env.write_reg("CTRL", ctrl(MODE="DUTY", IE_TRIP=1))
    await env.wait_cycles(2)
    checker.check(int(dut.irq_o.value) == 1, "irq_o low with a trip and IE_TRIP")
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await env.wait_cycles(2)
    checker.check(int(dut.irq_o.value) == 0, "irq_o high after the clear")
    checker.done()
