# =============================================================================
# tb_scu_rules.py : NMI, results in flight, NOT_READY order, idle PRDATA
# =============================================================================

import copy
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import encoder_stim as stim  # noqa: E402
from model.scu import regs_model as rm  # noqa: E402
from model.scu import sample_model as sm  # noqa: E402
from model.scu.scu_model import NOT_READY, entry_outcomes, nmi_rise, taken_edges  # noqa: E402
from safety_apb import now_ps, resolve  # noqa: E402
from scu_seq import Scu  # noqa: E402
from tb_env import REF_PERIOD_PS, REG, SYS_PERIOD_PS  # noqa: E402
from tb_sample import ENC_FIELDS, MOTION_FIELDS, open_window  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

# Ticks of one reference cycle and a stage two out of reach, so ESC_TIMER counts the
# edges since the entry
RULE_REFERENCE = {
    "PRESCALE": 0,
    "WDG_OPEN": 0,
    "WDG_CLOSE": rm.WDG_CLOSE_MAX,
    "ESC_DELAY": 0xFFFF,
    "RST_PULSE": 2,
}

ANGLE = 5000
SETTLE_SAMPLES = 16
HOLD_SAMPLES = 64
STEP = 5
RUN = 12
SLIP = 400
DRAIN_CYCLES = 100
RESET_HOLD_EDGES = 3
SLIP_SAMPLES = 400
SLIP_STEPS = range(80, 120)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

class RuleBench:
    """Samples placed at exact handshake edges, with the sample model beside them."""

    def __init__(self, dut):
        self.dut = dut
        self.scu = Scu(dut)
        self.options = self.scu.options
        self.width = self.options.sample_w
        self.model = sm.SamplePathModel(self.width, bool(self.options.has_diverse),
                                        bool(self.options.has_enc1))
        self.encoders = []
        self.edge_zero = 0
        self.ports = [(dut.enc0_valid_i, dut.enc0_sin_i, dut.enc0_cos_i, dut.enc0_ready_o),
                      (dut.enc1_valid_i, dut.enc1_sin_i, dut.enc1_cos_i, dut.enc1_ready_o)]
        self.mask = (1 << self.width) - 1

    async def start(self):
        await self.scu.power_on()
        self.scu.quiet_apb_master()
        self.edge_zero = now_ps()

    # Time
    def cycle_of(self, time_ps):
        return round((time_ps - self.edge_zero) / SYS_PERIOD_PS)

    def time_of(self, cycle):
        return self.edge_zero + cycle * SYS_PERIOD_PS

    @property
    def cycle(self):
        return self.cycle_of(now_ps())

    def sys_edge_after(self, time_ps):
        return self.time_of((time_ps - self.edge_zero) // SYS_PERIOD_PS + 1)

    def ref_edge_after(self, time_ps):
        edges = self.scu.ref_edges
        if time_ps < edges.times[-1]:
            return edges.index_at(time_ps) + 1
        return edges.count + (time_ps - edges.times[-1]) // REF_PERIOD_PS + 1

    def ref_edge_time(self, index):
        edges = self.scu.ref_edges
        if index <= edges.count:
            return edges.time_of(index)
        return edges.times[-1] + (index - edges.count) * REF_PERIOD_PS

    def taken(self, cycle):
        return taken_edges(self.time_of(cycle), self.ref_edge_after, self.ref_edge_time)

    # Configuration
    async def configure(self, encoder, motion):
        present = (0, 1) if self.options.has_enc1 else (0,)
        self.encoders = [sm.EncoderConfig(**vars(encoder)) for _ in range(2)]
        words = {}
        for index in present:
            for field, value in zip(ENC_FIELDS, self.encoders[index].words()):
                words[f"ENC{index}_{field}"] = value
        for field, value in zip(MOTION_FIELDS, motion.words()):
            words[field] = value
        await self.scu.configure(words)
        await self.scu.enable_encoders()
        self.model.configure_motion(motion)
        for index in present:
            self.encoders[index].enable = True
            self.model.configure_encoder(index, self.encoders[index], self.cycle)

    async def set_stale_limit(self, limit):
        for index in (0, 1) if self.options.has_enc1 else (0,):
            await self.scu.write(f"ENC{index}_STALE_LIMIT", limit)
            self.encoders[index].stale_limit = limit
            self.model.configure_encoder(index, self.encoders[index], self.cycle)

    async def preset(self):
        await self.scu.preset_positions(0, 0)
        self.model.preset(0, 0 if self.options.has_channel_b else None)

    async def arm(self):
        await self.scu.configure(reference=RULE_REFERENCE)
        await self.scu.lock_all()
        await self.scu.arm()
        await self.scu.energize()
        await self.scu.wait_pins_high()

    # Samples
    def pairs(self, angles0, angles1):
        """Sample plan from two angle lists in ulp; None leaves the encoder idle."""
        plan = []
        for angle0, angle1 in zip(angles0, angles1):
            entry = []
            for angle in (angle0, angle1):
                if angle is None:
                    entry.append(None)
                elif angle == "zero":
                    entry.append((0, 0))
                else:
                    sin, cos = stim.exact_vectors(self.width, np.array([angle]))
                    entry.append((int(sin[0]), int(cos[0])))
            plan.append(entry)
        return plan

    async def play(self, plan, start):
        """Present the plan from handshake edge start on, one step per clk_sys cycle."""
        dut = self.dut
        while self.cycle < start - 1:
            await RisingEdge(dut.clk_sys_i)
        assert self.cycle == start - 1, f"stream planned from edge {start}, now {self.cycle}"
        for step, entry in enumerate(plan):
            for index, pair in enumerate(entry):
                valid, sin_pin, cos_pin, _ready = self.ports[index]
                if pair is None:
                    valid.value = 0
                else:
                    sin_pin.value = pair[0] & self.mask
                    cos_pin.value = pair[1] & self.mask
                    valid.value = 1
            await ReadOnly()
            for index, pair in enumerate(entry):
                if pair is not None:
                    assert resolve(self.ports[index][3]), \
                        f"enc{index}_ready_o low at edge {start + step}"
            await RisingEdge(dut.clk_sys_i)
        for valid, _sin, _cos, _ready in self.ports:
            valid.value = 0

    def feed(self, plan, start, model=None):
        """Give a plan to the model as accepted at its edges."""
        streams = {}
        for index in (0, 1) if self.options.has_enc1 else (0,):
            cycles, sins, coses = [], [], []
            for step, entry in enumerate(plan):
                if entry[index] is not None:
                    cycles.append(start + step)
                    sins.append(entry[index][0])
                    coses.append(entry[index][1])
            if cycles:
                streams[index] = (np.array(cycles, dtype=np.int64), np.array(sins),
                                  np.array(coses))
        (model or self.model).stream(streams)

    async def run(self, plan, start=None):
        start = self.cycle + 3 if start is None else start
        self.feed(plan, start)
        await self.play(plan, start)
        await ClockCycles(self.dut.clk_sys_i, DRAIN_CYCLES)
        self.model.advance(self.cycle)
        return start

    # Checks
    async def check_sample_path(self, label):
        expected = self.model.registers()
        problems = []
        for name in ("POS_A", "POS_B", "XC_DIFF"):
            observed = await self.scu.read(name)
            if observed != expected[name]:
                problems.append(f"{name} {sm.sign_extend(observed, 32)}, model "
                                f"{sm.sign_extend(expected[name], 32)}")
        causes = (await self.scu.read("CAUSE")) & sm.SAMPLE_CAUSES
        if causes != self.model.causes & sm.SAMPLE_CAUSES:
            problems.append(f"CAUSE 0x{causes:x}, model 0x{self.model.causes:x}")
        assert not problems, f"{label}: " + "; ".join(problems)
        self.dut._log.info("%s: XC_DIFF %d and CAUSE 0x%x match the model", label,
                           sm.sign_extend(expected["XC_DIFF"], 32), causes)


async def start(dut):
    bench = RuleBench(dut)
    await bench.start()
    return bench


async def still_start(bench, encoder, motion):
    """Configure, settle both encoders at one angle and preset both positions."""
    await bench.configure(encoder, motion)
    angles = [ANGLE] * SETTLE_SAMPLES
    await bench.run(bench.pairs(angles, angles))
    await bench.preset()


async def armed_for_slip(dut):
    """Bench armed at rest with the cross-check settings that a slip plan trips."""
    bench = await start(dut)
    await still_start(bench, open_window(), sm.MotionConfig(xc_tol=16, xc_debounce=4))
    await bench.arm()
    return bench


# -----------------------------------------------------------------------------
# Channel results in flight when the reference is lost
# -----------------------------------------------------------------------------

async def results_in_flight(dut, kind, arrives_first):
    """RUN disagreeing results, the last one reaching the motion unit one cycle before
    the amplitude or stale condition (arrives_first) or in its first cycle."""
    bench = await start(dut)
    width = bench.width
    assert bench.options.has_enc1, "the in-flight cases need the second encoder"
    encoder = open_window(invalid_limit=0)
    motion = sm.MotionConfig(xc_tol=0, xc_debounce=RUN - 1)
    await still_start(bench, encoder, motion)

    # encoder 1 walks away from encoder 0, so each result moves XC_DIFF by STEP
    still = [ANGLE] * HOLD_SAMPLES
    walk0 = [ANGLE] * RUN
    walk1 = [ANGLE + STEP * (index + 1) for index in range(RUN)]
    gap = sm.result_delay(width) - sm.AMP_DELAY + (1 if arrives_first else 0)
    if kind == "amplitude":
        angles0 = still + walk0 + [None] * (gap - 1) + ["zero"]
        angles1 = still + walk1 + [None] * gap
        plan = bench.pairs(angles0, angles1)
        await bench.run(plan)
    else:
        # the stale condition in cycle c + 5 against the angle of the last sample
        limit = sm.result_delay(width) - sm.STALE_DELAY + (0 if arrives_first else -1)
        plan = bench.pairs(still + walk0, still + walk1)
        start_edge = bench.cycle + 3
        bench.feed(plan[:HOLD_SAMPLES // 2], start_edge)
        task = cocotb.start_soon(bench.play(plan, start_edge))
        await ClockCycles(dut.clk_sys_i, 4)
        await bench.set_stale_limit(limit)
        assert bench.cycle < start_edge + HOLD_SAMPLES // 2, "stale limit written too late"
        await task
        bench.feed(plan[HOLD_SAMPLES // 2:], start_edge + HOLD_SAMPLES // 2)
        await ClockCycles(dut.clk_sys_i, DRAIN_CYCLES)
        bench.model.advance(bench.cycle)

    lost = sm.ENC0_AMP if kind == "amplitude" else sm.ENC0_STALE
    assert bench.model.causes & lost, f"{kind}: the model saw no loss of reference"
    disagree = bool(bench.model.causes & sm.DISAGREE)
    assert disagree == arrives_first, \
        f"{kind}: the model {'raises' if disagree else 'drops'} DISAGREE for a last result " \
        f"{'before' if arrives_first else 'in the first cycle of'} the condition"
    await bench.check_sample_path(f"{kind}, last result "
                                  f"{'one cycle before' if arrives_first else 'with'} "
                                  f"the condition")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_result_before_amplitude_condition(dut):
    await results_in_flight(dut, "amplitude", True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_result_with_amplitude_condition(dut):
    await results_in_flight(dut, "amplitude", False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_result_before_stale_condition(dut):
    await results_in_flight(dut, "stale", True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_result_with_stale_condition(dut):
    await results_in_flight(dut, "stale", False)


# -----------------------------------------------------------------------------
# NOT_READY against the fault summary
# -----------------------------------------------------------------------------

def loss_start(bench, first_step, same_edge):
    """Plan step of the invalid sample for which the fault summary and the ready fall
    reach the reference side at one edge, or the summary one edge earlier."""
    base = bench.cycle + 40
    for step in range(first_step, first_step + 60):
        launch = base + step + sm.AMP_DELAY
        fault_time = bench.time_of(launch)
        ready_time = bench.time_of(launch + sm.READY_DELAY)
        edge_time = bench.ref_edge_time(bench.ref_edge_after(fault_time))
        if same_edge and edge_time > ready_time + 3000:
            return base, step
        if not same_edge and fault_time + 3000 < edge_time <= ready_time:
            return base, step
    raise AssertionError("no sample phase gives the wanted arrival order")


async def not_ready_order(dut, same_edge):
    bench = await start(dut)
    await still_start(bench, open_window(invalid_limit=0), sm.MotionConfig(xc_tol=64))
    await bench.arm()

    base, step = loss_start(bench, HOLD_SAMPLES, same_edge)
    angles0 = [ANGLE] * step + ["zero"] + [None] * 40
    angles1 = [ANGLE] * (step + 41)
    plan = bench.pairs(angles0, angles1)
    launches = len(bench.model.launches)
    losses = len(bench.model.losses)
    await bench.run(plan, base)

    launch = min(cycle for cycle, _bits in bench.model.launches[launches:])
    loss = min(bench.model.losses[losses:])
    fault_edges = bench.taken(launch)
    ready_edges = bench.taken(loss + sm.READY_DELAY)
    entries, recorded = entry_outcomes(fault_edges, ready_edges)
    assert len(entries) == 1 and len(recorded) == 1, "arrival edge inside the crossing window"
    assert recorded == {same_edge}, "phase search gave the other arrival order"
    dut._log.info("fault summary taken at clk_ref edge %s, ready fall at %s, entry at %d",
                  sorted(fault_edges), sorted(ready_edges), entries[0])

    ref_cause = await bench.scu.read("REF_CAUSE")
    expected = NOT_READY if same_edge else 0
    assert ref_cause == expected, \
        f"REF_CAUSE 0x{ref_cause:03x}, model 0x{expected:03x}"
    result = await bench.scu.apb.read(bench.scu.offset("ESC_TIMER"))
    timer = rm.escalation_timer(entries[0], result.perform_edge, 0)
    assert not result.error and result.data == timer, \
        f"ESC_TIMER {result.data}, model {timer} for an entry at edge {entries[0]}"
    state = await bench.scu.escalation_state()
    assert state == rm.STAGE1, f"escalation state {rm.STATE_NAMES.get(state)}"
    await bench.check_sample_path("after the loss")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_not_ready_with_fault_at_one_edge(dut):
    await not_ready_order(dut, True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_not_ready_after_fault_one_edge_later(dut):
    await not_ready_order(dut, False)


# -----------------------------------------------------------------------------
# NMI around a reference reset
# -----------------------------------------------------------------------------

class NmiWatch:
    """nmi_o and the encoder ready outputs after every clk_sys edge."""

    def __init__(self, bench):
        self.bench = bench
        self.levels = []
        self.ready = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk_sys_i)
            await ReadOnly()
            cycle = self.bench.cycle
            self.levels.append((cycle, resolve(dut.nmi_o)))
            self.ready.append((cycle, (resolve(dut.enc0_ready_o), resolve(dut.enc1_ready_o))))

    def stop(self):
        self.task.cancel()


def slip_plan(bench, count, slip_at):
    angles0 = [ANGLE] * count
    angles1 = [ANGLE + (SLIP if slip_at is not None and index >= slip_at else 0)
               for index in range(count)]
    return bench.pairs(angles0, angles1)


def place_slip(bench, count, base):
    """Slip plan fed to the model from edge base, with the stage entry time.

    The slip trips DISAGREE, whose launch gives the entry edge exactly. The slip is
    moved until the fault summary is launched outside the crossing window."""
    for slip_at in SLIP_STEPS:
        trial = copy.deepcopy(bench.model)
        launches = len(trial.launches)
        plan = slip_plan(bench, count, slip_at)
        bench.feed(plan, base, trial)
        launch = min(cycle for cycle, _bits in trial.launches[launches:])
        entries, _recorded = entry_outcomes(bench.taken(launch), None)
        if len(entries) == 1:
            bench.model = trial
            return plan, launch, bench.ref_edge_time(entries[0])
    raise AssertionError("every slip launches the fault summary in the window")


async def nmi_around_reference_reset(dut, case):
    bench = await armed_for_slip(dut)

    count = SLIP_SAMPLES
    base = bench.cycle + 60
    entry_time = None
    if case == "no_trip":
        plan = slip_plan(bench, count, None)
        bench.feed(plan, base)
    else:
        plan, launch, entry_time = place_slip(bench, count, base)
        nmi_alone = bench.cycle_of(nmi_rise(entry_time, None, bench.sys_edge_after))
    if case in ("after_nmi", "nmi_cleared"):
        reset_edge = nmi_alone + 60
    elif case == "in_flight":
        reset_edge = bench.cycle_of(bench.sys_edge_after(entry_time))
    elif case == "before_entry":
        reset_edge = bench.cycle_of(entry_time) - 4
        assert reset_edge > launch, "reset planned before the fault summary rose"
    else:
        reset_edge = base + count // 2
    nmi_edge = bench.cycle_of(nmi_rise(entry_time, bench.time_of(reset_edge),
                                       bench.sys_edge_after))
    dut._log.info("%s: entry at %s ps, reference reset after clk_sys edge %d, NMI from edge "
                  "%d", case, entry_time, reset_edge, nmi_edge)

    watch = NmiWatch(bench)
    task = cocotb.start_soon(bench.play(plan, base))
    clear_edge = None
    if case == "nmi_cleared":
        while bench.cycle < nmi_alone + 4:
            await RisingEdge(dut.clk_sys_i)
        await bench.scu.write_raw("NMI", 1)
        clear_edge = bench.cycle
    while bench.cycle < reset_edge:
        await RisingEdge(dut.clk_sys_i)
    dut.rst_ref_ni.value = 0
    await ClockCycles(dut.clk_ref_i, RESET_HOLD_EDGES)
    await Timer(SYS_PERIOD_PS, unit="ps")
    dut.rst_ref_ni.value = 1
    release_edge = bench.cycle
    await task
    await ClockCycles(dut.clk_sys_i, DRAIN_CYCLES)
    watch.stop()

    # every clk_sys edge from the stream start to well after the release
    first = base if clear_edge is None else clear_edge + 2
    wrong = []
    for cycle, level in watch.levels:
        if cycle < first:
            continue
        expected = int(cycle >= nmi_edge and clear_edge is None)
        if level != expected:
            wrong.append(f"edge {cycle}: {level}, model {expected}")
    checked = sum(1 for cycle, _level in watch.levels if cycle >= first)
    dut._log.info("%s: nmi_o checked at %d clk_sys edges, reset released after edge %d", case,
                  checked, release_edge)
    assert not wrong, f"{case}: nmi_o " + "; ".join(wrong[:6])

    await bench.scu.wait_reference_out_of_reset()
    value = await bench.scu.read("NMI")
    assert value == int(clear_edge is None), f"{case}: NMI reads {value}"
    await expect_state(bench, rm.SAFE, f"{case}: after the reset")


async def read_bridged(bench, name):
    """Read a reference register, retrying while the bridge refuses after a reset."""
    for _ in range(BRIDGE_POLL_LIMIT):
        result = await bench.scu.apb.read(bench.scu.offset(name))
        if not result.error:
            break
    return result


async def expect_state(bench, expected, label):
    result = await read_bridged(bench, "ESC_STATUS")
    state = result.data & 0x7
    assert not result.error and state == expected, \
        f"{label}: state {rm.STATE_NAMES.get(state)}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_after_nmi(dut):
    await nmi_around_reference_reset(dut, "after_nmi")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_with_entry_in_flight(dut):
    await nmi_around_reference_reset(dut, "in_flight")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_before_entry(dut):
    await nmi_around_reference_reset(dut, "before_entry")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_while_armed(dut):
    await nmi_around_reference_reset(dut, "no_trip")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_after_clear(dut):
    await nmi_around_reference_reset(dut, "nmi_cleared")


# -----------------------------------------------------------------------------
# NMI around a system reset
# -----------------------------------------------------------------------------

LONG_PULSE_LEAD = 12
LONG_PULSE_TAIL = 40
AFTER_NMI_EDGES = 30
AFTER_NMI_PULSE = 20
QUIET_EDGES = 300
CLEAR_WATCH_EDGES = 50
REENTRY_LIMIT = 64
AFTER_EXIT_EDGES = 4
BRIDGE_POLL_LIMIT = 200


async def at_time(time_ps, label):
    delay = time_ps - now_ps()
    assert delay > 0, f"{label} planned at {time_ps} ps, now {now_ps()} ps"
    await Timer(delay, unit="ps")


def reset_window(bench, fall_ps, rise_ps):
    """clk_sys edges at which the system domain enters and leaves reset."""
    first = bench.cycle_of(bench.sys_edge_after(fall_ps))
    second_after_rise = bench.cycle_of(bench.sys_edge_after(rise_ps)) + 1
    return first + 1, max(second_after_rise, first + 3)


def stage_seen_edge(bench, entry_time):
    """Second clk_sys edge after the entry edge, where the stage level crosses."""
    return bench.cycle_of(bench.sys_edge_after(bench.sys_edge_after(entry_time)))


async def tripped_bench(dut):
    """Armed bench with a stream that trips DISAGREE and ends before its launch.

    Returns the bench, the stream, its first edge, the launch cycle and the entry time."""
    bench = await armed_for_slip(dut)

    # the stream stops at the launch, so no sample meets the system reset
    base = bench.cycle + 60
    untouched = copy.deepcopy(bench.model)
    plan, launch, entry_time = place_slip(bench, SLIP_SAMPLES, base)
    plan = plan[:launch - base]
    bench.model = untouched
    launches = len(bench.model.launches)
    bench.feed(plan, base)
    first_launch = min(cycle for cycle, _bits in bench.model.launches[launches:])
    assert first_launch == launch, f"shortened stream launches at {first_launch}, not {launch}"
    return bench, plan, base, launch, entry_time


async def pulse_system_reset(bench, fall_ps, rise_ps, nmi_before=None):
    """Drive rst_sys_ni low between two absolute times and check nmi_o at its fall."""
    dut = bench.dut
    await at_time(fall_ps, "rst_sys_ni fall")
    if nmi_before is not None:
        level = resolve(dut.nmi_o)
        assert level == nmi_before, f"nmi_o {level} just before rst_sys_ni fell"
    dut.rst_sys_ni.value = 0
    await Timer(1, unit="ps")
    level = resolve(dut.nmi_o)
    assert level == 0, f"nmi_o {level} just after rst_sys_ni fell"
    await at_time(rise_ps, "rst_sys_ni rise")
    dut.rst_sys_ni.value = 1
    bench.scu.regs.reset_system()


async def wait_edge(bench, cycle):
    while bench.cycle < cycle:
        await RisingEdge(bench.dut.clk_sys_i)


def edge_failures(watch, first, last, expected_nmi, entry, exit_edge, has_enc1):
    """nmi_o and the encoder ready outputs at every edge from first to last."""
    wrong = []
    for cycle, level in watch.levels:
        if first <= cycle <= last and level != expected_nmi(cycle):
            wrong.append(f"edge {cycle}: nmi_o {level}, expected {expected_nmi(cycle)}")
    idle = (1, int(has_enc1))
    for cycle, ready in watch.ready:
        expected = (0, 0) if entry <= cycle <= exit_edge else idle
        if first <= cycle <= last and ready != expected:
            wrong.append(f"edge {cycle}: encoder ready {ready}, expected {expected}")
    checked = sum(1 for cycle, _level in watch.levels if first <= cycle <= last)
    assert checked > last - first, f"watch saw {checked} edges from {first} to {last}"
    return wrong


async def check_entry(bench, entry_time, label):
    """ESC_TIMER against the entry edge the stimulus was planned for."""
    entry = bench.scu.ref_edges.index_at(entry_time)
    result = await read_bridged(bench, "ESC_TIMER")
    timer = rm.escalation_timer(entry, result.perform_edge, 0)
    assert not result.error and result.data == timer, \
        f"{label}: ESC_TIMER {result.data}, model {timer} for an entry at clk_ref edge {entry}"


async def stage_rise_in_system_reset(dut, case):
    """Stage level crossing while the system domain is held in reset: nmi_o waits for the
    first clk_sys edge after the domain has left reset."""
    bench, plan, base, launch, entry_time = await tripped_bench(dut)
    stage_edge = stage_seen_edge(bench, entry_time)
    time_of = bench.time_of

    # pulse placed around the edge that brings the stage level across
    if case == "long":
        fall = time_of(stage_edge - LONG_PULSE_LEAD) + 1000
        rise = time_of(stage_edge + LONG_PULSE_TAIL) + 1500
    elif case == "between_edges":
        fall = time_of(stage_edge - 2) + 1000
        rise = fall + 1000
    else:
        fall = time_of(stage_edge - 3) + 1500
        rise = time_of(stage_edge - 2) + 1500
    entry, exit_edge = reset_window(bench, fall, rise)
    nmi_edge = exit_edge + 1
    alone = bench.cycle_of(nmi_rise(entry_time, None, bench.sys_edge_after))
    assert time_of(launch + 2) < fall < time_of(stage_edge) and stage_edge < exit_edge, \
        "stage level planned to cross outside the system reset"
    assert (rise > time_of(stage_edge)) == (case == "long"), \
        "stage level planned to cross on the wrong side of the rise"
    dut._log.info("%s: stage level at edge %d, reset from edge %d to %d, NMI from edge %d "
                  "(edge %d without the reset)", case, stage_edge, entry, exit_edge, nmi_edge,
                  alone)

    watch = NmiWatch(bench)
    await bench.play(plan, base)
    await pulse_system_reset(bench, fall, rise, nmi_before=0)
    await wait_edge(bench, nmi_edge + 8)

    # NMI register and its clear
    value = await bench.scu.read("NMI")
    assert value == 1, f"{case}: NMI reads {value} after the reset"
    result = await bench.scu.write_raw("NMI", 1)
    clear_edge = bench.cycle_of(result.access_time)
    await ClockCycles(dut.clk_sys_i, CLEAR_WATCH_EDGES)
    watch.stop()

    def expected(cycle):
        return int(nmi_edge <= cycle < clear_edge)

    wrong = edge_failures(watch, base, bench.cycle - 1, expected, entry, exit_edge,
                          bench.options.has_enc1)
    assert not wrong, f"{case}: " + "; ".join(wrong[:8])
    value = await bench.scu.read("NMI")
    assert value == 0, f"{case}: NMI reads {value} after the W1C write"
    await check_entry(bench, entry_time, case)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_stage_rise_in_long_system_reset(dut):
    await stage_rise_in_system_reset(dut, "long")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_stage_rise_after_reset_between_edges(dut):
    await stage_rise_in_system_reset(dut, "between_edges")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_stage_rise_after_reset_across_edge(dut):
    await stage_rise_in_system_reset(dut, "across_edge")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_system_reset_after_nmi(dut):
    bench, plan, base, launch, entry_time = await tripped_bench(dut)
    nmi_edge = bench.cycle_of(nmi_rise(entry_time, None, bench.sys_edge_after))
    fall = bench.time_of(nmi_edge + AFTER_NMI_EDGES) + 1000
    rise = bench.time_of(nmi_edge + AFTER_NMI_EDGES + AFTER_NMI_PULSE) + 1500
    entry, exit_edge = reset_window(bench, fall, rise)
    last_high = entry - 2
    dut._log.info("NMI from edge %d, system reset from edge %d to %d", nmi_edge, entry,
                  exit_edge)

    watch = NmiWatch(bench)
    await bench.play(plan, base)
    await pulse_system_reset(bench, fall, rise, nmi_before=1)
    await wait_edge(bench, exit_edge + QUIET_EDGES)
    value = await bench.scu.read("NMI")
    assert value == 0, f"NMI reads {value} after the system reset"
    await check_entry(bench, entry_time, "after NMI")
    state = await bench.scu.escalation_state()
    assert state == rm.STAGE1, f"escalation state {rm.STATE_NAMES.get(state)} after the reset"

    # recovery and a new ARM leave it low
    scu = bench.scu
    await scu.configure({"ENC_CTRL": 0x3 if bench.options.has_enc1 else 0x1})
    await scu.lock_system()
    await scu.wait_crc_good()
    await scu.recover()
    await scu.preset_positions()
    await scu.arm()
    state = await scu.escalation_state()
    assert state == rm.ARMED, f"escalation state {rm.STATE_NAMES.get(state)} after the ARM"

    # the next entry raises it again
    result = await scu.write_raw("SWTRIP", 1)
    trip_edge = bench.cycle_of(result.access_time)
    await wait_edge(bench, trip_edge + REENTRY_LIMIT)
    watch.stop()

    def expected(cycle):
        return int(nmi_edge <= cycle <= last_high)

    wrong = edge_failures(watch, base, trip_edge, expected, entry, exit_edge,
                          bench.options.has_enc1)
    rises = [cycle for cycle, level in watch.levels if cycle > trip_edge and level]
    if not rises:
        wrong.append(f"nmi_o low for {REENTRY_LIMIT} edges after the software trip at edge "
                     f"{trip_edge}")
    else:
        falls = [cycle for cycle, level in watch.levels if cycle > rises[0] and not level]
        if falls:
            wrong.append(f"nmi_o fell again at edge {falls[0]} after the new entry")
    assert not wrong, "; ".join(wrong[:8])
    value = await scu.read("NMI")
    assert value == 1, f"NMI reads {value} after the new entry"


async def reference_reset_in_system_reset(dut, case):
    """Reference reset while ARMED, falling while the system domain is held in reset or
    a few edges after it has left reset."""
    bench = await armed_for_slip(dut)
    start_edge = bench.cycle + 10
    fall = bench.time_of(start_edge) + 1000

    # early in a long pulse, or after a short pulse in the last cycle before the exit
    # or clear of it
    if case == "early":
        reference_fall = bench.time_of(start_edge + 2) + 1500
        rise = None
    elif case == "late":
        rise = fall + 1000
        reference_fall = bench.time_of(start_edge + 3) + 1500
    else:
        rise = fall + 1000
        reference_fall = bench.time_of(start_edge + 4 + AFTER_EXIT_EDGES) + 1500
    watch = NmiWatch(bench)

    # the system reset drops the ready level, so ARMED lasts at least two clk_ref
    # cycles after the fall
    assert reference_fall < fall + 2 * REF_PERIOD_PS, "reference reset planned after the entry"
    await at_time(fall, "rst_sys_ni fall")
    dut.rst_sys_ni.value = 0
    if rise is not None:
        await at_time(rise, "rst_sys_ni rise")
        dut.rst_sys_ni.value = 1
    await at_time(reference_fall, "rst_ref_ni fall")
    dut.rst_ref_ni.value = 0
    await ClockCycles(dut.clk_ref_i, RESET_HOLD_EDGES)
    await Timer(SYS_PERIOD_PS, unit="ps")
    dut.rst_ref_ni.value = 1
    if rise is None:
        rise = bench.time_of(bench.cycle + 20) + 1500
        await at_time(rise, "rst_sys_ni rise")
        dut.rst_sys_ni.value = 1
    bench.scu.regs.reset_system()
    entry, exit_edge = reset_window(bench, fall, rise)
    inside = fall < reference_fall < bench.time_of(exit_edge)
    assert inside == (case != "after"), "reference reset planned on the wrong side of the exit"
    nmi_edge = None if inside else bench.cycle_of(bench.sys_edge_after(reference_fall))
    dut._log.info("%s: system reset from edge %d to %d, reference reset at %d ps, NMI from "
                  "edge %s", case, entry, exit_edge, reference_fall, nmi_edge)

    await wait_edge(bench, exit_edge + QUIET_EDGES)
    watch.stop()

    def expected(cycle):
        return int(nmi_edge is not None and cycle >= nmi_edge)

    wrong = edge_failures(watch, start_edge, bench.cycle - 1, expected, entry, exit_edge,
                          bench.options.has_enc1)
    assert not wrong, f"{case}: " + "; ".join(wrong[:8])

    await bench.scu.wait_reference_out_of_reset()
    value = await bench.scu.read("NMI")
    assert value == int(not inside), f"{case}: NMI reads {value}"
    await expect_state(bench, rm.SAFE, f"{case}: after the resets")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_early_in_system_reset(dut):
    await reference_reset_in_system_reset(dut, "early")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_late_in_system_reset(dut):
    await reference_reset_in_system_reset(dut, "late")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nmi_reference_reset_after_system_reset(dut):
    await reference_reset_in_system_reset(dut, "after")


# -----------------------------------------------------------------------------
# PRDATA outside the completing cycle of a read
# -----------------------------------------------------------------------------

IDLE_CYCLES = 12
ACCESS_LIMIT = 600
REFERENCE_BASE = 0x800
OVERSPEED_WORD = 0x1234_5678
ESC_DELAY_WORD = 0x4321

# Unmapped offsets: a hole in the system map, a misaligned ID, the top of the
# system bank and a hole in the reference map
UNMAPPED = (0x06C, 0x001, 0x7FC, 0x838)


@dataclass
class Transfer:
    addr: int
    write: bool
    data: int                 # write data, or the expected read value (None for a live one)
    error: bool
    name: str
    strobe: int = 0xF
    access_cycles: int = 0

    @property
    def label(self):
        kind = "write" if self.write else "read"
        return f"{kind} {self.name} (0x{self.addr:03x})"


@dataclass
class BusCycle:
    cycle: int
    phase: str                # idle, setup or access
    transfer: Transfer        # None while idle
    addr: int
    write: int
    prdata: int
    pready: int
    pslverr: int

    @property
    def label(self):
        if self.transfer is None:
            kind = "write" if self.write else "read"
            return f"idle at 0x{self.addr:03x} ({kind})"
        return f"{self.transfer.label} {self.phase}"


class PhaseBus:
    """APB pins driven one clk_sys cycle at a time, every cycle sampled at the falling edge."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.regs = bench.scu.regs
        self.phase = "idle"
        self.transfer = None
        self.cycles = []
        self.transfers = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_sys_i)
            cycle = int(now_ps() - self.bench.edge_zero) // SYS_PERIOD_PS
            self.cycles.append(BusCycle(cycle, self.phase, self.transfer, resolve(dut.paddr_i),
                                        resolve(dut.pwrite_i), resolve(dut.prdata_o),
                                        resolve(dut.pready_o), resolve(dut.pslverr_o)))

    def stop(self):
        self.task.cancel()

    # Expected outcomes from the register model
    def name_of(self, addr):
        reg = self.regs.by_offset.get(addr)
        return reg.name if reg else "unmapped"

    def read_of(self, name_or_addr):
        addr = self._addr(name_or_addr)
        predicted = self.regs.read(addr)
        return Transfer(addr, False, predicted.data, predicted.error, self.name_of(addr))

    def write_of(self, name_or_addr, value, strobe=0xF):
        addr = self._addr(name_or_addr)
        predicted = self.regs.write(addr, value, strobe)
        return Transfer(addr, True, value, predicted.error, self.name_of(addr), strobe)

    def _addr(self, name_or_addr):
        if isinstance(name_or_addr, str):
            return self.bench.scu.offset(name_or_addr)
        return name_or_addr

    # Stimulus, each step entered right after a clk_sys rising edge
    async def idle(self, name_or_addr, cycles=IDLE_CYCLES, write=False):
        dut = self.dut
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.paddr_i.value = self._addr(name_or_addr)
        dut.pwrite_i.value = int(write)
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        self.phase, self.transfer = "idle", None
        await ClockCycles(dut.clk_sys_i, cycles)

    async def run(self, transfer, hold=False):
        """One transfer. With hold the select stays high after the completing cycle, so
        the next transfer follows at once."""
        dut = self.dut
        dut.paddr_i.value = transfer.addr
        dut.pwrite_i.value = int(transfer.write)
        dut.pwdata_i.value = transfer.data if transfer.write else 0
        dut.pstrb_i.value = transfer.strobe if transfer.write else 0
        dut.pprot_i.value = 0
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        self.phase, self.transfer = "setup", transfer
        await RisingEdge(dut.clk_sys_i)

        dut.penable_i.value = 1
        self.phase = "access"
        for count in range(1, ACCESS_LIMIT + 1):
            await FallingEdge(dut.clk_sys_i)
            ready = resolve(dut.pready_o)
            await RisingEdge(dut.clk_sys_i)
            if ready:
                break
        else:
            raise AssertionError(f"{transfer.label} hung for {ACCESS_LIMIT} cycles")
        transfer.access_cycles = count
        self.transfers.append(transfer)
        if not hold:
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            self.phase, self.transfer = "idle", None
        return transfer

    async def chain(self, transfers):
        for index, transfer in enumerate(transfers):
            await self.run(transfer, hold=index < len(transfers) - 1)

    # Checks
    def judge(self, entry):
        transfer = entry.transfer
        if entry.phase != "access":
            if entry.prdata:
                return f"PRDATA 0x{entry.prdata:08x}, expected 0"
            return None
        problems = []
        completes_read = entry.pready and not entry.pslverr and not transfer.write
        if completes_read:
            if transfer.data is not None and entry.prdata != transfer.data:
                problems.append(f"PRDATA 0x{entry.prdata:08x}, expected 0x{transfer.data:08x}")
        elif entry.prdata:
            problems.append(f"PRDATA 0x{entry.prdata:08x}, expected 0")
        if entry.pready and entry.pslverr != transfer.error:
            problems.append(f"PSLVERR {entry.pslverr}, expected {int(transfer.error)}")
        return "; ".join(problems) or None

    def check(self, label):
        """Judge every sampled cycle and fail with the wrong ones in runs of cycles."""
        self.stop()
        wrong = []
        for entry in self.cycles:
            problem = self.judge(entry)
            if problem:
                wrong.append((entry, problem))

        # wait states as the datasheet gives them
        for transfer in self.transfers:
            bridged = transfer.addr >= REFERENCE_BASE
            if not bridged and transfer.access_cycles != 1:
                wrong.append((None, f"{transfer.label} took {transfer.access_cycles} access "
                                    f"cycles, expected 1"))
            if bridged and not transfer.error and transfer.access_cycles < 2:
                wrong.append((None, f"{transfer.label} completed without a wait state"))

        # runs of consecutive cycles with the same fault
        runs = []
        for entry, problem in wrong:
            where = entry.label if entry else "transfer"
            cycle = entry.cycle if entry else None
            last = runs[-1] if runs else None
            if last and cycle is not None and last[:2] == [where, problem] \
                    and last[3] == cycle - 1:
                last[3] = cycle
            else:
                runs.append([where, problem, cycle, cycle])
        lines = []
        for where, problem, first, final in runs:
            if first is None:
                lines.append(f"{where}: {problem}")
            elif first == final:
                lines.append(f"cycle {first}, {where}: {problem}")
            else:
                lines.append(f"cycles {first} to {final}, {where}: {problem}")
        for line in lines:
            self.dut._log.error("%s: %s", label, line)
        checked = len(self.cycles)
        self.dut._log.info("%s: %d clk_sys cycles and %d transfers checked, %d wrong", label,
                           checked, len(self.transfers), len(wrong))
        assert checked, f"{label}: no cycle was sampled"
        assert not wrong, f"{label}: {len(wrong)} wrong cycles; " + "; ".join(lines[:8])


async def phase_start(dut):
    bench = await start(dut)
    return PhaseBus(bench)


async def unlock(bus):
    await bus.run(bus.write_of("KEY", REG["UNLOCK_KEY"]))


async def write_words(bus):
    """Configuration words with values no reset leaves behind, one per bank."""
    await unlock(bus)
    await bus.run(bus.write_of("OVERSPEED", OVERSPEED_WORD))
    await unlock(bus)
    await bus.run(bus.write_of("ESC_DELAY", ESC_DELAY_WORD))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_prdata_zero_while_idle(dut):
    bus = await phase_start(dut)
    await bus.idle("ID")
    await write_words(bus)
    for name in ("ID", "STATUS", "ENC0_GAIN", "OVERSPEED", "HWCFG", "REF_ID", "ESC_DELAY",
                 "ID"):
        await bus.idle(name)
    await bus.idle("ID", write=True)
    await bus.idle("STATUS", write=True)
    bus.check("idle")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_prdata_in_system_reads(dut):
    bus = await phase_start(dut)
    await write_words(bus)
    await unlock(bus)
    for name in ("ID", "HWCFG", "STATUS", "ENC0_GAIN", "OVERSPEED", "KEY", "SPEED_K", "ID"):
        await bus.idle(name, 2)
        await bus.run(bus.read_of(name))
    bus.check("system reads")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_prdata_zero_in_writes_and_refused_reads(dut):
    bus = await phase_start(dut)
    await write_words(bus)
    await unlock(bus)
    await bus.run(bus.write_of("SPEED_K", 7))
    await bus.run(bus.write_of("ID", 0))
    await bus.run(bus.write_of("ERR", 0))
    await unlock(bus)
    await bus.run(bus.write_of("ZONE_HALF", 0x55, strobe=0x3))
    await unlock(bus)
    await bus.run(bus.write_of("WDG_CLOSE", 0x40))
    await bus.run(bus.write_of("REF_ID", 0))
    for addr in UNMAPPED:
        await bus.run(bus.read_of(addr))
        await bus.idle("ID", 2)
    bus.check("writes and refused reads")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_prdata_in_bridged_reads(dut):
    bus = await phase_start(dut)
    await write_words(bus)
    for name in ("REF_ID", "ESC_DELAY", "WDG_CLOSE", "REF_LOCK", "KICK", "REF_ID"):
        await bus.run(bus.read_of(name))
        await bus.idle("ID", 2)
    bus.check("bridged reads")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_prdata_back_to_back(dut):
    bus = await phase_start(dut)
    await write_words(bus)
    await bus.idle("ID", 2)

    # PSEL stays high from each completing cycle into the next setup phase
    await bus.chain([
        bus.read_of("ID"),
        bus.read_of("HWCFG"),
        bus.write_of("KEY", REG["UNLOCK_KEY"]),
        bus.write_of("OVERSPEED", OVERSPEED_WORD ^ 0xFFFF),
        bus.read_of("OVERSPEED"),
        bus.read_of("REF_ID"),
        bus.read_of("ID"),
        bus.read_of(UNMAPPED[0]),
        bus.read_of("ESC_DELAY"),
        bus.read_of("ENC0_GAIN"),
        bus.write_of("ID", 0),
        bus.read_of("ID"),
    ])
    await bus.idle("ID", 2)
    bus.check("back to back")
