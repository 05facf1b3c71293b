# =============================================================================
# tb_compare.py : unit tests of the lockstep compare unit
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

PERIOD_PS = 3000
SEED = 0x1C0DE

# -----------------------------------------------------------------------------
# Compared groups as the datasheet numbers them
# -----------------------------------------------------------------------------

GROUPS = ("fetch", "data", "retire", "aux")
GROUP_CODE = {name: code for code, name in enumerate(GROUPS)}
PAYLOAD_BITS = {"fetch": 32, "data": 69, "retire": 73}
PORTS = {"fetch": "fetch_i", "data": "data_i", "retire": "retire_i", "aux": "aux_out_i"}

# Self-test states
IDLE, RUNNING, PASS, FAIL = range(4)


def compared_bits(group, aux_width):
    """Bits of one comparator: the payload, and the valid bit above it."""
    if group == "aux":
        return aux_width
    return PAYLOAD_BITS[group] + 1


def selftest_cycles(aux_width):
    return 2 * (33 + 70 + 74 + aux_width)


def value_of(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Side:
    """Outputs of one core in one cycle, valid bit above the payload."""

    def __init__(self, fetch=0, data=0, retire=0, aux=0):
        self.words = {"fetch": fetch, "data": data, "retire": retire, "aux": aux}

    def copy(self):
        return Side(**self.words)

    def valid(self, group):
        return bool(self.words[group] >> PAYLOAD_BITS[group] & 1)


class Cycle:
    def __init__(self, lead, trail, enable=1, flag=0, ready=0, start=0):
        self.lead = lead
        self.trail = trail
        self.enable = enable
        self.flag = flag
        self.ready = ready
        self.start = start


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.aux_width = len(dut.lead_aux_out_i.value)
        self.rng = random.Random(SEED)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_PS, unit="ps").start())
        await self.reset()

    async def reset(self):
        self.drive(Cycle(Side(), Side(), enable=0))
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, 3)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def drive(self, cycle):
        dut = self.dut
        dut.enable_i.value = cycle.enable
        dut.flag_i.value = cycle.flag
        dut.selftest_start_i.value = cycle.start
        dut.trail_data_ready_i.value = cycle.ready
        for group in GROUPS:
            getattr(dut, "lead_" + PORTS[group]).value = cycle.lead.words[group]
            getattr(dut, "trail_" + PORTS[group]).value = cycle.trail.words[group]

    def sample(self):
        dut = self.dut
        return {
            "mismatch": value_of(dut.mismatch_o),
            "group": value_of(dut.mismatch_group_o),
            "data_equal": value_of(dut.data_equal_o),
            "retire_equal": value_of(dut.retire_equal_o),
            "retire": value_of(dut.retire_o),
            "state": value_of(dut.selftest_state_o),
            "fatal_compare": value_of(dut.fatal_compare_o),
            "fatal_selftest": value_of(dut.fatal_selftest_o),
        }

    async def run(self, cycles):
        """Drive one cycle per entry and return what each cycle shows."""
        shown = []
        for cycle in cycles:
            await FallingEdge(self.dut.clk_i)
            self.drive(cycle)
            await ReadOnly()
            shown.append(self.sample())
        # Leave the read-only phase so the caller may write at once
        await RisingEdge(self.dut.clk_i)
        return shown

    # Traffic ----------------------------------------------------------------

    def random_word(self, group, valid):
        if group == "aux":
            return self.rng.getrandbits(self.aux_width)
        payload = self.rng.getrandbits(PAYLOAD_BITS[group])
        return payload | (int(valid) << PAYLOAD_BITS[group])

    def healthy(self, enable=1, flag=0, start=0):
        """Equal outputs, with idle payloads that differ between the cores."""
        lead = Side()
        trail = Side()
        for group in GROUPS:
            if group == "aux":
                lead.words[group] = trail.words[group] = self.random_word(group, 0)
                continue
            valid = self.rng.random() < 0.5
            word = self.random_word(group, valid)
            lead.words[group] = word
            trail.words[group] = word if valid else self.random_word(group, False)
        return Cycle(lead, trail, enable=enable, flag=flag, ready=self.rng.getrandbits(1),
                     start=start)

    def diff_bit(self, group, side, bit):
        """One bit of a comparator's difference vector, for forcing."""
        comparator = getattr(self.dut, f"u_{group}_{side}")
        return comparator._id(f"diff[{bit}:{bit}]", extended=False)


def differing(cycle, group, bit):
    """The cycle with one compared bit of the trail's group flipped."""
    trail = cycle.trail.copy()
    trail.words[group] ^= 1 << bit
    return Cycle(cycle.lead, trail, cycle.enable, cycle.flag, cycle.ready, cycle.start)


def with_valid(bench, cycle, group):
    """The cycle with the group valid and equal in both cores."""
    word = bench.random_word(group, True)
    lead = cycle.lead.copy()
    trail = cycle.trail.copy()
    lead.words[group] = trail.words[group] = word
    return Cycle(lead, trail, cycle.enable, cycle.flag, cycle.ready, cycle.start)


def no_alarm(shown, what):
    for index, values in enumerate(shown):
        assert values["mismatch"] == 0, f"{what}: mismatch in cycle {index}"
        assert values["fatal_compare"] == 0, f"{what}: fatal COMPARE in cycle {index}"
        assert values["fatal_selftest"] == 0, f"{what}: fatal SELFTEST in cycle {index}"


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------

async def walk(bench, limit, pause=0.0):
    """Start the self-test and run until it ends or limit cycles pass."""
    cycles = [bench.healthy(start=1)]
    shown = await bench.run(cycles)
    trace = []
    for _ in range(limit):
        enable = int(bench.rng.random() >= pause)
        cycle = bench.healthy(enable=enable)
        values = (await bench.run([cycle]))[0]
        trace.append((cycle, values))
        if values["state"] in (PASS, FAIL):
            break
    return shown + [values for _, values in trace], trace


@cocotb.test()
async def test_selftest_passes(dut):
    """Healthy comparators: PASS after 2 x (33 + 70 + 74 + AUX_OUT_W) RUN cycles, no flag."""
    bench = Bench(dut)
    await bench.start()
    expected = selftest_cycles(bench.aux_width)

    for pause in (0.0, 0.3):
        await bench.reset()
        idle = await bench.run([bench.healthy() for _ in range(4)])
        assert all(values["state"] == IDLE for values in idle), "state after reset is not IDLE"

        shown, trace = await walk(bench, 3 * expected, pause)
        no_alarm(shown, f"self-test with pause {pause}")
        assert trace[-1][1]["state"] == PASS, f"self-test ended in state {trace[-1][1]['state']}"
        tested = sum(1 for cycle, values in trace if cycle.enable and values["state"] == RUNNING)
        dut._log.info(f"pause {pause}: PASS after {tested} RUN cycles, expected {expected}")
        assert tested == expected, f"self-test took {tested} RUN cycles, expected {expected}"

        after = await bench.run([bench.healthy() for _ in range(8)])
        assert all(values["state"] == PASS for values in after), "PASS not held"


@cocotb.test()
async def test_selftest_start_while_running_ignored(dut):
    """A second START during the walk neither restarts nor lengthens it."""
    bench = Bench(dut)
    await bench.start()
    expected = selftest_cycles(bench.aux_width)

    await bench.run([bench.healthy(start=1)])
    cycles = [bench.healthy(start=int(index in (10, 11, 200))) for index in range(expected + 4)]
    shown = await bench.run(cycles)
    no_alarm(shown, "restart attempt")
    states = [values["state"] for values in shown]
    assert states[expected - 1] == RUNNING, "walk ended early"
    assert states[expected] == PASS, f"walk not done after {expected} cycles: {states[expected]}"


@cocotb.test()
async def test_selftest_pauses_outside_run(dut):
    """Without enable the walk holds its place and raises nothing."""
    bench = Bench(dut)
    await bench.start()
    expected = selftest_cycles(bench.aux_width)

    await bench.run([bench.healthy(start=1)])
    first = await bench.run([bench.healthy() for _ in range(20)])
    paused = await bench.run([bench.healthy(enable=0) for _ in range(500)])
    rest = await bench.run([bench.healthy() for _ in range(expected - 20 + 1)])
    no_alarm(first + paused + rest, "paused walk")
    assert all(values["state"] == RUNNING for values in paused), "walk left RUNNING while paused"
    assert rest[-2]["state"] == RUNNING and rest[-1]["state"] == PASS, "pause changed the length"


def stuck_cases(bench):
    """Comparator bits to hold at equal: valid, lowest and highest payload, one at random."""
    cases = []
    for group in GROUPS:
        width = compared_bits(group, bench.aux_width)
        for side in ("a", "b"):
            bits = {0, width - 1, bench.rng.randrange(width)}
            if group != "aux":
                bits.add(width - 2)
            cases += [(group, side, bit) for bit in sorted(bits)]
    return cases


@cocotb.test()
async def test_selftest_fails_on_stuck_bit(dut):
    """A diff bit forced to 0 is fatal SELFTEST, ends in FAIL and raises no flag."""
    bench = Bench(dut)
    await bench.start()
    expected = selftest_cycles(bench.aux_width)

    for group, side, bit in stuck_cases(bench):
        await bench.reset()
        handle = bench.diff_bit(group, side, bit)
        handle.value = Force(0)
        try:
            shown, trace = await walk(bench, 3 * expected)
        finally:
            handle.value = Release()

        what = f"u_{group}_{side}.diff[{bit}] stuck at 0"
        fatal = [index for index, values in enumerate(shown) if values["fatal_selftest"]]
        assert len(fatal) == 1, f"{what}: fatal SELFTEST pulses {fatal}"
        assert shown[fatal[0]]["state"] == FAIL, f"{what}: state {shown[fatal[0]]['state']}"
        assert all(values["mismatch"] == 0 for values in shown), f"{what}: forced bit flagged"
        assert all(values["state"] != PASS for values in shown), f"{what}: self-test passed"
        tested = sum(1 for cycle, values in trace if cycle.enable and values["state"] == RUNNING)
        assert tested <= expected, f"{what}: found after {tested} RUN cycles"
        after = await bench.run([bench.healthy() for _ in range(4)])
        assert all(values["state"] == FAIL for values in after), f"{what}: FAIL not held"


@cocotb.test()
async def test_real_difference_during_selftest(dut):
    """A real difference during the walk is flagged by the comparator not under test."""
    bench = Bench(dut)
    await bench.start()
    expected = selftest_cycles(bench.aux_width)

    await bench.run([bench.healthy(start=1)])
    checked = 0
    for index in range(0, expected, 23):
        group = GROUPS[(index // 23) % len(GROUPS)]
        cycle = bench.healthy()
        if group != "aux":
            cycle = with_valid(bench, cycle, group)
        width = compared_bits(group, bench.aux_width)
        bit = bench.rng.randrange(width)
        shown = await bench.run([differing(cycle, group, bit), bench.healthy()])
        what = f"walk cycle {index}, {group} bit {bit}"
        assert shown[0]["state"] == RUNNING, f"{what}: walk not running"
        assert shown[1]["mismatch"] == 1, f"{what}: difference not flagged"
        assert shown[1]["group"] == 1 << GROUP_CODE[group], \
            f"{what}: group mask {shown[1]['group']:04b}"
        assert shown[1]["fatal_compare"] == 0, f"{what}: fatal COMPARE"
        assert shown[1]["fatal_selftest"] == 0, f"{what}: fatal SELFTEST"
        await bench.run([bench.healthy() for _ in range(21)])
        checked += 1
    dut._log.info(f"{checked} real differences flagged during the walk")


# -----------------------------------------------------------------------------
# Agreement check
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_agreement_check(dut):
    """Comparators of a group that disagree outside the self-test are fatal COMPARE."""
    bench = Bench(dut)
    await bench.start()

    # Healthy traffic never trips it
    shown = await bench.run([bench.healthy(enable=bench.rng.getrandbits(1)) for _ in range(400)])
    no_alarm(shown, "healthy traffic")

    for group in GROUPS:
        width = compared_bits(group, bench.aux_width)
        for side in ("a", "b"):
            bit = bench.rng.randrange(width - (0 if group == "aux" else 1))
            what = f"u_{group}_{side}.diff[{bit}]"

            # Stuck at equal, real difference: the other comparator still flags it
            await bench.reset()
            handle = bench.diff_bit(group, side, bit)
            cycle = bench.healthy()
            if group != "aux":
                cycle = with_valid(bench, cycle, group)
            handle.value = Force(0)
            try:
                shown = await bench.run([differing(cycle, group, bit), bench.healthy()])
            finally:
                handle.value = Release()
            assert shown[1]["fatal_compare"] == 1, f"{what} stuck at 0: no fatal COMPARE"
            assert shown[1]["mismatch"] == 1, f"{what} stuck at 0: difference not flagged"

            # Stuck at different, equal outputs, in and outside RUN
            for enable in (1, 0):
                await bench.reset()
                cycle = bench.healthy(enable=enable)
                if group != "aux":
                    cycle = with_valid(bench, cycle, group)
                handle.value = Force(1)
                try:
                    shown = await bench.run([cycle, bench.healthy(enable=enable)])
                finally:
                    handle.value = Release()
                assert shown[1]["fatal_compare"] == 1, \
                    f"{what} stuck at 1, enable {enable}: no fatal COMPARE"


# -----------------------------------------------------------------------------
# Detection
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_detection_timing(dut):
    """A difference compared in cycle c shows in cycle c + 1 with its group, only in RUN."""
    bench = Bench(dut)
    await bench.start()

    cycles = []
    expected = []
    for index in range(600):
        cycle = bench.healthy(enable=int(bench.rng.random() < 0.8))
        groups = 0
        if bench.rng.random() < 0.3:
            for group in bench.rng.sample(GROUPS, bench.rng.choice((1, 1, 1, 2))):
                width = compared_bits(group, bench.aux_width)
                bit = bench.rng.randrange(width)
                is_valid_bit = group != "aux" and bit == width - 1
                payload_counts = group == "aux" or cycle.lead.valid(group) or is_valid_bit
                if group != "aux" and not is_valid_bit and bench.rng.random() < 0.7:
                    cycle = with_valid(bench, cycle, group)
                    payload_counts = True
                cycle = differing(cycle, group, bit)
                if payload_counts:
                    groups |= 1 << GROUP_CODE[group]
        cycles.append(cycle)
        expected.append(groups if cycle.enable else 0)

    shown = await bench.run(cycles + [bench.healthy()])
    for index, groups in enumerate(expected):
        values = shown[index + 1]
        assert values["group"] == groups, \
            f"cycle {index + 1}: group mask {values['group']:04b}, expected {groups:04b}"
        assert values["mismatch"] == int(groups != 0), f"cycle {index + 1}: mismatch"
        assert values["fatal_compare"] == 0, f"cycle {index + 1}: fatal COMPARE"


# -----------------------------------------------------------------------------
# Equal results
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_equal_gated_by_flag(dut):
    """Equal data requests and retire beats show in c + 1 unless the flag is up in c + 1."""
    bench = Bench(dut)
    await bench.start()

    cycles = []
    for _ in range(800):
        cycle = bench.healthy(enable=int(bench.rng.random() < 0.85),
                              flag=int(bench.rng.random() < 0.2))
        if bench.rng.random() < 0.15:
            group = bench.rng.choice(("data", "retire"))
            bit = bench.rng.randrange(compared_bits(group, bench.aux_width))
            cycle = differing(cycle, group, bit)
        cycles.append(cycle)

    shown = await bench.run(cycles + [bench.healthy()])
    beats = 0
    requests = 0
    for index, cycle in enumerate(cycles):
        after = cycles[index + 1] if index + 1 < len(cycles) else None
        flag_next = after.flag if after else 0
        values = shown[index + 1]

        data_same = cycle.lead.words["data"] == cycle.trail.words["data"]
        data_expected = (cycle.enable and cycle.trail.valid("data") and cycle.ready and data_same
                         and not flag_next)
        assert values["data_equal"] == int(bool(data_expected)), \
            f"cycle {index + 1}: data_equal {values['data_equal']}, expected {int(data_expected)}"

        retire_same = cycle.lead.words["retire"] == cycle.trail.words["retire"]
        retire_expected = (cycle.enable and cycle.trail.valid("retire") and retire_same
                           and not flag_next)
        assert values["retire_equal"] == int(bool(retire_expected)), \
            f"cycle {index + 1}: retire_equal {values['retire_equal']}, " \
            f"expected {int(retire_expected)}"
        if retire_expected:
            assert values["retire"] == cycle.trail.words["retire"], \
                f"cycle {index + 1}: retire beat {values['retire']:#x}, " \
                f"expected {cycle.trail.words['retire']:#x}"
        requests += int(bool(data_expected))
        beats += int(bool(retire_expected))

    dut._log.info(f"{requests} data requests and {beats} retire beats compared equal")
    assert requests > 20 and beats > 50, "too few equal results to check the gating"
