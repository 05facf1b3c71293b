# =============================================================================
# tb_wrap_resets.py : sequence wrap, backup reset and reset pulse tests
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from model.scu import regs_model as model
from safety_apb import EdgeCounter, LevelMonitor, now_ps, resolve
from safety_probe import PinWatch, cycles_between, pins_low
from scu_seq import QUIET_REFERENCE, pins_high
from tb_env import REG, SYS_PERIOD_PS
from tb_safety import (restart_ref_clock, start, status_bit, stop_ref_clock, wait_in_step,
                       wait_state)

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

WRAP_SEED = 0x2F6E_1C35
WRAP_TIMING = model.WindowTiming(0, 40, 2000)
WRAP_REFERENCE = dict(QUIET_REFERENCE, PRESCALE=WRAP_TIMING.prescale,
                      WDG_OPEN=WRAP_TIMING.open_tick, WDG_CLOSE=WRAP_TIMING.close_tick,
                      ESC_DELAY=4000, RST_PULSE=1, CHAL_SEED=WRAP_SEED)
IN_WINDOW_OFFSET = WRAP_TIMING.first_open_offset() + 4
EARLY_OFFSET = 6
DEPOSIT_OFFSET = 2
KICK_LEAD = 4

# Deposit, then one action per window from the second window after the deposit
WRAP_PLANS = [
    (0xFFFFFFFA, ["valid", "repeat", "early", "order", "repeat", "early", "order", "repeat",
                  "valid"]),
    (0xFFFFFFFB, ["valid", "valid", "early", "order", "repeat", "early", "order", "valid"]),
]

BACKUP_LIMITS = {"REFCLK_MISS": 16, "BACKUP_DELAY": 300, "BACKUP_PULSE": 16}
BACKUP_REWRITE = {"REFCLK_MISS": 40, "BACKUP_DELAY": 1000, "BACKUP_PULSE": 40}
RESET_HOLD = 4

# System reset cases: phase, anchor, clk_sys cycles after the anchor, hold cycles
BACKUP_CASES = [
    ("none", None, 0, 0),
    ("waiting", "loss", 4, RESET_HOLD),
    ("waiting", "loss", 14, RESET_HOLD),
    ("waiting", "loss", 24, RESET_HOLD),
    ("waiting", "loss", 160, RESET_HOLD),
    ("waiting", "loss", 300, RESET_HOLD),
    ("waiting", "loss", 313, RESET_HOLD),
    ("waiting", "loss", 200, 200),
    ("pulsing", "rise", 0, RESET_HOLD),
    ("pulsing", "rise", 7, RESET_HOLD),
    ("pulsing", "rise", 14, RESET_HOLD),
    ("after", "fall", 0, RESET_HOLD),
    ("after", "fall", 30, RESET_HOLD),
    ("after", "fall", 200, 40),
]
REWRITE_CASE = ("waiting", "loss", 160, RESET_HOLD)

# The encoder ready outputs are flops, so each rises at the first edge after the
# domain has left reset, one edge after the exit edge of the reset rules.
STRETCH_STOP_PS = 2_000_000
STAGE_ENTRY_PS = 1_500_000
READY_WATCH_EDGES = 8
ENTRY_EDGE = 2
EXIT_EDGE = 2
STRETCH_EXIT_EDGE = 4


def system_ready_pins(dut):
    return resolve(dut.enc0_ready_o), resolve(dut.enc1_ready_o)


# -----------------------------------------------------------------------------
# Sequence wrap
# -----------------------------------------------------------------------------

class WrapSession:
    """Kicks placed at exact reference edges, judged by the reference model."""

    def __init__(self, scu, ref_model):
        self.scu = scu
        self.ref_model = ref_model
        self.faults = 0
        self.failures = []

    async def check_window(self, label):
        scu, ref_model = self.scu, self.ref_model
        values = []
        for name in ("CHALLENGE", "SEQUENCE", "SNAPSHOT"):
            result = await scu.apb.read(scu.offset(name))
            assert not result.error, f"{label}: read of {name} refused"
            ref_model.advance_to(result.perform_edge - 1)
            values.append(result.data)
        window = ref_model.window
        expected = [window.challenge, window.sequence, window.snapshot]
        line = ", ".join(f"{name} 0x{got:08x}/0x{want:08x}" for name, got, want in
                         zip(("CHALLENGE", "SEQUENCE", "SNAPSHOT"), values, expected))
        print(f"WRAP {label}: {line}")
        if values != expected:
            self.failures.append(f"{label}: {line}")

    async def kick(self, value, offset, expected_outcome, expected_class):
        scu, ref_model = self.scu, self.ref_model
        start = ref_model.window.start
        edge = max(start + offset, scu.ref_edges.count + KICK_LEAD)
        sequence = ref_model.window.sequence
        result = await scu.apb.write_at_ref_edge(edge, scu.offset("KICK"), value)
        outcome = ref_model.kick(edge, value)
        kind = "early" if expected_outcome == "early" else expected_class
        label = f"{kind} kick {edge - start} edges into window 0x{sequence:08x}"
        assert outcome.outcome == expected_outcome and outcome.token_class == expected_class, \
            f"{label} judged {outcome.outcome}/{outcome.token_class} by the model"
        if result.error != outcome.error:
            self.failures.append(f"{label}: PSLVERR {int(result.error)}, model "
                                 f"{int(outcome.error)}")
        return outcome

    async def valid(self):
        outcome = await self.kick(self.ref_model.expected_token(), IN_WINDOW_OFFSET, "window",
                                  "valid")
        if not pins_high(self.scu.dut):
            self.failures.append(f"pins low after the valid kick of window "
                                 f"0x{self.ref_model.history[-2].sequence:08x}")
            raise AssertionError("; ".join(self.failures))
        return outcome

    async def fault(self, value, offset, expected_outcome, expected_class, optional=0):
        """A kick that must trip, then the causes checked and the block re-armed.

        Bits in optional may or may not be recorded besides the model's causes."""
        scu, ref_model = self.scu, self.ref_model
        sequence = ref_model.window.sequence
        await self.kick(value, offset, expected_outcome, expected_class)
        self.faults += 1
        await wait_state(scu, model.STAGE1)
        ref_cause = await scu.read("REF_CAUSE")
        cause = await scu.read("CAUSE")
        kind = "early" if expected_outcome == "early" else expected_class
        label = f"{kind} kick in window 0x{sequence:08x}"
        print(f"WRAP {label}: REF_CAUSE 0x{ref_cause:03x} (model 0x{ref_model.causes:03x}), "
              f"CAUSE 0x{cause:04x}")
        if ref_cause & ~optional != ref_model.causes & ~optional or cause != 0:
            self.failures.append(f"{label}: REF_CAUSE 0x{ref_cause:03x}, model "
                                 f"0x{ref_model.causes:03x}, CAUSE 0x{cause:04x}")
        assert pins_low(scu.dut), f"{label}: pins still energized"

        # recovery and ARM, with the model following
        await scu.recover()
        ref_model.causes = 0
        ref_model.state = model.SAFE
        await scu.arm()
        ref_model.state = model.ARMED
        await scu.wait_pins_high(64)

    async def run_action(self, action):
        ref_model = self.ref_model
        if action == "valid":
            await self.valid()
        elif action == "early":
            await self.fault(ref_model.expected_token(), EARLY_OFFSET, "early", "valid")
        elif action in ("repeat", "order"):
            token_class = "repeated" if action == "repeat" else "out_of_order"
            await self.fault(ref_model.previous_token, IN_WINDOW_OFFSET, "window", token_class)
            await self.valid()
        else:
            raise ValueError(action)


def deposit_sequence(dut, value):
    handle = dut.g_chal_resp.u_chal_resp.sequence_q
    handle.value = value


@cocotb.test()
async def test_sequence_wrap(dut):
    scu = await start(dut)
    if not scu.options.has_chal_resp:
        raise AssertionError("the sequence wrap needs the challenge-response unit")
    first_edge = await scu.bring_up(reference=WRAP_REFERENCE)

    # Model from the first window. Its snapshot holds the power-on causes, which
    # the model does not follow, so that one word is taken from SNAPSHOT.
    ref_model = model.ReferenceModel(WRAP_TIMING, lfsr=WRAP_SEED)
    ref_model.start_watchdog(first_edge)
    snapshot = await scu.read("SNAPSHOT")
    window = ref_model.window
    window.snapshot = snapshot
    window.token = model.token(window.challenge, window.sequence, snapshot)
    ref_model.state = model.ARMED
    ref_model.sys_ready = True
    session = WrapSession(scu, ref_model)
    await session.check_window("first window")
    watch = PinWatch(dut)
    await session.valid()

    for deposit, plan in WRAP_PLANS:
        # Deposit two edges into a window that a valid kick has just started, clear of
        # the start edge. The token of that window may or may not see the deposit, so an
        # early kick ends it and its token class is left open. The window after counts
        # on from the deposit.
        start_edge = ref_model.window.start
        assert scu.ref_edges.count == start_edge, \
            f"reference edge {scu.ref_edges.count} after the kick at edge {start_edge}"
        await scu.ref_edges.wait_for(start_edge + DEPOSIT_OFFSET)
        await FallingEdge(dut.clk_ref_i)
        deposit_sequence(dut, deposit)
        ref_model.force_sequence(deposit)
        await RisingEdge(dut.clk_sys_i)
        await session.fault(ref_model.expected_token(), EARLY_OFFSET, "early", "valid",
                            optional=model.TOKEN_WRONG)

        # the previous token is that of the deposit window, so only the own token is sent
        await session.check_window(f"window 0x{ref_model.window.sequence:08x}")
        await session.valid()
        for action in plan:
            if action != "early":
                await session.check_window(f"window 0x{ref_model.window.sequence:08x}")
            await session.run_action(action)
    await session.check_window(f"window 0x{ref_model.window.sequence:08x}")

    sequences = [window.sequence for window in ref_model.history]
    assert 0 in sequences, f"no window with sequence 0 in {[hex(s) for s in sequences]}"
    falls = watch.pins.falls()
    watch.stop()
    if len(falls) != session.faults:
        session.failures.append(f"pins fell {len(falls)} times for {session.faults} planned trips")
    for name in ("CAUSE", "REF_CAUSE"):
        value = await scu.read(name)
        if value:
            session.failures.append(f"{name} 0x{value:x} at the end")
    assert await scu.escalation_state() == model.ARMED and pins_high(dut)
    for line in session.failures:
        print("WRAP FAIL " + line)
    assert not session.failures, "; ".join(session.failures)


# -----------------------------------------------------------------------------
# Backup reset against a system reset
# -----------------------------------------------------------------------------

async def wait_cycles_after(dut, anchor_ps, cycles):
    """Return just after the first clk_sys rising edge at least cycles periods past anchor_ps."""
    target = anchor_ps + cycles * SYS_PERIOD_PS
    if target > now_ps():
        await Timer(target - now_ps(), unit="ps")
    await RisingEdge(dut.clk_sys_i)


async def pulse_system_reset(scu, hold_cycles):
    """rst_sys_ni low for hold_cycles clk_sys cycles, placed mid-cycle."""
    dut = scu.dut
    scu.apb.abort()
    await Timer(SYS_PERIOD_PS // 3, unit="ps")
    dut.rst_sys_ni.value = 0
    await ClockCycles(dut.clk_sys_i, hold_cycles)
    await Timer(SYS_PERIOD_PS // 3, unit="ps")
    dut.rst_sys_ni.value = 1
    await ClockCycles(dut.clk_sys_i, 3)
    scu.regs.reset_system()


async def check_system_reset_values(scu, label, failures):
    """Static system registers against their reset values, LOCK included."""
    for reg in model.SYSTEM_REGISTERS:
        offset = scu.offset(reg.name)
        predicted = scu.regs.read(offset)
        result = await scu.apb.read(offset)
        if result.error != predicted.error:
            failures.append(f"{label}: read {reg.name} PSLVERR {int(result.error)}")
        elif predicted.data is not None and result.data != predicted.data:
            failures.append(f"{label}: {reg.name} reads 0x{result.data:08x}, reset value "
                            f"0x{predicted.data:08x}")


async def backup_case(scu, case, rewrite, failures):
    dut = scu.dut
    phase, anchor, offset, hold = case
    label = f"reset {phase} {offset} cycles after the {anchor}, held {hold}" if anchor \
        else "no system reset"
    if rewrite:
        label += ", limits rewritten"
    await scu.bring_up(system=BACKUP_LIMITS)
    watch = PinWatch(dut)
    last_edge = await stop_ref_clock(scu)
    earliest, latest = model.backup_request_window(BACKUP_LIMITS["REFCLK_MISS"],
                                                   BACKUP_LIMITS["BACKUP_DELAY"])
    width = BACKUP_LIMITS["BACKUP_PULSE"]

    # system reset at its place
    if anchor == "loss":
        await wait_cycles_after(dut, last_edge, offset)
    elif anchor == "rise":
        await wait_cycles_after(dut, last_edge, earliest - 2)
        while resolve(dut.sys_rst_req_o) == 0:
            await RisingEdge(dut.clk_sys_i)
            if cycles_between(last_edge, now_ps()) > latest + 4:
                break
        await ClockCycles(dut.clk_sys_i, offset)
    elif anchor == "fall":
        await wait_cycles_after(dut, last_edge, earliest + width - 2)
        while resolve(dut.sys_rst_req_o) == 1:
            await RisingEdge(dut.clk_sys_i)
            if cycles_between(last_edge, now_ps()) > latest + width + 4:
                break
        await ClockCycles(dut.clk_sys_i, offset)
    if anchor:
        reset_cycle = cycles_between(last_edge, now_ps())
        await pulse_system_reset(scu, hold)
        await check_system_reset_values(scu, label, failures)
        status = await scu.read("STATUS")
        if status & status_bit("REFCLK_OK"):
            failures.append(f"{label}: STATUS.REFCLK_OK set with clk_ref stopped")

        # limits written after the reset must wait for the MON lock bit
        if rewrite:
            for name, value in BACKUP_REWRITE.items():
                await scu.write(name, value)
            for name, value in BACKUP_REWRITE.items():
                read = await scu.read(name)
                if read != value:
                    failures.append(f"{label}: {name} reads {read} after writing {value}")
    else:
        reset_cycle = None

    # long enough for a second pulse if the reset restarted the timer with the held copies
    end = 2 * (latest + width) + 100
    if reset_cycle is not None:
        end = max(end, reset_cycle + hold + latest + width + 50)
    await wait_cycles_after(dut, last_edge, end)
    watch.stop()
    check_one_pulse(dut, f"{label} (reset at cycle {reset_cycle})", watch, last_edge,
                    BACKUP_LIMITS, failures)

    # the rewritten limits take effect once the MON bit is set, at the next loss
    if rewrite:
        await restart_ref_clock(scu)
        await wait_refclk_ok(scu, label)
        await scu.write("LOCK", 1 << model.LOCK_MON)
        await ClockCycles(dut.clk_sys_i, 16)
        watch = PinWatch(dut)
        last_edge = await stop_ref_clock(scu)
        _, latest = model.backup_request_window(BACKUP_REWRITE["REFCLK_MISS"],
                                                BACKUP_REWRITE["BACKUP_DELAY"])
        await wait_cycles_after(dut, last_edge, 2 * (latest + BACKUP_REWRITE["BACKUP_PULSE"]))
        watch.stop()
        check_one_pulse(dut, f"{label}, next loss after the MON bit", watch, last_edge,
                        BACKUP_REWRITE, failures)


def check_one_pulse(dut, label, watch, last_edge, settings, failures):
    """One sys_rst_req_o pulse, placed and sized by the datasheet rules for settings."""
    earliest, latest = model.backup_request_window(settings["REFCLK_MISS"],
                                                   settings["BACKUP_DELAY"])
    width = settings["BACKUP_PULSE"]
    rises, falls = watch.request.rises(), watch.request.falls()
    starts = [cycles_between(last_edge, time) for time in rises]
    widths = [round((fall - rise) / SYS_PERIOD_PS) for rise, fall in zip(rises, falls)]
    print(f"BACKUP {label}: request rises at cycles {starts}, widths {widths} (expected one "
          f"pulse at {earliest} to {latest}, {width} wide)")
    if len(rises) != 1 or len(falls) != 1:
        failures.append(f"{label}: {len(rises)} rises and {len(falls)} falls of sys_rst_req_o")
    elif not earliest <= starts[0] <= latest or widths[0] != width:
        failures.append(f"{label}: pulse at cycle {starts[0]}, {widths[0]} wide, expected "
                        f"{earliest} to {latest} and {width} wide")
    if resolve(dut.sys_rst_req_o) != 0:
        failures.append(f"{label}: sys_rst_req_o still high at the end")


async def wait_refclk_ok(scu, label, limit=64):
    for _ in range(limit):
        if await scu.read("STATUS") & status_bit("REFCLK_OK"):
            return
    raise AssertionError(f"{label}: STATUS.REFCLK_OK not back after clk_ref restarted")


@cocotb.test()
async def test_system_reset_never_delays_backup_reset(dut):
    scu = await start(dut)
    failures = []
    cases = [(case, False) for case in BACKUP_CASES] + [(REWRITE_CASE, True)]
    for index, (case, rewrite) in enumerate(cases):
        if index:
            await restart_ref_clock(scu)
            await ClockCycles(dut.clk_ref_i, 4)
            await scu.power_cycle()
        await backup_case(scu, case, rewrite, failures)
    for line in failures:
        print("BACKUP FAIL " + line)
    assert not failures, f"{len(failures)} failures: " + "; ".join(failures)


# -----------------------------------------------------------------------------
# Reset stretch with clk_sys stopped
# -----------------------------------------------------------------------------

async def ready_edges(dut, count):
    """Encoder ready levels read after each of the next count clk_sys rising edges."""
    levels = []
    for _ in range(count):
        await RisingEdge(dut.clk_sys_i)
        await ReadOnly()
        levels.append(system_ready_pins(dut))
    await Timer(1, unit="ps")
    return levels


def in_reset_edges(levels):
    """Edges (from 1) after which both encoder ready outputs read low."""
    return [index + 1 for index, level in enumerate(levels) if level == (0, 0)]


async def reference_state(scu):
    names = [reg.name for reg in model.REFERENCE_REGISTERS
             if reg.access in ("RO", "RW") and reg.name not in ("WDG_COUNT", "ESC_TIMER",
                                                                 "REF_CAUSE", "ESC_STATUS")]
    return {name: await scu.read(name) for name in names}


async def pause_system_clock(scu):
    """Stop clk_sys low, a sixth of a period after a falling edge."""
    await FallingEdge(scu.dut.clk_sys_i)
    await Timer(SYS_PERIOD_PS // 6, unit="ps")
    scu.tb.sys_clock.stop()


def resume_system_clock(scu):
    """Restart clk_sys low, so its first rising edge comes half a period later."""
    scu.tb.sys_clock.start(start_high=False)


async def stretched_reset(scu, label, failures, pulse_delay_ps=SYS_PERIOD_PS):
    """Stop clk_sys, pulse rst_sys_ni, restart it and return the ready levels per edge."""
    dut = scu.dut
    await pause_system_clock(scu)
    await Timer(pulse_delay_ps, unit="ps")
    ready_before = system_ready_pins(dut)
    dut.rst_sys_ni.value = 0
    await Timer(SYS_PERIOD_PS // 10, unit="ps")
    if not pins_low(dut):
        failures.append(f"{label}: pins still energized after rst_sys_ni fell")
    await Timer(5 * SYS_PERIOD_PS, unit="ps")
    dut.rst_sys_ni.value = 1
    await Timer(STRETCH_STOP_PS, unit="ps")
    ready_stopped = system_ready_pins(dut)
    if ready_before != (1, 1) or ready_stopped != (1, 1):
        failures.append(f"{label}: encoder ready {ready_before} before and {ready_stopped} "
                        f"while clk_sys was stopped")
    resume_system_clock(scu)
    levels = await ready_edges(dut, READY_WATCH_EDGES)
    scu.regs.reset_system()
    edges = in_reset_edges(levels)
    print(f"STRETCH {label}: in reset after restart edges {edges} (levels {levels})")
    expected = list(range(ENTRY_EDGE, STRETCH_EXIT_EDGE + 1))
    if edges != expected:
        failures.append(f"{label}: in reset after edges {edges}, expected {expected}")
    return edges


async def check_reference_kept(scu, label, before, failures):
    after = await reference_state(scu)
    changed = [name for name in before if before[name] != after[name]]
    if changed:
        failures.append(f"{label}: reference registers changed: {changed}")


@cocotb.test()
async def test_reset_stretch_while_clock_stopped(dut):
    scu = await start(dut)
    failures = []

    # a system reset with clk_sys running, for the entry and exit rules themselves
    await RisingEdge(dut.clk_sys_i)
    await Timer(SYS_PERIOD_PS // 2, unit="ps")
    dut.rst_sys_ni.value = 0
    entry = await ready_edges(dut, 4)
    await Timer(SYS_PERIOD_PS // 2, unit="ps")
    dut.rst_sys_ni.value = 1
    leave = await ready_edges(dut, 4)
    scu.regs.reset_system()
    entered = in_reset_edges(entry)
    left = in_reset_edges(leave)
    print(f"STRETCH clock running: in reset after edges {entered} past the fall and {left} "
          f"past the rise")
    if entered != list(range(ENTRY_EDGE, 5)) or left != list(range(1, EXIT_EDGE + 1)):
        failures.append(f"clock running: in reset after edges {entered} past the fall and "
                        f"{left} past the rise, expected from edge {ENTRY_EDGE} to edge "
                        f"{EXIT_EDGE}")

    # ARMED with the pins energized: the output registers clear without a clock
    await scu.bring_up()
    reference_before = await reference_state(scu)
    await stretched_reset(scu, "ARMED", failures)
    await wait_in_step(scu)
    if not pins_low(dut):
        failures.append("ARMED: pins energized after the restart")
    await check_system_reset_values(scu, "ARMED", failures)
    cause = await scu.read("CAUSE")
    if cause:
        failures.append(f"ARMED: CAUSE 0x{cause:x} after the stretched reset")
    # the system side first sees the stage level after its reset
    if not await scu.read("NMI") or not resolve(dut.nmi_o):
        failures.append("ARMED: no NMI for a stage-one entry first seen after the reset")
    await check_reference_kept(scu, "ARMED", reference_before, failures)
    ref_cause = await scu.read("REF_CAUSE")
    state = await scu.escalation_state()
    print(f"STRETCH ARMED: REF_CAUSE 0x{ref_cause:03x}, state {model.STATE_NAMES.get(state)}")
    if ref_cause != REG["REF_CAUSE_SYSCLK_MISS"] or state != model.STAGE1:
        failures.append(f"ARMED: REF_CAUSE 0x{ref_cause:03x} and state "
                        f"{model.STATE_NAMES.get(state)}, expected SYSCLK_MISS and STAGE1")
    if resolve(dut.sys_rst_req_o):
        failures.append("ARMED: reset request raised")

    # stage one entered while clk_sys is stopped, the reset pulse after it
    await scu.power_cycle()
    await scu.bring_up()
    await stretched_reset(scu, "STAGE1", failures, pulse_delay_ps=STAGE_ENTRY_PS)
    await wait_in_step(scu)
    if not pins_low(dut):
        failures.append("STAGE1: pins energized after the restart")
    # the entry came while clk_sys was stopped, so it is first seen after the reset
    if not await scu.read("NMI") or not resolve(dut.nmi_o):
        failures.append("STAGE1: no NMI for a stage-one entry first seen after the reset")
    cause = await scu.read("CAUSE")
    state = await scu.escalation_state()
    if cause or state != model.STAGE1:
        failures.append(f"STAGE1: CAUSE 0x{cause:x}, state {model.STATE_NAMES.get(state)}")

    # SAFE with a system cause latched: the record survives the reset
    await scu.power_cycle()
    await scu.configure({"ENC_CTRL": 0x3}, dict(QUIET_REFERENCE))
    await scu.lock_all()
    await scu.write_raw("SWTRIP", 1)
    await ClockCycles(dut.clk_sys_i, 8)
    cause = await scu.read("CAUSE")
    assert cause == REG["CAUSE_SW_TRIP"], f"CAUSE 0x{cause:x} after SWTRIP in SAFE"
    reference_before = await reference_state(scu)
    await stretched_reset(scu, "SAFE", failures)
    await wait_in_step(scu)
    if not pins_low(dut):
        failures.append("SAFE: pins energized after the restart")
    await check_system_reset_values(scu, "SAFE", failures)
    cause = await scu.read("CAUSE")
    if cause != REG["CAUSE_SW_TRIP"]:
        failures.append(f"SAFE: CAUSE 0x{cause:04x} after the stretched reset, expected "
                        f"SW_TRIP alone")
    if await scu.read("NMI") or resolve(dut.nmi_o):
        failures.append("SAFE: NMI pending after the stretched reset")
    await check_reference_kept(scu, "SAFE", reference_before, failures)
    ref_cause = await scu.read("REF_CAUSE")
    state = await scu.escalation_state()
    print(f"STRETCH SAFE: REF_CAUSE 0x{ref_cause:03x}, state {model.STATE_NAMES.get(state)}")
    if ref_cause & ~REG["REF_CAUSE_SYSCLK_MISS"] or state != model.SAFE:
        failures.append(f"SAFE: REF_CAUSE 0x{ref_cause:03x} and state "
                        f"{model.STATE_NAMES.get(state)}, expected at most SYSCLK_MISS in SAFE")

    for line in failures:
        print("STRETCH FAIL " + line)
    assert not failures, "; ".join(failures)


# -----------------------------------------------------------------------------
# Short system reset pulses while ARMED
# -----------------------------------------------------------------------------

# Pulses: kind, fall after the anchor (ps), low time (ps), from the 1 ns minimum
# low time up. The anchor is a clk_sys rising edge, or for a paused clock the
# moment clk_sys stops.
SHORT_RESET_CASES = [
    ("between edges",   200, 1000),
    ("between edges",   200, 2600),
    ("between edges",   500, 1000),
    ("between edges",   800, 2000),
    ("between edges",  1200, 1000),
    ("between edges",  1200, 1600),
    ("across one edge",  200, 3100),
    ("across one edge", 1200, 2000),
    ("across one edge", 1200, 4600),
    ("across one edge", 1500, 3000),
    ("across one edge", 2800, 1000),
    ("across one edge", 2800, 3000),
    ("clock paused",     300, 1000),
    ("clock paused",     300, 2000),
    ("clock paused",     300, 4000),
    ("clock paused",    1500, 1000),
    ("clock paused",    1500, 4000),
]
PAUSE_TAIL_PS = 500
SHORT_WATCH_EDGES = 8
ID_VALUE = 0x544B5355

# Edges are counted from the first clk_sys rising edge after the fall. The
# domain enters reset at edge 2 and leaves at the second edge after the rise,
# but not before edge 4, so every pulse here keeps it in reset after edges 2
# to 4.
HELD_RESET_EDGES = [2, 3, 4]
SHORT_EXIT_EDGE = 4


class EdgeWatch:
    """Pins and encoder ready levels read after every clk_sys rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.edges = []
        self.changes = LevelMonitor([dut.brake_en_o, dut.chain_en_o], lambda: not pins_low(dut))
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_sys_i)
            await ReadOnly()
            self.edges.append((now_ps(), resolve(dut.brake_en_o), resolve(dut.chain_en_o),
                               system_ready_pins(dut)))

    def stop(self):
        self.task.cancel()
        self.changes.stop()

    def after(self, time_ps):
        return [edge for edge in self.edges if edge[0] > time_ps]

    def energized_edges(self, time_ps):
        """Edges after time_ps, counted from 1, at which either driver reads energized."""
        return [(index + 1, brake, chain)
                for index, (_, brake, chain, _) in enumerate(self.after(time_ps))
                if brake or chain]


def pin_text(dut):
    return f"brake 0b{resolve(dut.brake_en_o):02b} chain 0b{resolve(dut.chain_en_o):02b}"


async def apply_short_reset(scu, kind, fall_ps, low_ps, label, failures):
    """Drive one rst_sys_ni pulse and return the time of its fall."""
    dut = scu.dut
    scu.apb.abort()
    if kind == "clock paused":
        await pause_system_clock(scu)
    else:
        await RisingEdge(dut.clk_sys_i)
    await Timer(fall_ps, unit="ps")
    fall_time = now_ps()
    dut.rst_sys_ni.value = 0
    await Timer(1, unit="ps")
    if not pins_low(dut):
        failures.append(f"{label}: {pin_text(dut)} just after rst_sys_ni fell")
    await Timer(low_ps - 1, unit="ps")
    dut.rst_sys_ni.value = 1
    await Timer(1, unit="ps")
    if not pins_low(dut):
        failures.append(f"{label}: {pin_text(dut)} just after rst_sys_ni rose")
    if kind == "clock paused":
        await Timer(PAUSE_TAIL_PS - 1, unit="ps")
        resume_system_clock(scu)
    scu.regs.reset_system()
    return fall_time


async def check_first_access(scu, watch, fall_time, label, failures):
    """Read ID with its setup phase in the cycle after the exit edge."""
    dut = scu.dut
    passed = len(watch.after(fall_time))
    for _ in range(SHORT_EXIT_EDGE - passed):
        await RisingEdge(dut.clk_sys_i)
    result = await scu.apb.read(scu.offset("ID"))
    if result.error or result.data != ID_VALUE:
        failures.append(f"{label}: first read of ID after edge {SHORT_EXIT_EDGE} gave "
                        f"0x{result.data:08x}, PSLVERR {int(result.error)}")

    await ClockCycles(dut.clk_sys_i, SHORT_WATCH_EDGES)
    levels = [ready for _, _, _, ready in watch.after(fall_time)[:SHORT_WATCH_EDGES]]
    edges = in_reset_edges(levels)
    print(f"SHORT {label}: in reset after edges {edges}")
    if edges != HELD_RESET_EDGES:
        failures.append(f"{label}: in reset after edges {edges}, expected {HELD_RESET_EDGES}")


def check_low_until_arm(watch, fall_time, label, failures):
    """Pins low at every edge and between edges from fall_time to the end of the watch."""
    energized = watch.energized_edges(fall_time)
    rises = [round(time - fall_time) for time in watch.changes.rises() if time > fall_time]
    if energized:
        edges = ", ".join(f"edge {index} brake 0b{brake:02b} chain 0b{chain:02b}"
                          for index, brake, chain in energized[:6])
        failures.append(f"{label}: energized before the ARM: {edges}")
    elif rises:
        failures.append(f"{label}: pins rose between edges, {rises[:4]} ps after the fall")
    return (f"{len(watch.after(fall_time))} edges to the ARM, energized at "
            f"{[index for index, _, _ in energized]}, rises {rises[:4]} ps after the fall")


async def rearm_after_system_reset(scu, label, failures):
    """Check the records, then system bank, recovery and ARM. Returns once ARM is accepted."""
    await wait_in_step(scu)
    await wait_state(scu, model.STAGE1)
    cause = await scu.read("CAUSE")
    ref_cause = await scu.read("REF_CAUSE")
    if cause or ref_cause != REG["REF_CAUSE_NOT_READY"]:
        failures.append(f"{label}: CAUSE 0x{cause:04x} and REF_CAUSE 0x{ref_cause:03x}, "
                        f"expected NOT_READY alone")

    await scu.configure({"ENC_CTRL": 0x3 if scu.options.has_enc1 else 0x1})
    await scu.lock_system()
    await scu.wait_crc_good()
    await scu.recover()
    await scu.preset_positions()
    await scu.arm()


async def rearm_and_energize(scu, watch, fall_time, label, failures):
    """Re-arm, check the pins at every edge from the fall to the ARM, then energize."""
    await rearm_after_system_reset(scu, label, failures)
    watch.stop()
    summary = check_low_until_arm(watch, fall_time, label, failures)
    await scu.energize()
    await scu.wait_pins_high(64)
    return summary


@cocotb.test()
async def test_short_system_reset_while_armed(dut):
    scu = await start(dut)
    failures = []
    await scu.bring_up()

    for kind, fall_ps, low_ps in SHORT_RESET_CASES:
        label = f"{kind}, fall at {fall_ps} ps, low {low_ps} ps"
        assert pins_high(dut), f"{label}: pins not energized before the pulse"
        watch = EdgeWatch(dut)
        fall_time = await apply_short_reset(scu, kind, fall_ps, low_ps, label, failures)
        await check_first_access(scu, watch, fall_time, label, failures)
        summary = await rearm_and_energize(scu, watch, fall_time, label, failures)
        print(f"SHORT {label}: {summary}")

    for line in failures:
        print("SHORT FAIL " + line)
    assert not failures, f"{len(failures)} failures: " + "; ".join(failures)


# -----------------------------------------------------------------------------
# Pairs of reset pulses while ARMED
# -----------------------------------------------------------------------------

# Times are (edge, ps after that edge), with edges counted from the first fall
# and edge 0 the anchor edge before it. Every pair starts with the same short
# pulse, low at no edge. A pause stops clk_sys low after its edge and restarts
# it, so the next rising edge comes PAUSE_PS + half a period later.
FIRST_PULSE = ((0, 300), (0, 1300))
PAUSE_STOP_PS = 2000
PAUSE_PS = 5000
PAIR_WATCH_EDGES = 12

# Second pulse: kind, fall, rise, edge before the pause, edges at which
# rst_sys_ni is low, last edge with the encoder ready outputs low. A restart
# leaves reset at edge 4 and enters again at edge 5, which the ready flops never
# show, so they read low from edge 2 to the second exit.
PAIR_CASES = [
    ("held",     (0, 1600), (0, 2700), None, [],           4),
    ("held",     (1,  500), (1, 1700), None, [],           4),
    ("held",     (0, 1600), (2, 1000), None, [1, 2],       4),
    ("held",     (1, 1500), (2, 1500), None, [2],          4),
    ("held",     (1, 1500), (3, 1000), None, [2, 3],       5),
    ("in reset", (2,  500), (2, 2000), None, [],           4),
    ("restart",  (3,  300), (3, 2500), None, [],           7),
    ("in reset", (2, 1000), (3, 1000), None, [3],          5),
    ("in reset", (2, 1000), (4, 1000), None, [3, 4],       6),
    ("in reset", (2, 1000), (6, 1000), None, [3, 4, 5, 6], 8),
    ("restart",  (3, 1500), (4, 1000), None, [4],          7),
    ("restart",  (3, 1500), (5, 1000), None, [4, 5],       7),
    ("restart",  (3, 1500), (6, 1000), None, [4, 5, 6],    8),
    ("held",     (0, 1600), (2, 1000), 2,    [1, 2],       4),
    ("in reset", (2, 2500), (2, 4500), 2,    [],           4),
    ("in reset", (2, 3000), (3, 1000), 2,    [3],          5),
    ("in reset", (2, 3000), (4, 1000), 2,    [3, 4],       6),
    ("restart",  (3, 1000), (3, 4000), 3,    [],           7),
    ("restart",  (3, 3000), (3, 5000), 3,    [],           7),
    ("restart",  (3, 3000), (4, 1000), 3,    [4],          7),
    ("restart",  (3, 3000), (5, 1000), 3,    [4, 5],       7),
]


def pair_label(kind, fall, rise, pause):
    label = f"{kind}, fall {fall[0]}+{fall[1]} ps, rise {rise[0]}+{rise[1]} ps"
    if pause is not None:
        label += f", paused after edge {pause}"
    return label


def pair_events(fall, rise, pause):
    (first_fall, first_rise) = FIRST_PULSE
    events = [(*first_fall, "fall"), (*first_rise, "rise"), (*fall, "fall"), (*rise, "rise")]
    if pause is not None:
        events += [(pause, PAUSE_STOP_PS, "stop"), (pause, PAUSE_STOP_PS + PAUSE_PS, "resume")]
    return sorted(events, key=lambda event: (event[0], event[1]))


async def drive_pulse_pair(scu, counter, base, events, label, failures):
    """Drive events at their edge offsets and return the time of each."""
    dut = scu.dut
    times = []
    for edge, offset, action in events:
        await counter.wait_for(base + edge)
        target = counter.time_of(base + edge) + offset
        if target < now_ps():
            raise AssertionError(f"{label}: {action} at {edge}+{offset} ps is already past")
        if target > now_ps():
            await Timer(target - now_ps(), unit="ps")
        times.append((action, now_ps()))
        if action == "fall":
            dut.rst_sys_ni.value = 0
            await Timer(1, unit="ps")
            if not pins_low(dut):
                failures.append(f"{label}: {pin_text(dut)} just after the fall at {edge}+"
                                f"{offset} ps")
        elif action == "rise":
            dut.rst_sys_ni.value = 1
        elif action == "stop":
            scu.tb.sys_clock.stop()
        else:
            resume_system_clock(scu)
    return times


def low_edges(edges, times):
    """Edges (from 1) at which rst_sys_ni was low."""
    pulses = list(zip([time for action, time in times if action == "fall"],
                      [time for action, time in times if action == "rise"]))
    return [index + 1 for index, (time, _, _, _) in enumerate(edges)
            if any(fall < time < rise for fall, rise in pulses)]


async def read_id_after_edge(scu, counter, edge, expect_error, label, failures):
    """Read ID with its setup phase in the cycle after the given edge."""
    # a step past the edge lets the counter take an edge that has just come
    await Timer(1, unit="ps")
    await counter.wait_for(edge)
    result = await scu.apb.read(scu.offset("ID"))
    if result.setup_time != counter.time_of(edge + 1):
        raise AssertionError(f"{label}: read of ID not started in the cycle after its edge")
    if expect_error and not result.error:
        failures.append(f"{label}: read of ID in reset completed without PSLVERR")
    elif not expect_error and (result.error or result.data != ID_VALUE):
        failures.append(f"{label}: read of ID after the exit gave 0x{result.data:08x}, "
                        f"PSLVERR {int(result.error)}")


@cocotb.test()
async def test_reset_pulse_pairs_while_armed(dut):
    scu = await start(dut)
    failures = []
    await scu.bring_up()
    counter = EdgeCounter(dut.clk_sys_i)

    for kind, fall, rise, pause, low, exit_edge in PAIR_CASES:
        label = pair_label(kind, fall, rise, pause)
        assert pins_high(dut), f"{label}: pins not energized before the pair"
        scu.apb.abort()
        watch = EdgeWatch(dut)
        await RisingEdge(dut.clk_sys_i)
        await Timer(1, unit="ps")
        base = counter.count
        events = pair_events(fall, rise, pause)
        stimulus = cocotb.start_soon(drive_pulse_pair(scu, counter, base, events, label,
                                                      failures))

        # one read ending in the last reset cycle, one more at the entry where it fits
        reset_reads = sorted({ENTRY_EDGE, exit_edge - 2})
        if len(reset_reads) == 2 and reset_reads[1] - reset_reads[0] < 2:
            reset_reads = reset_reads[1:]
        for edge in reset_reads:
            await read_id_after_edge(scu, counter, base + edge, True, label, failures)
        await read_id_after_edge(scu, counter, base + exit_edge, False, label, failures)
        times = await stimulus
        scu.regs.reset_system()

        # ready levels per edge, from the first fall
        first_fall = times[0][1]
        await counter.wait_for(base + PAIR_WATCH_EDGES + 1)
        edges = watch.after(first_fall)[:PAIR_WATCH_EDGES]
        met = low_edges(edges, times)
        if met != low:
            raise AssertionError(f"{label}: rst_sys_ni low at edges {met}, planned {low}")
        levels = [ready for _, _, _, ready in edges]
        in_reset = in_reset_edges(levels)
        mixed = [index + 1 for index, level in enumerate(levels) if level not in ((0, 0), (1, 1))]
        expected = list(range(ENTRY_EDGE, exit_edge + 1))
        print(f"PAIR {label}: low at edges {met}, in reset after edges {in_reset}")
        if mixed:
            failures.append(f"{label}: encoder ready outputs differ after edges {mixed}")
        if in_reset != expected:
            failures.append(f"{label}: in reset after edges {in_reset}, expected {expected}")

        summary = await rearm_and_energize(scu, watch, first_fall, label, failures)
        print(f"PAIR {label}: {summary}")

    counter.stop()
    for line in failures:
        print("PAIR FAIL " + line)
    assert not failures, f"{len(failures)} failures: " + "; ".join(failures)
