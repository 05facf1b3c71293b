# =============================================================================
# tb_safety.py : top-level tests of registers, watchdog and escalation
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import ArrayObject
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from model.scu import regs_model as model
from safety_apb import LevelMonitor, now_ps, resolve
from safety_probe import LatencyProbe, PinWatch, cycles_between, pins_low, report_latency
from scu_seq import QUIET_REFERENCE, Scu, pins_high
from tb_env import REF_PERIOD_PS, REG, SYS_PERIOD_PS

SEED = 0x5AFE
WRONG_TOKEN = 0x0BADC0DE

UNMAPPED = (0x06C, 0x0FC, 0x104, 0x11C, 0x15C, 0x160, 0x1FC, 0x220, 0x2FC, 0x31C, 0x7FC,
            0x838, 0x83C, 0x868, 0xFFC)

ZERO_AFTER_RESET = (
    "KEY", "LOCK", "ERR", "LATE_ADDR", "CMD", "CAUSE", "NMI", "PIN_STATUS",
    "POS_A", "POS_B", "SPEED_A", "SPEED_B", "XC_DIFF", "ALIGN_ADJ", "ANGLE_A", "ANGLE_B",
    "REF_LOCK", "REF_CAUSE", "ESC_STATUS", "WDG_COUNT", "CHALLENGE", "SEQUENCE", "SNAPSHOT",
    "ESC_TIMER",
)

# Clock monitor limits around the nominal ratio (19.2 reference edges per 256 system
# cycles, 213.3 system edges per 16 reference cycles)
MONITOR_SYSTEM = {"REFCLK_INTERVAL": 256, "REFCLK_MIN": 16, "REFCLK_MAX": 23,
                  "REFCLK_MISS": 32}
MONITOR_REFERENCE = {"SYSCLK_INTERVAL": 16, "SYSCLK_MIN": 200, "SYSCLK_MAX": 228}

# Backup timer settings: REFCLK_MISS, BACKUP_DELAY and BACKUP_PULSE apart from their defaults
BACKUP_MONITOR = {"REFCLK_MISS": 16, "BACKUP_DELAY": 300, "BACKUP_PULSE": 16}

CLOCK_STOP_PHASES = 4
SYSTEM_SCAN_CYCLES = 8

# Stage-two cases: PRESCALE, ESC_DELAY, RST_PULSE
STAGE_TWO_PRESCALE_0 = [(0, 1, 1), (0, 0xFFFF, 3)]
STAGE_TWO_PRESCALE_255 = [(255, 1, 1), (255, 40, 2)]


async def start(dut, **kwargs):
    scu = Scu(dut, **kwargs)
    await scu.power_on()
    scu.quiet_apb_master()
    return scu


def status_bit(name):
    return REG["STATUS_" + name]


async def wait_state(scu, state, limit=64):
    """Poll ESC_STATUS until the escalation state is reached."""
    for _ in range(limit):
        current = await scu.escalation_state()
        if current == state:
            return
    raise AssertionError(f"escalation state {model.STATE_NAMES.get(current, current)}, "
                         f"expected {model.STATE_NAMES[state]}")


async def wait_in_step(scu, limit=200):
    """Read REF_ID until the bridge answers, checking every answer it gives."""
    refusals = 0
    for _ in range(limit):
        result = await scu.apb.read(scu.offset("REF_ID"))
        if not result.error:
            assert result.data == 0x544B5352, f"REF_ID read 0x{result.data:08x} after a reset"
            return refusals
        refusals += 1
    raise AssertionError(f"bridge refused {limit} reads in a row")


def wrong_token(scu):
    return REG["FIXED_KICK_KEY"] ^ 1 if not scu.options.has_chal_resp else WRONG_TOKEN


def flip_config_bit(handle, word, bit):
    """Deposit a single-bit upset into a configuration word register."""
    if isinstance(handle, ArrayObject):
        handle[word].value = resolve(handle[word]) ^ (1 << bit)
        return
    value = resolve(handle)
    handle.value = value ^ (1 << (32 * word + bit))


async def retime_clock(scu, clock_name, period_ps):
    """Replace a running clock by one of another period, from its falling edge."""
    tb = scu.tb
    signal = scu.dut.clk_sys_i if clock_name == "sys" else scu.dut.clk_ref_i
    old = tb.sys_clock if clock_name == "sys" else tb.ref_clock
    await FallingEdge(signal)
    old.stop()
    clock = Clock(signal, period_ps, unit="ps")
    clock.start(start_high=False)
    if clock_name == "sys":
        tb.sys_clock = clock
    else:
        tb.ref_clock = clock
    return now_ps()


async def restart_ref_clock(scu):
    """Start the stopped reference clock again with its edges clear of clk_sys edges."""
    await RisingEdge(scu.dut.clk_sys_i)
    await Timer(700, unit="ps")
    scu.tb.ref_clock.start(start_high=True)


class Traffic:
    """Background reads of both banks, each answer checked when it is not refused."""

    EXPECTED = {"ID": 0x544B5355, "REF_ID": 0x544B5352}

    def __init__(self, scu, names=("ID", "REF_ID")):
        self.scu = scu
        self.names = names
        self.running = True
        self.done = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        scu = self.scu
        index = 0
        while self.running:
            name = self.names[index % len(self.names)]
            index += 1
            result = await scu.apb.read(scu.offset(name))
            if result.error:
                continue
            self.done += 1
            expected = self.EXPECTED.get(name)
            if expected is not None:
                assert result.data == expected, f"{name} read 0x{result.data:08x} under traffic"

    async def stop(self):
        self.running = False
        await self.task

    def cut(self):
        """Stop at once, as a reset of the requester does."""
        self.running = False
        self.task.cancel()
        self.scu.apb.abort()


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_register_reset_values(dut):
    scu = await start(dut)
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        value = await scu.check_read(reg.name)
        allowed = REG["REF_CAUSE_SYSCLK_MISS"] if reg.name == "REF_CAUSE" else 0
        if reg.name in ZERO_AFTER_RESET:
            assert value & ~allowed == 0, f"{reg.name} reads 0x{value:08x} after reset"

    # system status
    status = await scu.read("STATUS")
    defined = sum(status_bit(name) for name in (
        "ARMED", "STAGE", "SYS_READY", "REF_RESET", "REFCLK_OK", "BANK_LOCKED", "REF_A",
        "REF_B", "DOOR_OPEN", "STANDSTILL", "BRIDGE_IN_STEP"))
    expected = status_bit("REFCLK_OK") | status_bit("STANDSTILL") | status_bit("BRIDGE_IN_STEP")
    assert status & defined == expected, f"STATUS 0x{status:03x} after reset"
    assert pins_low(dut) and resolve(dut.nmi_o) == 0
    assert resolve(dut.sys_rst_req_o) == 0

    # unmapped addresses
    for offset in UNMAPPED:
        result = await scu.apb.read(offset)
        assert result.error and result.data == 0, f"read of unmapped 0x{offset:03x}"
        result = await scu.apb.write(offset, 0xFFFFFFFF)
        assert result.error, f"write of unmapped 0x{offset:03x} accepted"


@cocotb.test()
async def test_register_access_types(dut):
    scu = await start(dut)
    rng = random.Random(SEED)
    all_regs = model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS

    # RW round trip, reference words within their fields to keep the range rules exact
    for reg in model.REFERENCE_REGISTERS + model.SYSTEM_REGISTERS:
        if reg.access != "RW" or reg.name in ("KEY", "LOCK", "REF_LOCK"):
            continue
        values = [rng.getrandbits(32), 0xFFFFFFFF, 0]
        for value in values:
            if scu.regs.is_reference(scu.offset(reg.name)):
                value &= reg.mask
            await scu.check_write(reg.name, value)
            await scu.check_read(reg.name)

    # monitor limits back to reset values, or the bridge refuses as the clock is out of range
    for name in ("REFCLK_INTERVAL", "REFCLK_MIN", "REFCLK_MAX", "REFCLK_MISS"):
        await scu.check_write(name, scu.regs.by_offset[scu.offset(name)].reset)
    await ClockCycles(dut.clk_sys_i, 3 * 1024)

    # RO writes refused without a key error
    await scu.write_raw("ERR", 0x7)
    for reg in all_regs:
        if reg.access == "RO":
            await scu.check_write(reg.name, 0xFFFFFFFF)
            await scu.check_read(reg.name)
    assert await scu.read("ERR") == 0, "RO write set an ERR bit"

    # WO reads return zero
    for reg in all_regs:
        if reg.access == "WO":
            assert await scu.read(reg.name) == 0, f"{reg.name} read not zero"

    # PSTRB other than 0xF
    for name in ("KEY", "CMD", "SETTLE", "CRC_REF", "PRESCALE", "REF_CRC_REF", "ERR"):
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            await scu.check_write(name, 0x1234_5678 & scu.regs.by_offset[scu.offset(name)].mask,
                                  strobe)
            await scu.check_read(name)
            assert await scu.read("KEY") == 0, f"{name} strobe {strobe:x} left the unlock"

    # W1C on ERR
    await scu.write_raw("CMD", 1, expect_error=True)
    assert await scu.read("ERR") & REG["ERR_KEY_ERR"], "KEY_ERR not set"
    await scu.write_raw("ERR", 0)
    assert await scu.read("ERR") & REG["ERR_KEY_ERR"], "ERR write of zero cleared KEY_ERR"
    await scu.write_raw("ERR", REG["ERR_KEY_ERR"])
    assert await scu.read("ERR") == 0, "ERR write of one did not clear KEY_ERR"


@cocotb.test()
async def test_write_keys(dut):
    scu = await start(dut)

    # pending bit, withdrawal
    assert await scu.read("KEY") == 0
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    assert await scu.read("KEY") == 1, "KEY does not report the pending unlock"
    await scu.write_raw("KEY", 0x12345678)
    assert await scu.read("KEY") == 0, "another KEY value did not withdraw the unlock"

    # protected write without a key
    await scu.check_write("CMD", 1, unlock=False)
    assert await scu.read("ERR") & REG["ERR_KEY_ERR"]
    assert await scu.read("CMD") == 0
    await scu.write_raw("ERR", 0x7)

    # reads and unprotected writes keep it, one protected write consumes it
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    await scu.read("CMD")
    await scu.read("PRESCALE")
    await scu.write_raw("ERR", 0)
    await scu.write_raw("NMI", 0)
    assert await scu.read("KEY") == 1, "a read or unprotected write consumed the unlock"
    await scu.check_write("CMD", 2, unlock=False)
    assert await scu.read("KEY") == 0
    await scu.check_write("CMD", 3, unlock=False)
    assert await scu.read("CMD") == 2, "second protected write after one unlock accepted"
    await scu.write_raw("ERR", 0x7)

    # a refused protected write consumes it
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    await scu.check_write("CMD", 1, strobe=0x3, unlock=False)
    assert await scu.read("KEY") == 0, "strobe-refused write left the unlock"
    await scu.check_write("CMD", 1, unlock=False)
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    await scu.check_write("WDG_CLOSE", 5, unlock=False)
    assert await scu.read("KEY") == 0, "value-refused reference write left the unlock"
    await scu.check_write("WDG_CLOSE", 64, unlock=False)
    assert await scu.read("WDG_CLOSE") == 16

    # one unlock serves either bank
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    await scu.check_write("PRESCALE", 7, unlock=False)
    await scu.check_write("SETTLE", 9, unlock=False)
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    await scu.check_write("SETTLE", 9, unlock=False)
    await scu.check_write("PRESCALE", 8, unlock=False)
    assert await scu.read("PRESCALE") == 7 and await scu.read("SETTLE") == 9
    assert await scu.read("ERR") & REG["ERR_KEY_ERR"], "refused reference write set no KEY_ERR"


@cocotb.test()
async def test_lock_rules(dut):
    scu = await start(dut)
    groups = {
        "LOCK": [reg for reg in model.SYSTEM_REGISTERS if reg.group is not None],
        "REF_LOCK": [reg for reg in model.REFERENCE_REGISTERS if reg.group is not None],
    }
    for lock_name, regs in groups.items():
        for group in range(4):
            await scu.check_write(lock_name, 1 << group)
            await scu.check_write(lock_name, 0)
            await scu.check_read(lock_name)
            for reg in regs:
                value = reg.reset ^ 1 if reg.name != "WDG_OPEN" else 1
                await scu.check_write(reg.name, value & reg.mask)
                await scu.check_read(reg.name)
            assert await scu.read("KEY") == 0
    assert await scu.read("LOCK") == 0xF and await scu.read("REF_LOCK") == 0xF

    # a system reset clears only the system bank
    await scu.system_reset()
    await wait_in_step(scu)
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        await scu.check_read(reg.name)
    assert await scu.read("REF_LOCK") == 0xF, "reference lock lost in a system reset"
    await scu.check_write("PRESCALE", 3)

    # a reference reset clears only the reference bank
    await scu.check_write("LOCK", 0x5)
    await scu.reference_reset()
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        await scu.check_read(reg.name)
    assert await scu.read("LOCK") == 0x5, "system lock changed by a reference reset"
    await scu.check_write("PRESCALE", 3)


@cocotb.test()
async def test_reference_write_value_rules(dut):
    scu = await start(dut)
    cases = [("WDG_CLOSE", 15), ("WDG_CLOSE", 16), ("WDG_CLOSE", model.WDG_CLOSE_MAX),
             ("WDG_CLOSE", model.WDG_CLOSE_MAX + 1), ("WDG_CLOSE", 0),
             ("WDG_OPEN", model.WDG_CLOSE_MAX), ("WDG_OPEN", model.WDG_CLOSE_MAX + 1),
             ("WDG_CLOSE", 100), ("WDG_OPEN", 100), ("WDG_OPEN", 101), ("WDG_CLOSE", 99),
             ("WDG_CLOSE", 16), ("WDG_OPEN", 0), ("WDG_CLOSE", 16),
             ("ESC_DELAY", 0), ("ESC_DELAY", 1), ("ESC_DELAY", 0xFFFF),
             ("RST_PULSE", 0), ("RST_PULSE", 1), ("RST_PULSE", 0xFF),
             ("CHAL_SEED", 0), ("CHAL_SEED", 0x80000000)]
    for name, value in cases:
        await scu.check_write(name, value)
        await scu.check_read(name)


@cocotb.test()
async def test_reference_access_refused_in_reference_reset(dut):
    scu = await start(dut)

    # A served read first leaves non-zero data in the bridge response, which a
    # refused read must not return.
    served = await scu.apb.read(scu.offset("REF_ID"))
    assert not served.error and served.data == 0x544B5352, "REF_ID not served before the reset"
    dut.rst_ref_ni.value = 0
    await ClockCycles(dut.clk_sys_i, 8)
    assert await scu.read("STATUS") & status_bit("REF_RESET"), "REF_RESET not reported"
    for offset, write in ((scu.offset("REF_ID"), False), (scu.offset("KICK"), True),
                          (scu.offset("REF_CAUSE"), False)):
        result = await scu.apb.access(offset, write, 0x1)
        assert result.error and result.wait_cycles == 0, \
            f"0x{offset:03x} in reference reset: PSLVERR {int(result.error)} after " \
            f"{result.wait_cycles} wait cycles"
        assert result.data == (1 if write else 0)
    assert await scu.read("ID") == 0x544B5355

    # first access once the system side sees the reset end, refused at once or performed
    await scu.write_raw("ERR", 0x7)
    dut.rst_ref_ni.value = 1
    for _ in range(200):
        await RisingEdge(dut.clk_sys_i)
        result = await scu.apb.read(scu.offset("STATUS"))
        if not result.data & status_bit("REF_RESET"):
            break
    for _ in range(64):
        result = await scu.apb.read(scu.offset("REF_ID"))
        if not result.error:
            break
        assert result.wait_cycles == 0, \
            f"reference read after reset ended in PSLVERR after {result.wait_cycles} wait cycles"
    assert not result.error and result.data == 0x544B5352, "reference bank never answered"
    errors = await scu.read("ERR")
    assert errors == 0, f"ERR 0x{errors:x} after reads around the reference reset"


# -----------------------------------------------------------------------------
# Arming, trips and recovery
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_arm_trip_recover_rearm(dut):
    scu = await start(dut)
    await scu.bring_up()
    assert await scu.escalation_state() == model.ARMED
    assert await scu.read("STATUS") & status_bit("ARMED")

    probe = LatencyProbe(dut)
    result = await scu.write_raw("SWTRIP", 1)
    await probe.wait()
    report_latency("software trip", probe.latency(result.access_time))
    await wait_state(scu, model.STAGE1)
    assert await scu.read("CAUSE") == REG["CAUSE_SW_TRIP"]
    await ClockCycles(dut.clk_sys_i, 8)
    assert resolve(dut.nmi_o) == 1, "NMI not raised at stage one"

    # recovery leaves the pins low until the next ARM
    await scu.recover()
    assert await scu.escalation_state() == model.SAFE
    await scu.write_raw("NMI", 1)
    await ClockCycles(dut.clk_sys_i, 8)
    assert pins_low(dut) and resolve(dut.nmi_o) == 0
    await scu.arm()
    await scu.wait_pins_high(64)
    assert await scu.escalation_state() == model.ARMED


@cocotb.test()
async def test_arm_refused_for_each_missing_condition(dut):
    scu = await start(dut)
    cases = ["system bank unlocked", "system CRC wrong", "reference bank unlocked",
             "reference CRC wrong", "positions unreferenced", "system cause latched",
             "reference cause latched", "no unlock", "wrong ARM value", "none"]
    for case in cases:
        await scu.power_cycle()
        reference = dict(QUIET_REFERENCE)
        system = {"ENC_CTRL": 0x3 if scu.options.has_enc1 else 0x1}
        await scu.configure(system, reference)
        system_crc = scu.regs.system_crc() ^ (case == "system CRC wrong")
        reference_crc = scu.regs.reference_crc() ^ (case == "reference CRC wrong")
        await scu.write("CRC_REF", system_crc)
        await scu.write("LOCK", 0x7 if case == "system bank unlocked" else 0xF)
        await scu.write("REF_CRC_REF", reference_crc)
        await scu.write("REF_LOCK", 0xB if case == "reference bank unlocked" else 0xF)
        await scu.wait_crc_valid()
        await scu.clear_causes()
        if case != "positions unreferenced":
            await scu.preset_positions()
        if case == "system cause latched":
            await scu.write_raw("SWTRIP", 1)
        if case == "reference cause latched":
            await scu.write_raw("KICK", wrong_token(scu), expect_error=True)
        await ClockCycles(dut.clk_sys_i, 8)

        if case == "none":
            await scu.arm()
            assert await scu.escalation_state() == model.ARMED, "ARM refused with all conditions"
            continue
        if case != "no unlock":
            await scu.write_raw("KEY", REG["UNLOCK_KEY"])
        value = REG["ARM_KEY"] ^ (case == "wrong ARM value")
        await scu.write_raw("ARM", value, expect_error=True)
        state = await scu.escalation_state()
        assert state == model.SAFE, f"ARM with {case}: state {model.STATE_NAMES.get(state)}"
        assert pins_low(dut)


@cocotb.test()
async def test_trip_then_clear_while_armed(dut):
    scu = await start(dut)
    await scu.bring_up()
    watch = PinWatch(dut)
    await scu.write_raw("SWTRIP", 1)
    await scu.write_raw("CAUSE", 0xFFFFFFFF)
    await ClockCycles(dut.clk_sys_i, 200)
    assert pins_low(dut) and not watch.pins.rises(), "pins energized again after the clear"
    assert await scu.read("CAUSE") & REG["CAUSE_SW_TRIP"], "cause cleared while ARMED"
    await wait_state(scu, model.STAGE1)

    await scu.recover()
    await ClockCycles(dut.clk_sys_i, 50)
    assert not watch.pins.rises(), "pins energized by the recovery alone"
    await scu.arm()
    await scu.wait_pins_high(64)
    watch.stop()


@cocotb.test()
async def test_system_reset_while_armed_then_command(dut):
    scu = await start(dut)
    await scu.bring_up()
    watch = PinWatch(dut)
    await scu.system_reset()

    # KEY and CMD from the first cycle out of reset
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    await scu.write_raw("CMD", REG["CMD_BRAKE"] | REG["CMD_CHAIN"])
    await ClockCycles(dut.clk_sys_i, 400)
    assert pins_low(dut) and not watch.pins.rises(), "pins energized after the system reset"
    await wait_in_step(scu)
    await wait_state(scu, model.STAGE1)
    assert await scu.read("REF_CAUSE") & REG["REF_CAUSE_NOT_READY"], "NOT_READY not recorded"
    watch.stop()


@cocotb.test()
async def test_lock_rewrite_while_armed_keeps_pins(dut):
    scu = await start(dut)
    await scu.bring_up()
    watch = PinWatch(dut)
    sequence = await scu.read("SEQUENCE")
    crc_ready = REG["CRC_STATUS_GOOD"] | REG["CRC_STATUS_VALID"]

    # bits already set, and no bits, in both banks with the key
    for name, status_name in (("LOCK", "CRC_STATUS"), ("REF_LOCK", "REF_CRC_STATUS")):
        for value in (0xF, 0x1, 0x0):
            await scu.write(name, value)
            status = await scu.read(status_name)
            assert status & crc_ready == crc_ready, \
                f"{name} = 0x{value:x} restarted the CRC pass, {status_name} 0x{status:x}"
            assert await scu.read("KEY") == 0, f"{name} = 0x{value:x} left the unlock"
    await ClockCycles(dut.clk_ref_i, 20)

    assert pins_high(dut) and not watch.pins.falls(), "pins dropped by a lock rewrite"
    watch.stop()
    assert await scu.read("LOCK") == 0xF and await scu.read("REF_LOCK") == 0xF
    for name in ("CAUSE", "REF_CAUSE", "ERR"):
        value = await scu.read(name)
        assert value == 0, f"{name} 0x{value:x} after lock rewrites"
    assert await scu.escalation_state() == model.ARMED
    assert await scu.read("SEQUENCE") == sequence, "REF_LOCK rewrite started a new window"


# -----------------------------------------------------------------------------
# Trip latency
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_latency_software_trip(dut):
    scu = await start(dut)
    await scu.bring_up()
    probe = LatencyProbe(dut)
    result = await scu.write_raw("SWTRIP", 1)
    await probe.wait()
    report_latency(f"software trip W={scu.options.sample_w}", probe.latency(result.access_time))


@cocotb.test()
async def test_latency_readback_mismatch(dut):
    scu = await start(dut)
    settle = 4
    await scu.bring_up(system={"SETTLE": settle})
    await ClockCycles(dut.clk_sys_i, 20)
    scu.stop_loopback()
    await RisingEdge(dut.clk_sys_i)
    probe = LatencyProbe(dut)
    dut.brake_fb_i.value = 0b10
    event = now_ps()
    await probe.wait()
    report_latency(f"readback mismatch W={scu.options.sample_w}", probe.latency(event),
                   note=f"(SETTLE = {settle})")
    scu.start_loopback()
    assert await scu.read("CAUSE") & REG["CAUSE_READBACK"]


async def rearm(scu):
    """Back to ARMED with the pins energized, from any state."""
    state = await scu.escalation_state()
    if state == model.ARMED:
        return
    if state == model.SAFE:
        await scu.clear_causes()
    else:
        await scu.recover()
    await scu.arm()
    await scu.wait_pins_high(64)


async def token_latency_sweep(scu, name, prepare, expected_cause):
    """Trip by a KICK whose request toggle flips at each clk_sys phase of a clk_ref period.

    prepare() leaves the block ARMED and returns the value to send."""
    dut = scu.dut
    latencies = []
    for delay in range(REF_PERIOD_PS // SYS_PERIOD_PS + 1):
        value = await prepare()
        await scu.ref_edges.wait_for(scu.ref_edges.count + 1)
        await RisingEdge(dut.clk_sys_i)
        await ClockCycles(dut.clk_sys_i, delay)
        probe = LatencyProbe(dut)
        result = await scu.write_raw("KICK", value, expect_error=True)
        await probe.wait()
        latencies.append(probe.latency(result.access_time))
        await wait_state(scu, model.STAGE1)
        causes = await scu.read("REF_CAUSE")
        assert causes == expected_cause, \
            f"{name} at phase {delay}: REF_CAUSE 0x{causes:03x}, expected 0x{expected_cause:03x}"
    report_latency(f"{name} W={scu.options.sample_w}", max(latencies),
                   note=f"(worst of {len(latencies)} clk_ref phases, best {min(latencies)})")


@cocotb.test()
async def test_latency_wrong_token(dut):
    scu = await start(dut)
    await scu.bring_up()

    async def wrong():
        await rearm(scu)
        return wrong_token(scu)

    await token_latency_sweep(scu, "wrong token", wrong, REG["REF_CAUSE_TOKEN_WRONG"])


@cocotb.test()
async def test_latency_repeated_token(dut):
    scu = await start(dut)
    if not scu.options.has_chal_resp:
        raise AssertionError("repeated tokens need the challenge-response unit")
    await scu.bring_up()

    async def repeated():
        await rearm(scu)
        value = await scu.current_token()
        await scu.write_raw("KICK", value)
        return value

    await token_latency_sweep(scu, "repeated token", repeated, REG["REF_CAUSE_TOKEN_REPEAT"])


@cocotb.test()
async def test_latency_out_of_order_token(dut):
    scu = await start(dut)
    if not scu.options.has_chal_resp:
        raise AssertionError("out-of-order tokens need the challenge-response unit")
    timing = model.WindowTiming(0, 100, 1000)
    reference = dict(QUIET_REFERENCE, PRESCALE=timing.prescale, WDG_OPEN=timing.open_tick,
                     WDG_CLOSE=timing.close_tick, ESC_DELAY=4000)
    await scu.configure({"ENC_CTRL": 0x3 if scu.options.has_enc1 else 0x1}, reference)
    await scu.lock_all()
    await scu.preset_positions()
    await scu.energize()
    kick = scu.offset("KICK")

    async def out_of_order():
        # Any kick starts a fresh window, whose own token is then sent early, so
        # that window ends without an accepted kick. Both land outside ARMED.
        fresh = await scu.apb.write(kick, await scu.current_token())
        value = await scu.current_token()
        early = await scu.apb.write(kick, value)
        offset = early.perform_edge - fresh.perform_edge
        assert timing.classify(offset) == "early" and early.error, \
            f"kick {offset} edges into a window was not early"
        window_start = early.perform_edge
        await rearm(scu)

        # send it inside the next window, so only the token is at fault
        assert scu.ref_edges.count < window_start + timing.late_offset() - 20, \
            "recovery took the whole window"
        await scu.ref_edges.wait_for(window_start + timing.first_open_offset() + 2)
        return value

    await token_latency_sweep(scu, "out-of-order token", out_of_order,
                              REG["REF_CAUSE_TOKEN_ORDER"])


@cocotb.test()
async def test_latency_late_kick(dut):
    scu = await start(dut)
    reference = dict(QUIET_REFERENCE, PRESCALE=0, WDG_OPEN=0, WDG_CLOSE=400)
    await scu.bring_up(reference=reference)
    result = await scu.kick()
    timing = model.WindowTiming(0, 0, 400)
    late_edge = result.perform_edge + timing.late_offset()
    watch = PinWatch(dut)
    probe = LatencyProbe(dut, limit=20000)
    await probe.wait()
    event = scu.ref_edges.time_of(late_edge)
    report_latency(f"late kick W={scu.options.sample_w}", probe.latency(event))
    assert watch.pins.falls()[0] == event, \
        f"pins fell at {watch.pins.falls()[0]} ps, late edge {late_edge} at {event} ps"
    assert await scu.read("REF_CAUSE") == REG["REF_CAUSE_WDG_LATE"]
    watch.stop()


async def upset_sweep(scu, name, handle, word, cause_register, cause_bit, phases, period):
    """Upset one configuration bit at every clk_sys phase of a scan period, worst latency."""
    dut = scu.dut
    await RisingEdge(dut.clk_sys_i)
    origin = now_ps()
    latencies = []
    for phase in range(phases):
        # deposit on the next clk_sys edge with this phase of the period
        await RisingEdge(dut.clk_sys_i)
        index = round((now_ps() - origin) / SYS_PERIOD_PS)
        await ClockCycles(dut.clk_sys_i, (phase - index) % period)
        probe = LatencyProbe(dut)
        flip_config_bit(handle, word, 1)
        event = now_ps()
        await probe.wait()
        latencies.append(probe.latency(event))
        causes = await scu.read(cause_register)
        assert causes & REG[cause_bit], f"{cause_bit} not recorded, {cause_register} 0x{causes:x}"

        # undo the upset, then recover and arm for the next phase
        await RisingEdge(dut.clk_sys_i)
        flip_config_bit(handle, word, 1)
        await scu.wait_crc_good()
        await scu.recover()
        await scu.arm()
        await scu.wait_pins_high(64)
    report_latency(f"{name} W={scu.options.sample_w}", max(latencies),
                   note=f"(worst of {len(latencies)} phases, best {min(latencies)})")


@cocotb.test()
async def test_latency_system_config_upset(dut):
    scu = await start(dut)
    await scu.bring_up()
    await upset_sweep(scu, "system config upset", dut.u_regfile.cfg_q,
                      model.SYSTEM_CRC_ORDER.index("SETTLE"), "CAUSE", "CAUSE_CRC",
                      phases=SYSTEM_SCAN_CYCLES, period=SYSTEM_SCAN_CYCLES)


@cocotb.test()
async def test_latency_reference_config_upset(dut):
    scu = await start(dut)
    await scu.bring_up()
    # three reference periods are exactly 40 clk_sys cycles, so every relative phase is seen
    cycles = 3 * REF_PERIOD_PS // SYS_PERIOD_PS
    await upset_sweep(scu, "reference config upset", dut.u_ref_regs.cfg_q,
                      model.REFERENCE_CRC_ORDER.index("SYSCLK_INTERVAL"), "REF_CAUSE",
                      "REF_CAUSE_CRC", phases=cycles, period=cycles)


@cocotb.test()
async def test_latency_reference_clock_stopped(dut):
    scu = await start(dut)
    rng = random.Random(SEED + 1)
    await scu.bring_up(system={"REFCLK_MISS": 16})
    latencies = []
    for _ in range(CLOCK_STOP_PHASES):
        traffic = Traffic(scu, names=("ID", "STATUS", "PIN_STATUS"))
        await ClockCycles(dut.clk_ref_i, 5)
        probe = LatencyProbe(dut)
        await Timer(rng.randrange(1, REF_PERIOD_PS), unit="ps")
        stop_time = now_ps()
        scu.tb.ref_clock.stop()
        last_rise = scu.ref_edges.times[-1]
        falling = stop_time - last_rise > REF_PERIOD_PS // 2
        last_edge = last_rise + REF_PERIOD_PS // 2 if falling else last_rise
        await probe.wait()
        await traffic.stop()
        latencies.append(probe.latency(last_edge))
        print(f"LATENCY reference clock stopped {stop_time - last_rise} ps after a rising edge: "
              f"{latencies[-1]} clk_sys cycles")
        assert await scu.read("CAUSE") & REG["CAUSE_REFCLK_MISS"], "REFCLK_MISS not recorded"

        # clock back, then recover and arm for the next phase
        await restart_ref_clock(scu)
        await ClockCycles(dut.clk_ref_i, 8)
        await wait_in_step(scu)
        await wait_state(scu, model.STAGE1)
        await scu.recover()
        await scu.arm()
        await scu.wait_pins_high(64)
    report_latency(f"reference clock stopped W={scu.options.sample_w}", max(latencies),
                   note=f"(worst of {len(latencies)} random phases, best {min(latencies)})")


@cocotb.test()
async def test_latency_system_clock_stopped(dut):
    scu = await start(dut)
    rng = random.Random(SEED + 2)
    latencies = []
    failures = []
    for phase in range(CLOCK_STOP_PHASES):
        if phase:
            await scu.power_cycle()
        await scu.bring_up()
        traffic = Traffic(scu)
        await ClockCycles(dut.clk_sys_i, rng.randrange(20, 60))
        watch = PinWatch(dut)
        await RisingEdge(dut.clk_sys_i)
        last_rise = now_ps()
        delay = rng.randrange(1, SYS_PERIOD_PS)
        await Timer(delay, unit="ps")
        scu.tb.sys_clock.stop()
        last_edge = last_rise + SYS_PERIOD_PS // 2 if delay > SYS_PERIOD_PS // 2 else last_rise
        await Timer(100 * SYS_PERIOD_PS, unit="ps")
        falls = watch.pins.falls()
        watch.stop()
        assert falls, "pins still energized 100 cycles after clk_sys stopped"
        latencies.append(cycles_between(last_edge, falls[0]))
        print(f"LATENCY system clock stopped {delay} ps after a rising edge: "
              f"{latencies[-1]} nominal clk_sys cycles")

        # clock back, cause and position reference checked
        scu.tb.sys_clock.start()
        await traffic.stop()
        await wait_in_step(scu)
        assert await scu.read("REF_CAUSE") & REG["REF_CAUSE_SYSCLK_MISS"], \
            "SYSCLK_MISS not recorded"
        await wait_state(scu, model.STAGE1)

        # The latched system clock cause takes the position reference away
        # until it is cleared and the position is preset again.
        status = await scu.read("STATUS")
        if status & status_bit("REF_A"):
            failures.append(f"position A still referenced after clk_sys stopped, STATUS 0x{status:03x}")
        await scu.clear_causes()
        await scu.preset_positions()
        await ClockCycles(dut.clk_sys_i, 8)
        status = await scu.read("STATUS")
        if not status & status_bit("REF_A"):
            failures.append(f"position A not referenced after clear and preset, STATUS 0x{status:03x}")
    report_latency(f"system clock stopped W={scu.options.sample_w}", max(latencies),
                   note=f"(nominal cycles, worst of {len(latencies)} random phases, "
                        f"best {min(latencies)})")
    assert not failures, "; ".join(failures)


async def clock_range_trip(dut, clock_name, period_ps, cause_register, cause_bit):
    scu = await start(dut)

    # the other side gets wide limits, so the trip comes from the meter under test
    reference = dict(MONITOR_REFERENCE)
    if clock_name == "ref":
        reference.update(SYSCLK_MIN=100, SYSCLK_MAX=400)
    await scu.bring_up(system=MONITOR_SYSTEM, reference=reference, settle_cycles=1200)
    probe = LatencyProbe(dut, limit=20000)
    change = await retime_clock(scu, clock_name, period_ps)
    await probe.wait()
    cycles = probe.latency(change)
    interval = 256 if clock_name == "ref" else 16 * REF_PERIOD_PS // SYS_PERIOD_PS
    report_latency(f"{clock_name} clock at {period_ps} ps W={scu.options.sample_w}", cycles,
                   limit=2 * interval + model.LATENCY_LIMIT,
                   note="(from the change, up to two meter intervals)")
    causes = await scu.read(cause_register)
    assert causes & REG[cause_bit], f"{cause_bit} not recorded, {cause_register} 0x{causes:x}"


@cocotb.test()
async def test_latency_reference_clock_too_fast(dut):
    await clock_range_trip(dut, "ref", 30000, "CAUSE", "CAUSE_REFCLK_RANGE")


@cocotb.test()
async def test_latency_reference_clock_too_slow(dut):
    await clock_range_trip(dut, "ref", 56000, "CAUSE", "CAUSE_REFCLK_RANGE")


@cocotb.test()
async def test_latency_system_clock_too_fast(dut):
    await clock_range_trip(dut, "sys", 2600, "REF_CAUSE", "REF_CAUSE_SYSCLK_RANGE")


@cocotb.test()
async def test_latency_system_clock_too_slow(dut):
    await clock_range_trip(dut, "sys", 3400, "REF_CAUSE", "REF_CAUSE_SYSCLK_RANGE")


# -----------------------------------------------------------------------------
# Watchdog window edges
# -----------------------------------------------------------------------------

def reference_model(scu, timing, seed):
    chal = bool(scu.options.has_chal_resp)
    return model.ReferenceModel(timing, has_chal_resp=chal, fixed_key=REG["FIXED_KICK_KEY"],
                                lfsr=seed if chal else 1)


async def place_kick(scu, ref_model, offset, value=None, expected_outcome=None):
    """KICK performed at window start + offset, checked against the model."""
    edge = ref_model.window.start + offset
    ref_model.advance_to(edge - 1)
    edge = ref_model.window.start + offset
    value = ref_model.expected_token() if value is None else value
    result = await scu.apb.write_at_ref_edge(edge, scu.offset("KICK"), value)
    outcome = ref_model.kick(edge, value)
    if expected_outcome is not None:
        assert outcome.outcome == expected_outcome, \
            f"model judged offset {offset} {outcome.outcome}, plan {expected_outcome}"
    assert result.error == outcome.error, \
        f"kick at window offset {offset} ({outcome.outcome}, {outcome.token_class}): " \
        f"PSLVERR {int(result.error)}, model {int(outcome.error)}"
    return outcome


async def watchdog_edges(dut, prescale, open_tick, close_tick=16):
    scu = await start(dut)
    rng = random.Random(SEED + prescale)
    seed = rng.getrandbits(32) | 1
    reference = {"PRESCALE": prescale, "WDG_OPEN": open_tick, "WDG_CLOSE": close_tick}
    if scu.options.has_chal_resp:
        reference["CHAL_SEED"] = seed
    await scu.configure(reference=reference)
    await scu.clear_causes()
    assert await scu.read("CAUSE") == 0 and await scu.read("REF_CAUSE") == 0
    timing = model.WindowTiming(prescale, open_tick, close_tick)
    ref_model = reference_model(scu, timing, seed)
    ref_model.start_watchdog(await scu.lock_reference())

    plan = []
    if prescale:
        plan.append((timing.first_open_offset() - timing.cycles_per_tick, "early"))
    plan += [(timing.first_open_offset() - 1, "early"), (timing.first_open_offset(), "window"),
             (timing.last_close_offset(), "window"), (timing.late_offset(), "late")]
    for offset, expected in plan:
        await place_kick(scu, ref_model, offset, expected_outcome=expected)

    # a window with no kick times out at its late edge
    late_edge = ref_model.late_edge()
    await scu.ref_edges.wait_for(late_edge + 2)
    result = await scu.apb.read(scu.offset("REF_CAUSE"))
    ref_model.advance_to(result.perform_edge - 1)
    assert result.data == ref_model.causes, \
        f"REF_CAUSE 0x{result.data:03x}, model 0x{ref_model.causes:03x}"
    if scu.options.has_chal_resp:
        sequence = await scu.apb.read(scu.offset("SEQUENCE"))
        ref_model.advance_to(sequence.perform_edge - 1)
        assert sequence.data == ref_model.window.sequence, \
            f"SEQUENCE {sequence.data}, model {ref_model.window.sequence}"


@cocotb.test()
async def test_watchdog_edges_prescale_0(dut):
    await watchdog_edges(dut, 0, 4)


@cocotb.test()
async def test_watchdog_edges_prescale_255(dut):
    await watchdog_edges(dut, 255, 2)


@cocotb.test()
async def test_watchdog_edges_prescale_random(dut):
    await watchdog_edges(dut, random.Random(SEED).randrange(2, 255), 2)


@cocotb.test()
async def test_watchdog_window_of_2_20_ticks(dut):
    scu = await start(dut)
    close_tick = model.WDG_CLOSE_MAX
    reference = {"PRESCALE": 0, "WDG_OPEN": close_tick, "WDG_CLOSE": close_tick}
    seed = 0x1234567
    if scu.options.has_chal_resp:
        reference["CHAL_SEED"] = seed
    await scu.configure(reference=reference)
    await scu.clear_causes()
    timing = model.WindowTiming(0, close_tick, close_tick)
    ref_model = reference_model(scu, timing, seed)
    ref_model.start_watchdog(await scu.lock_reference())
    assert timing.first_open_offset() == timing.last_close_offset()

    # Run clk_sys at 15 ns through most of the window to cut simulation time. It stays
    # below half a reference period, so the missing-edge detector still sees every sample.
    counter = scu.ref_edges
    target = ref_model.window.start + timing.last_close_offset()
    counter.stop()
    await retime_clock(scu, "sys", 15000)
    skip = target - 12 - counter.count
    await Timer(counter.times[-1] + skip * REF_PERIOD_PS - now_ps() + REF_PERIOD_PS // 4,
                unit="ps")
    counter.restart(skip, REF_PERIOD_PS)
    await retime_clock(scu, "sys", SYS_PERIOD_PS)
    await ClockCycles(dut.clk_sys_i, 4)

    # the only edge of the window accepts, so both the open and close ticks are exact
    await place_kick(scu, ref_model, timing.last_close_offset(), expected_outcome="window")
    causes = await scu.read("REF_CAUSE")
    assert causes == 0, f"REF_CAUSE 0x{causes:03x} after a kick on the window's only edge"


# -----------------------------------------------------------------------------
# Challenge-response
# -----------------------------------------------------------------------------

async def check_window(scu, ref_model):
    """CHALLENGE, SEQUENCE and SNAPSHOT of the current window against the model."""
    values = []
    for name in ("CHALLENGE", "SEQUENCE", "SNAPSHOT"):
        result = await scu.apb.read(scu.offset(name))
        ref_model.advance_to(result.perform_edge - 1)
        values.append(result.data)
    window = ref_model.window
    expected = [window.challenge, window.sequence, window.snapshot]
    assert values == expected, \
        "window " + ", ".join(f"{name} 0x{got:08x}/0x{want:08x}" for name, got, want in
                              zip(("challenge", "sequence", "snapshot"), values, expected))
    assert model.token(*values) == window.token


@cocotb.test()
async def test_challenge_response_rules(dut):
    scu = await start(dut)
    if not scu.options.has_chal_resp:
        raise AssertionError("this build has no challenge-response unit")
    seed = random.Random(SEED).getrandbits(32) | 1
    timing = model.WindowTiming(0, 40, 100)
    await scu.configure(reference={"PRESCALE": 0, "WDG_CLOSE": 100, "WDG_OPEN": 40,
                                   "CHAL_SEED": seed})
    await scu.clear_causes()
    ref_model = reference_model(scu, timing, seed)
    ref_model.start_watchdog(await scu.lock_reference())
    assert [w.challenge for w in ref_model.history] == model.challenge_sequence(seed, 1)

    # valid in the window, then valid but early
    await check_window(scu, ref_model)
    await place_kick(scu, ref_model, 45, expected_outcome="window")
    await check_window(scu, ref_model)
    await place_kick(scu, ref_model, 30, expected_outcome="early")

    # wrong, then valid in the same window
    await check_window(scu, ref_model)
    window = ref_model.window
    outcome = await place_kick(scu, ref_model, 45, value=window.token ^ 0x80)
    assert outcome.token_class == "wrong" and ref_model.window is window
    await check_window(scu, ref_model)
    await place_kick(scu, ref_model, 75, expected_outcome="window")

    # repeated token of an accepted window
    await check_window(scu, ref_model)
    outcome = await place_kick(scu, ref_model, 45, value=ref_model.previous_token)
    assert outcome.token_class == "repeated"
    await place_kick(scu, ref_model, 75, expected_outcome="window")

    # a window that ends late, then its token out of order
    await check_window(scu, ref_model)
    await scu.ref_edges.wait_for(ref_model.late_edge() + 1)
    await check_window(scu, ref_model)
    outcome = await place_kick(scu, ref_model, 45, value=ref_model.previous_token)
    assert outcome.token_class == "out_of_order"
    await place_kick(scu, ref_model, 75, expected_outcome="window")

    # a valid token at the late edge
    await check_window(scu, ref_model)
    await place_kick(scu, ref_model, timing.late_offset(), expected_outcome="late")
    await check_window(scu, ref_model)

    challenges = [window.challenge for window in ref_model.history]
    assert challenges == model.challenge_sequence(seed, len(challenges))
    result = await scu.apb.read(scu.offset("REF_CAUSE"))
    ref_model.advance_to(result.perform_edge - 1)
    assert result.data == ref_model.causes, \
        f"REF_CAUSE 0x{result.data:03x}, model 0x{ref_model.causes:03x}"


@cocotb.test()
async def test_requests_meeting_at_window_start(dut):
    scu = await start(dut)
    if not scu.options.has_chal_resp:
        raise AssertionError("this build has no challenge-response unit")
    rng = random.Random(SEED + 5)
    seeds = [rng.getrandbits(32) | 1 for _ in range(2)]
    timing = model.WindowTiming(0, 0, 30)
    await scu.configure(reference={"PRESCALE": 0, "WDG_OPEN": 0, "WDG_CLOSE": 30,
                                   "CHAL_SEED": seeds[0]})
    await scu.clear_causes()
    ref_model = reference_model(scu, timing, seeds[0])
    ref_model.start_watchdog((await scu.write("REF_LOCK", REG["REF_LOCK_WDG"])).perform_edge)
    late_bit = REG["REF_CAUSE_WDG_LATE"]

    # seed write on the late edge: that window takes next of the old L, the one after the seed
    late_edge = ref_model.late_edge()
    await scu.write_raw("KEY", REG["UNLOCK_KEY"])
    result = await scu.apb.write_at_ref_edge(late_edge, scu.offset("CHAL_SEED"), seeds[1])
    assert not scu.regs.write(scu.offset("CHAL_SEED"), seeds[1]).error and not result.error
    ref_model.write_seed(late_edge, seeds[1])
    result = await scu.write_raw("REF_CAUSE", late_bit)
    ref_model.clear_causes(result.perform_edge, late_bit)
    await check_window(scu, ref_model)

    # W1C of WDG_LATE on the late edge leaves it set
    late_edge = ref_model.late_edge()
    await scu.apb.write_at_ref_edge(late_edge, scu.offset("REF_CAUSE"), late_bit)
    ref_model.clear_causes(late_edge, late_bit)
    await check_window(scu, ref_model)
    assert ref_model.window.challenge == model.lfsr_next(seeds[1])
    result = await scu.apb.read(scu.offset("REF_CAUSE"))
    assert result.data & late_bit, "W1C on the late edge cleared WDG_LATE"

    # ARM on the late edge is refused and the cause is recorded
    await scu.configure({"ENC_CTRL": 0x3 if scu.options.has_enc1 else 0x1})
    await scu.lock_system()
    await scu.write("REF_CRC_REF", scu.regs.reference_crc())
    await scu.write("REF_LOCK", 0xF)
    await scu.wait_crc_good()
    await scu.preset_positions()
    for lead, accepted in ((0, False), (1, True)):
        ref_model.advance_to(scu.ref_edges.count + 1)
        if ref_model.late_edge() - scu.ref_edges.count < 16:
            await scu.ref_edges.wait_for(ref_model.late_edge() + 1)
            ref_model.advance_to(scu.ref_edges.count)
        late_edge = ref_model.late_edge()
        await scu.clear_causes()
        await scu.write_raw("KEY", REG["UNLOCK_KEY"])
        result = await scu.apb.write_at_ref_edge(late_edge - lead, scu.offset("ARM"),
                                                 REG["ARM_KEY"])
        assert result.error != accepted, \
            f"ARM {lead} edge(s) before the late edge: PSLVERR {int(result.error)}"
        await scu.ref_edges.wait_for(late_edge + 1)
        state = await scu.escalation_state()
        expected = (model.STAGE1, model.STAGE2, model.HALTED) if accepted else (model.SAFE,)
        assert state in expected, f"state {model.STATE_NAMES.get(state)} after ARM {lead} " \
                                  f"edge(s) before the late edge"
        assert await scu.read("REF_CAUSE") & late_bit, "late cause lost when it met ARM"


# -----------------------------------------------------------------------------
# Escalation
# -----------------------------------------------------------------------------

async def trip_by_wrong_kick(scu, lead=6):
    """Wrong KICK performed at a known edge; returns that edge."""
    edge = scu.ref_edges.count + lead
    result = await scu.apb.write_at_ref_edge(edge, scu.offset("KICK"), wrong_token(scu))
    assert result.error, "wrong kick accepted"
    return edge


async def stage_two_timing(scu, prescale, esc_delay, rst_pulse):
    reference = dict(QUIET_REFERENCE, PRESCALE=prescale, ESC_DELAY=esc_delay,
                     RST_PULSE=rst_pulse)
    await scu.bring_up(reference=reference)
    watch = PinWatch(scu.dut)
    entry = await trip_by_wrong_kick(scu)
    delay = model.stage_two_offset(prescale, esc_delay)
    pulse = model.reset_pulse_cycles(prescale, rst_pulse)
    await scu.ref_edges.wait_for(entry + delay + pulse + 3)
    edges = scu.ref_edges
    falls, rises, ends = watch.pins.falls(), watch.request.rises(), watch.request.falls()
    watch.stop()
    label = f"PRESCALE {prescale} ESC_DELAY {esc_delay} RST_PULSE {rst_pulse}"
    assert falls and falls[0] == edges.time_of(entry), f"{label}: pins did not fall at entry"
    assert len(rises) == 1 and len(ends) == 1, f"{label}: reset request {rises} {ends}"
    rise_edge, end_edge = edges.index_at(rises[0]), edges.index_at(ends[0])
    assert edges.time_of(rise_edge) == rises[0], f"{label}: request rose between edges"
    print(f"STAGE2 {label}: delay {rise_edge - entry} ref cycles (model {delay}), "
          f"pulse {end_edge - rise_edge} (model {pulse})")
    assert rise_edge - entry == delay, f"{label}: stage-two delay {rise_edge - entry}"
    assert end_edge - rise_edge == pulse, f"{label}: reset pulse {end_edge - rise_edge}"
    assert await scu.escalation_state() == model.HALTED


async def stage_two_cases(dut, cases):
    scu = await start(dut)
    for index, (prescale, esc_delay, rst_pulse) in enumerate(cases):
        if index:
            await scu.power_cycle()
        await stage_two_timing(scu, prescale, esc_delay, rst_pulse)


@cocotb.test()
async def test_stage_two_delay_prescale_0(dut):
    await stage_two_cases(dut, STAGE_TWO_PRESCALE_0)


@cocotb.test()
async def test_stage_two_delay_prescale_255(dut):
    await stage_two_cases(dut, STAGE_TWO_PRESCALE_255)


@cocotb.test()
async def test_stage_two_delay_prescale_random(dut):
    prescale = random.Random(SEED + 3).randrange(1, 255)
    await stage_two_cases(dut, [(prescale, 1, 1), (prescale, 97, 5)])


@cocotb.test()
async def test_recover_against_stage_two_tick(dut):
    scu = await start(dut)
    esc_delay = 40
    await scu.bring_up(reference=dict(QUIET_REFERENCE, PRESCALE=0, ESC_DELAY=esc_delay,
                                      RST_PULSE=4))
    for lead, expect_error, final in ((1, False, model.SAFE), (0, True, model.STAGE2)):
        watch = PinWatch(dut)
        entry = await trip_by_wrong_kick(scu)
        await scu.clear_causes()
        await scu.write_raw("RECOVER", REG["RECOVER_KEY1"])
        result = await scu.apb.write_at_ref_edge(entry + esc_delay - lead, scu.offset("RECOVER"),
                                                 REG["RECOVER_KEY2"])
        assert result.error == expect_error, \
            f"RECOVER {lead} edge(s) before the stage-two tick: PSLVERR {int(result.error)}"
        state = await scu.escalation_state()
        if final == model.STAGE2:
            assert state in (model.STAGE2, model.HALTED), f"state {model.STATE_NAMES[state]}"
            rises = watch.request.rises()
            assert rises and rises[0] == scu.ref_edges.time_of(entry + esc_delay)
            await wait_state(scu, model.HALTED)
        else:
            assert state == model.SAFE, f"state {model.STATE_NAMES[state]}"
            await scu.ref_edges.wait_for(entry + esc_delay + 8)
            assert not watch.request.rises(), "reset requested after a recovery"
        watch.stop()
        if state != model.SAFE:
            await scu.recover()
        await scu.arm()
        await scu.wait_pins_high(64)


@cocotb.test()
async def test_escalation_ignores_kick_cause_and_system_reset(dut):
    scu = await start(dut)
    prescale, esc_delay = 3, 60
    delay = model.stage_two_offset(prescale, esc_delay)
    reference = dict(QUIET_REFERENCE, PRESCALE=prescale, ESC_DELAY=esc_delay, RST_PULSE=2)
    await scu.bring_up(reference=reference)

    # kicks and a new cause in stage one
    watch = PinWatch(dut)
    entry = await trip_by_wrong_kick(scu)
    if scu.options.has_chal_resp:
        await scu.kick()
    else:
        await scu.write_raw("KICK", REG["FIXED_KICK_KEY"])
    await scu.write_raw("KICK", wrong_token(scu), expect_error=True)
    await scu.write_raw("SWTRIP", 1)
    assert await scu.escalation_state() == model.STAGE1
    await scu.ref_edges.wait_for(entry + delay + 2)
    rises = watch.request.rises()
    assert rises and rises[0] == scu.ref_edges.time_of(entry + delay), \
        "stage two moved by a kick or a new cause"
    watch.stop()
    await wait_state(scu, model.HALTED)
    await scu.recover()
    await scu.arm()
    await scu.wait_pins_high(64)

    # a system reset in stage one leaves the timer running
    watch = PinWatch(dut)
    entry = await trip_by_wrong_kick(scu)
    await ClockCycles(dut.clk_ref_i, 5)
    await scu.system_reset()
    await scu.ref_edges.wait_for(entry + delay + 2)
    rises = watch.request.rises()
    assert rises and rises[0] == scu.ref_edges.time_of(entry + delay), \
        "stage two moved by a system reset"
    watch.stop()


@cocotb.test()
async def test_watchdog_count_and_escalation_timer(dut):
    scu = await start(dut)
    prescale, esc_delay, rst_pulse = 3, 40, 2
    timing = model.WindowTiming(prescale, 0, 1000)
    reference = dict(QUIET_REFERENCE, PRESCALE=prescale, WDG_OPEN=timing.open_tick,
                     WDG_CLOSE=timing.close_tick, ESC_DELAY=esc_delay, RST_PULSE=rst_pulse)
    await scu.bring_up(reference=reference)
    edges = scu.ref_edges
    count_offset, timer_offset = scu.offset("WDG_COUNT"), scu.offset("ESC_TIMER")

    async def check_count(window_start, offset):
        result = await scu.apb.read_at_ref_edge(window_start + offset, count_offset)
        expected = timing.tick(offset)
        assert result.data == expected, \
            f"WDG_COUNT {result.data} read at window offset {offset}, model {expected}"

    async def check_timer(entry, edge, label):
        result = await scu.apb.read_at_ref_edge(edge, timer_offset)
        expected = model.escalation_timer(entry, edge, prescale)
        assert result.data == expected, \
            f"ESC_TIMER {result.data} read {edge - entry} edges after entry ({label}), " \
            f"model {expected}"

    # WDG_COUNT around tick boundaries, reads at least three edges apart
    window_start = (await scu.kick()).perform_edge
    for offset in (6, 9, 12, 17, 44, 48, 400, 405):
        await check_count(window_start, offset)

    # an accepted kick restarts it
    window_start = (await scu.kick()).perform_edge
    await check_count(window_start, 5)
    assert await scu.read("ESC_TIMER") == 0, "ESC_TIMER moved before any stage-one entry"

    # ESC_TIMER through STAGE1, STAGE2 and HALTED
    entry = await trip_by_wrong_kick(scu)
    stage_two = entry + model.stage_two_offset(prescale, esc_delay)
    halted = stage_two + model.reset_pulse_cycles(prescale, rst_pulse)
    for edge, label in ((entry + 5, "STAGE1"), (entry + 8, "STAGE1"), (entry + 13, "STAGE1"),
                        (stage_two - 1, "STAGE1"), (stage_two + 3, "STAGE2"),
                        (stage_two + 7, "STAGE2"), (halted + 3, "HALTED"),
                        (halted + 30, "HALTED")):
        await check_timer(entry, edge, label)

    # recovery two edges past a tick, then the value holds in SAFE and ARMED
    await scu.clear_causes()
    await scu.write_raw("RECOVER", REG["RECOVER_KEY1"])
    recover_edge = edges.count + 6
    recover_edge += (entry + 2 - recover_edge) % (prescale + 1)
    result = await scu.apb.write_at_ref_edge(recover_edge, scu.offset("RECOVER"),
                                             REG["RECOVER_KEY2"])
    assert not result.error, "recovery refused"
    held = model.escalation_timer(entry, recover_edge, prescale)
    await ClockCycles(dut.clk_ref_i, 3 * (prescale + 1))
    assert await scu.read("ESC_TIMER") == held, "ESC_TIMER moved in SAFE"
    await scu.arm()
    await scu.wait_pins_high(64)
    await ClockCycles(dut.clk_ref_i, 3 * (prescale + 1))
    assert await scu.read("ESC_TIMER") == held, "ESC_TIMER moved in ARMED"

    # the next entry starts it from zero
    entry = await trip_by_wrong_kick(scu)
    await check_timer(entry, entry + 7, "second entry")


# -----------------------------------------------------------------------------
# Resets and bridge
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_system_reset_alone_mid_traffic(dut):
    scu = await start(dut)
    await scu.configure({"ENC_CTRL": 1, "SETTLE": 5}, dict(QUIET_REFERENCE))
    await scu.lock_all()
    await scu.write_raw("SWTRIP", 1)
    traffic = Traffic(scu, names=("ID", "REF_ID", "STATUS", "PRESCALE"))
    await ClockCycles(dut.clk_sys_i, 61)
    traffic.cut()
    assert traffic.done, "no access completed before the reset"
    await scu.system_reset()

    # first cycle out of reset
    result = await scu.apb.read(scu.offset("ID"))
    assert not result.error and result.data == 0x544B5355, "first read after system reset"
    await wait_in_step(scu)
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        await scu.check_read(reg.name)
    assert await scu.read("REF_LOCK") == 0xF
    assert await scu.read("CAUSE") == REG["CAUSE_SW_TRIP"], "system fault record lost"


@cocotb.test()
async def test_reference_reset_alone_mid_traffic(dut):
    scu = await start(dut)
    await scu.configure({"ENC_CTRL": 1, "SETTLE": 5}, dict(QUIET_REFERENCE))
    await scu.lock_all()
    await scu.write_raw("SWTRIP", 1)
    traffic = Traffic(scu, names=("REF_ID", "ID", "PRESCALE", "STATUS"))
    await ClockCycles(dut.clk_sys_i, 53)
    dut.rst_ref_ni.value = 0
    await ClockCycles(dut.clk_ref_i, 4)
    dut.rst_ref_ni.value = 1
    await traffic.stop()
    assert traffic.done, "no access completed around the reset"
    await scu.wait_reference_out_of_reset()

    # first access once the system side sees the reference domain out of reset, refused at
    # once while the reference clock is still judged missing
    for _ in range(64):
        result = await scu.apb.read(scu.offset("REF_ID"))
        if not result.error:
            break
        assert result.wait_cycles == 0, \
            f"reference read after reset ended in PSLVERR after {result.wait_cycles} wait cycles"
    assert not result.error and result.data == 0x544B5352, "reference bank never answered"
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        await scu.check_read(reg.name)
    assert await scu.read("LOCK") == 0xF, "system lock lost in a reference reset"
    cause = await scu.read("CAUSE")
    assert cause & ~REG["CAUSE_REFCLK_MISS"] == 0, \
        f"system fault record 0x{cause:04x} kept through the reference reset"
    assert await scu.read("REF_CAUSE") == 0
    assert await scu.escalation_state() == model.SAFE


async def quiet_watchdog(scu, lock=0x1):
    """Watchdog running with a wide-open window, other reference groups unlocked."""
    await scu.configure(reference=dict(QUIET_REFERENCE))
    await scu.write("REF_LOCK", lock)


@cocotb.test()
async def test_system_reset_in_each_bridge_phase(dut):
    scu = await start(dut)
    await quiet_watchdog(scu)
    phases = ("after request", "after first sync edge", "after second sync edge",
              "after perform edge")
    for index, phase in enumerate(phases):
        for kind in ("kick", "write"):
            sequence = await scu.read("SEQUENCE") if scu.options.has_chal_resp else None
            if kind == "kick":
                addr, data = scu.offset("KICK"), await scu.current_token()
            else:
                addr, data = scu.offset("SYSCLK_INTERVAL"), 100 + 2 * index + 1
                await scu.write_raw("KEY", REG["UNLOCK_KEY"])
            access_time, edge, ready = await scu.apb.begin(addr, True, data)
            assert not ready, f"{phase}: bridged write completed in its first cycle"
            if index < 3:
                await scu.ref_edges.wait_for(edge - 3 + index)
            else:
                await scu.ref_edges.wait_for(edge)
            await RisingEdge(dut.clk_sys_i)
            await scu.system_reset()
            refusals = await wait_in_step(scu)
            print(f"BRIDGE system reset {phase} ({kind}): {refusals} refused reads")

            # performed exactly once
            if kind == "kick":
                causes = await scu.read("REF_CAUSE")
                assert causes & 0x1C == 0, f"{phase}: token fault 0x{causes:03x}"
                if sequence is not None:
                    assert await scu.read("SEQUENCE") == sequence + 1, \
                        f"{phase}: kick performed other than once"
            else:
                scu.regs.reference_values["SYSCLK_INTERVAL"] = data
                assert await scu.read("SYSCLK_INTERVAL") == data, f"{phase}: write lost"
            assert await scu.read("ERR") == 0
            assert await scu.read("STATUS") & status_bit("BRIDGE_IN_STEP")


@cocotb.test()
async def test_reference_clock_stopped_in_each_bridge_phase(dut):
    scu = await start(dut)
    await quiet_watchdog(scu)
    failures = []
    for index in range(3):
        sequence = await scu.read("SEQUENCE") if scu.options.has_chal_resp else None
        token = await scu.current_token()
        access_time, edge, ready = await scu.apb.begin(scu.offset("KICK"), True, token)
        await scu.ref_edges.wait_for(edge - 3 + index)
        await Timer(REF_PERIOD_PS // 4, unit="ps")
        scu.tb.ref_clock.stop()
        result = await scu.apb.complete(scu.offset("KICK"), True, token, access_time)
        print(f"BRIDGE clk_ref stopped after edge {index} of 3: PSLVERR after "
              f"{result.wait_cycles} access cycles")
        # A waiting access ends at once when the clock is judged missing, so
        # it ends within the missing-edge limit and without ERR.TIMEOUT.
        assert result.error, "access with a stopped reference clock not refused"
        limit = scu.regs.system_values["REFCLK_MISS"] + 3 * REF_PERIOD_PS // SYS_PERIOD_PS + 8
        if result.wait_cycles >= min(limit, model.BRIDGE_TIMEOUT - 1):
            failures.append(f"stop after edge {index}: PSLVERR after {result.wait_cycles} wait "
                            f"cycles, expected fewer than {limit}")
        if await scu.read("ERR") & REG["ERR_TIMEOUT"]:
            failures.append(f"stop after edge {index}: ERR.TIMEOUT set by a missing clock")

        # refused at once while the clock is away
        for name in ("REF_ID", "SEQUENCE"):
            refused = await scu.apb.read(scu.offset(name))
            assert refused.error and refused.wait_cycles == 0, f"{name} not refused at once"

        # the late completion is reported once the clock returns
        await restart_ref_clock(scu)
        await ClockCycles(dut.clk_ref_i, 4)
        await wait_in_step(scu)
        errors = await scu.read("ERR")
        late_addr = await scu.read("LATE_ADDR")
        if not errors & REG["ERR_LATE"] or late_addr != scu.offset("KICK"):
            failures.append(f"stop after edge {index}: ERR 0x{errors:x}, LATE_ADDR 0x{late_addr:03x} "
                            f"after the clock returned")
        if sequence is not None:
            count = await scu.read("SEQUENCE") - sequence
            if count != 1:
                failures.append(f"stop after edge {index}: kick performed {count} times")
        causes = await scu.read("REF_CAUSE")
        if causes & 0x1C:
            failures.append(f"stop after edge {index}: token fault, REF_CAUSE 0x{causes:03x}")
            await scu.write_raw("REF_CAUSE", causes)
        await scu.write_raw("ERR", 0x7)
    for line in failures:
        print("BRIDGE " + line)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_system_reset_around_kick_in_stage_two(dut):
    scu = await start(dut)
    reference = dict(QUIET_REFERENCE, PRESCALE=15, ESC_DELAY=1, RST_PULSE=255)
    await scu.bring_up(reference=reference)
    await scu.write_raw("SWTRIP", 1)
    await wait_state(scu, model.STAGE2, limit=200)
    failures = []
    for delta in range(-20000, 20001, 2500):
        sequence = await scu.read("SEQUENCE") if scu.options.has_chal_resp else None
        token = await scu.current_token()
        access_time, edge, ready = await scu.apb.begin(scu.offset("KICK"), True, token)
        await scu.ref_edges.wait_for(edge - 1)
        target = scu.ref_edges.time_of(edge - 1) + REF_PERIOD_PS + delta
        if target > now_ps():
            await Timer(target - now_ps(), unit="ps")
        scu.apb.abort()
        dut.rst_sys_ni.value = 0
        await ClockCycles(dut.clk_sys_i, 4)
        dut.rst_sys_ni.value = 1
        await ClockCycles(dut.clk_sys_i, 2)
        scu.regs.reset_system()
        await wait_in_step(scu)
        ref_cause = await scu.read("REF_CAUSE")
        cause = await scu.read("CAUSE")
        label = f"reset {delta:+} ps from the perform edge"
        if ref_cause:
            failures.append(f"{label}: REF_CAUSE 0x{ref_cause:03x}")
            await scu.write_raw("REF_CAUSE", ref_cause)
        if cause != REG["CAUSE_SW_TRIP"]:
            failures.append(f"{label}: CAUSE 0x{cause:04x}")
        if sequence is not None:
            count = await scu.read("SEQUENCE") - sequence
            if count != 1:
                failures.append(f"{label}: kick performed {count} times")
        assert await scu.escalation_state() in (model.STAGE2, model.HALTED)
    for line in failures:
        print("BRIDGE " + line)
    assert not failures, f"{len(failures)} reset phases corrupted a record: " + "; ".join(failures)


@cocotb.test()
async def test_backup_reset_pulse_on_reference_clock_loss(dut):
    scu = await start(dut)
    await scu.bring_up(system=BACKUP_MONITOR)
    watch = PinWatch(dut)
    last_edge = await stop_ref_clock(scu)
    await ClockCycles(dut.clk_sys_i, 3 * sum(BACKUP_MONITOR.values()) + 200)
    watch.stop()
    check_backup_pulse("clk_ref stopped while ARMED", last_edge, watch, BACKUP_MONITOR)
    assert pins_low(dut) and resolve(dut.sys_rst_req_o) == 0


@cocotb.test()
async def test_reference_clock_stop_in_stage_two(dut):
    scu = await start(dut)
    reference = dict(QUIET_REFERENCE, PRESCALE=0, ESC_DELAY=1, RST_PULSE=200)
    await scu.bring_up(system=BACKUP_MONITOR, reference=reference)
    await trip_by_wrong_kick(scu)
    await ClockCycles(dut.clk_ref_i, 10)
    assert resolve(dut.sys_rst_req_o) == 1, "no reset request in stage two"
    watch = PinWatch(dut)
    await Timer(3000, unit="ps")
    scu.tb.ref_clock.stop()
    await ClockCycles(dut.clk_sys_i, 2000)
    changes = watch.request.changes
    watch.stop()
    print(f"BACKUP reset request after clk_ref stopped in stage two: {changes}")
    assert resolve(dut.sys_rst_req_o) == 0, "reset request held high by the stopped clk_ref"
    assert len(watch.request.rises()) <= 1, "more than one backup pulse"


# -----------------------------------------------------------------------------
# Backup reset timer
# -----------------------------------------------------------------------------

async def stop_ref_clock(scu):
    """Stop clk_ref 5 ns after a rising edge and return the time of that edge."""
    await ClockCycles(scu.dut.clk_ref_i, 1)
    await Timer(5000, unit="ps")
    scu.tb.ref_clock.stop()
    return scu.ref_edges.times[-1]


def check_backup_pulse(label, last_edge, watch, settings):
    """Exactly one backup pulse, placed and sized by the settings copied at its start."""
    rises, falls = watch.request.rises(), watch.request.falls()
    assert len(rises) == 1 and len(falls) == 1, f"{label}: backup pulses {rises} {falls}"
    earliest, latest = model.backup_request_window(settings["REFCLK_MISS"],
                                                   settings["BACKUP_DELAY"])
    start_cycles = cycles_between(last_edge, rises[0])
    width = round((falls[0] - rises[0]) / SYS_PERIOD_PS)
    print(f"BACKUP {label}: request {start_cycles} clk_sys cycles after the last reference "
          f"edge, {width} cycles wide")
    assert earliest <= start_cycles <= latest, \
        f"{label}: backup pulse {start_cycles} cycles after the stop, expected {earliest} " \
        f"to {latest}"
    assert width == settings["BACKUP_PULSE"], f"{label}: backup pulse {width} cycles wide"


@cocotb.test()
async def test_reference_clock_pause_cancels_backup(dut):
    scu = await start(dut)
    timing = model.WindowTiming(3, 0, 100)
    esc_delay, rst_pulse = 100, 5
    reference = dict(QUIET_REFERENCE, PRESCALE=timing.prescale, WDG_OPEN=timing.open_tick,
                     WDG_CLOSE=timing.close_tick, ESC_DELAY=esc_delay, RST_PULSE=rst_pulse)
    await scu.bring_up(system=BACKUP_MONITOR, reference=reference)
    delay = BACKUP_MONITOR["BACKUP_DELAY"]
    await scu.kick()
    watch = PinWatch(dut)

    # pause well past REFCLK_MISS, back long before BACKUP_DELAY
    await stop_ref_clock(scu)
    await ClockCycles(dut.clk_sys_i, 100)
    await restart_ref_clock(scu)
    await ClockCycles(dut.clk_sys_i, 2 * (delay + BACKUP_MONITOR["BACKUP_PULSE"]))
    assert await scu.read("CAUSE") & REG["CAUSE_REFCLK_MISS"], "pause not judged as missing"
    assert not watch.request.rises(), \
        f"reset request at {watch.request.rises()} ps after a pause shorter than BACKUP_DELAY"
    await wait_state(scu, model.STAGE1)

    # re-arm, then software stops kicking
    await scu.kick()
    await rearm(scu)
    last_kick = await scu.kick()
    entry = last_kick.perform_edge + timing.late_offset()
    stage_two = entry + model.stage_two_offset(timing.prescale, esc_delay)
    end = stage_two + model.reset_pulse_cycles(timing.prescale, rst_pulse)
    edges = scu.ref_edges
    await edges.wait_for(end + 3)
    rises, falls = watch.request.rises(), watch.request.falls()
    assert watch.pins.falls()[-1] == edges.time_of(entry), "pins did not fall at the late edge"
    assert rises == [edges.time_of(stage_two)] and falls == [edges.time_of(end)], \
        f"reset request {rises} {falls}, expected edges {stage_two} to {end} at " \
        f"{edges.time_of(stage_two)} to {edges.time_of(end)} ps"
    assert await scu.read("REF_CAUSE") == REG["REF_CAUSE_WDG_LATE"]
    assert await scu.escalation_state() == model.HALTED
    watch.stop()

    # every later loss gives its own pulse
    for loss in range(2):
        watch = PinWatch(dut)
        last_edge = await stop_ref_clock(scu)
        await ClockCycles(dut.clk_sys_i, sum(BACKUP_MONITOR.values()) + 100)
        check_backup_pulse(f"loss {loss + 1} in HALTED", last_edge, watch, BACKUP_MONITOR)
        watch.stop()
        await restart_ref_clock(scu)
        await ClockCycles(dut.clk_ref_i, 10)
        assert await scu.read("STATUS") & status_bit("REFCLK_OK"), "reference clock not back"


@cocotb.test()
async def test_backup_timer_survives_system_reset(dut):
    scu = await start(dut)
    settings = {"REFCLK_MISS": 16, "BACKUP_DELAY": 400, "BACKUP_PULSE": 24}
    await scu.bring_up(system=settings)
    watch = PinWatch(dut)
    last_edge = await stop_ref_clock(scu)

    # system reset halfway through the delay, which returns both registers to their defaults
    await ClockCycles(dut.clk_sys_i, settings["REFCLK_MISS"] + settings["BACKUP_DELAY"] // 2)
    await scu.system_reset()
    for name in ("BACKUP_DELAY", "BACKUP_PULSE"):
        await scu.check_read(name)
    assert not await scu.read("STATUS") & status_bit("REFCLK_OK"), "missing clock forgotten"
    await ClockCycles(dut.clk_sys_i, settings["BACKUP_DELAY"] + settings["BACKUP_PULSE"] + 100)
    check_backup_pulse("system reset during the delay", last_edge, watch, settings)
    watch.stop()


# -----------------------------------------------------------------------------
# System reset side effects
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_system_reset_keeps_clock_meters(dut):
    scu = await start(dut)
    clock_causes = REG["REF_CAUSE_SYSCLK_MISS"] | REG["REF_CAUSE_SYSCLK_RANGE"]
    refclk_causes = REG["CAUSE_REFCLK_MISS"] | REG["CAUSE_REFCLK_RANGE"]
    interval = MONITOR_REFERENCE["SYSCLK_INTERVAL"]

    # A stopped system counter during a 40-cycle reset would miss about 40 of the 213
    # counts of an interval and stay equal over three half reference periods, so both
    # the range and the missing-edge detector would fire.
    hold_cycles = 40

    async def reset_and_check(label):
        await scu.system_reset(hold_cycles=hold_cycles)
        await wait_in_step(scu)
        await ClockCycles(dut.clk_ref_i, 4 * interval)
        ref_cause = await scu.read("REF_CAUSE")
        cause = await scu.read("CAUSE")
        print(f"METER system reset in {label}: REF_CAUSE 0x{ref_cause:03x}, CAUSE 0x{cause:04x}")
        assert not ref_cause & clock_causes, \
            f"system reset in {label} recorded a system clock cause, REF_CAUSE 0x{ref_cause:03x}"
        assert not cause & refclk_causes, \
            f"system reset in {label} recorded a reference clock cause, CAUSE 0x{cause:04x}"
        return ref_cause

    # SAFE
    await scu.configure(reference=dict(MONITOR_REFERENCE))
    await ClockCycles(dut.clk_sys_i, 1200)
    await scu.clear_causes()
    assert await scu.read("REF_CAUSE") == 0, "system clock meter trips at the nominal ratio"
    assert await reset_and_check("SAFE") == 0

    # ARMED, where the unlocked bank drops the system-ready level
    await scu.bring_up(reference=dict(MONITOR_REFERENCE), settle_cycles=1200)
    ref_cause = await reset_and_check("ARMED")
    assert ref_cause & REG["REF_CAUSE_NOT_READY"], "NOT_READY not recorded"
    assert await scu.escalation_state() == model.STAGE1


@cocotb.test()
async def test_nmi_cleared_by_system_reset(dut):
    scu = await start(dut)
    await scu.bring_up()

    # raised at stage one, kept through the recovery
    await scu.write_raw("SWTRIP", 1)
    await wait_state(scu, model.STAGE1)
    await ClockCycles(dut.clk_sys_i, 8)
    assert resolve(dut.nmi_o) == 1 and await scu.read("NMI") == 1, "NMI not raised"
    await scu.recover()
    await ClockCycles(dut.clk_sys_i, 8)
    assert resolve(dut.nmi_o) == 1, "NMI dropped by the recovery"

    # a system reset in SAFE clears it
    watch = LevelMonitor([dut.nmi_o], lambda: resolve(dut.nmi_o) == 1)
    await scu.system_reset()
    assert resolve(dut.nmi_o) == 0, "NMI kept through a system reset"
    assert await scu.read("NMI") == 0
    await ClockCycles(dut.clk_sys_i, 200)
    assert not watch.rises(), f"NMI raised again at {watch.rises()} ps in SAFE"
    watch.stop()

    # in stage one it is low while the system domain is held in reset
    await scu.configure({"ENC_CTRL": 0x3 if scu.options.has_enc1 else 0x1})
    await scu.lock_system()
    await scu.wait_crc_good()
    await scu.clear_causes()
    await scu.preset_positions()
    await scu.arm()
    await scu.energize()
    await scu.wait_pins_high()
    await scu.write_raw("SWTRIP", 1)
    await wait_state(scu, model.STAGE1)
    await ClockCycles(dut.clk_sys_i, 8)
    assert resolve(dut.nmi_o) == 1, "NMI not raised after re-arming"
    dut.rst_sys_ni.value = 0
    await ClockCycles(dut.clk_sys_i, 4)
    assert resolve(dut.nmi_o) == 0, "NMI high while the system domain is in reset"
    dut.rst_sys_ni.value = 1
    await ClockCycles(dut.clk_sys_i, 2)
    scu.regs.reset_system()


# -----------------------------------------------------------------------------
# Configuration CRC
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_configure_lock_arm_back_to_back(dut):
    scu = await start(dut)
    rng = random.Random(SEED + 4)
    system = {}
    for name in model.SYSTEM_CRC_ORDER:
        reg = scu.regs.by_offset[scu.offset(name)]
        system[name] = rng.getrandbits(32) & reg.mask
    system.update({"ENC_CTRL": 0x3, "ENC0_STALE_LIMIT": 0xFFFFFF, "ENC1_STALE_LIMIT": 0xFFFFFF,
                   "REFCLK_INTERVAL": 1024, "REFCLK_MIN": 0, "REFCLK_MAX": 0xFFFF,
                   "REFCLK_MISS": 32, "BACKUP_DELAY": 0xFFFFFFFF, "OVERSPEED": 0xFFFFFFFF})
    reference = {"PRESCALE": rng.randrange(1, 256), "WDG_OPEN": 0,
                 "WDG_CLOSE": model.WDG_CLOSE_MAX, "ESC_DELAY": rng.randrange(1, 0x10000),
                 "RST_PULSE": rng.randrange(1, 256), "SYSCLK_INTERVAL": rng.randrange(16, 0x10000),
                 "SYSCLK_MIN": 0, "SYSCLK_MAX": 0xFFFFF, "CHAL_SEED": rng.getrandbits(32) | 1}

    # every word, reference and lock back to back, then ARM
    await scu.clear_causes()
    await scu.configure(system, reference)
    await scu.lock_system()
    await scu.lock_reference()
    await scu.preset_positions()
    await scu.arm()
    await scu.energize()
    await scu.wait_pins_high()
    await scu.wait_crc_good()
    assert await scu.read("CAUSE") == 0 and await scu.read("REF_CAUSE") == 0, "false CRC cause"
    assert await scu.escalation_state() == model.ARMED


# -----------------------------------------------------------------------------
# Build options
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_smoke(dut):
    scu = await start(dut)
    options = scu.options
    assert await scu.read("HWCFG") == options.hwcfg, "HWCFG does not match the build"
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        await scu.check_read(reg.name)

    # registers of absent units ignore writes
    for reg in model.SYSTEM_REGISTERS + model.REFERENCE_REGISTERS:
        if not options.present(reg) and reg.access == "RW":
            await scu.check_write(reg.name, 0x55 & reg.mask)
            await scu.check_read(reg.name)

    # arm, kick, trip and recover
    await scu.bring_up()
    result = await scu.kick()
    assert not result.error
    await scu.write_raw("SWTRIP", 1)
    await ClockCycles(dut.clk_sys_i, 8)
    assert pins_low(dut)
    await wait_state(scu, model.STAGE1)
    await scu.recover()
    assert await scu.escalation_state() == model.SAFE
    await scu.arm()
    await scu.wait_pins_high(64)
    assert pins_high(dut)
