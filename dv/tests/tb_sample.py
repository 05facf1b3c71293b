# =============================================================================
# tb_sample.py : top-level tests of the sample path
# =============================================================================

import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import Event, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import encoder_stim as stim  # noqa: E402
from model.scu import sample_model as sm  # noqa: E402
from model.scu.atan2_model import corner_pairs, random_pairs  # noqa: E402
from safety_apb import resolve  # noqa: E402
from scu_seq import QUIET_REFERENCE, Scu  # noqa: E402
from tb_env import REG  # noqa: E402

LATENCY_LIMIT = 48
DRAIN_CYCLES = 64
COMMAND_SETTLE_CYCLES = 8
READY_CHECK = 64
MOTION_REGISTERS = ("POS_A", "POS_B", "SPEED_A", "SPEED_B", "ANGLE_A", "ANGLE_B", "XC_DIFF",
                    "ALIGN_ADJ")
ENC_FIELDS = ("SIN_OFS", "COS_OFS", "GAIN", "AMP_MIN", "AMP_MAX", "INV_LIMIT", "STALE_LIMIT")
MOTION_FIELDS = ("SPEED_K", "OVERSPEED", "STANDSTILL", "RATIO", "XC_OFFSET", "XC_TOL",
                 "XC_DEBOUNCE", "ZONE_HALF")
RUNTIME_CAUSE = REG["CAUSE_RUNTIME"]
CRC_CAUSE = REG["CAUSE_CRC"]
SPEED_ONE = 1 << sm.SPEED_FRACTION


def signed32(value):
    return sm.sign_extend(value, 32)


def cause_names(bits):
    names = [name for bit, name in sm.CAUSE_NAMES.items() if bits & bit]
    return ", ".join(names) or "none"


# -----------------------------------------------------------------------------
# Encoder port driver
# -----------------------------------------------------------------------------

class EncoderPort:
    """Presents queued samples with idle gaps and records each handshake edge."""

    def __init__(self, dut, index, width):
        self.valid = getattr(dut, f"enc{index}_valid_i")
        self.sin_pin = getattr(dut, f"enc{index}_sin_i")
        self.cos_pin = getattr(dut, f"enc{index}_cos_i")
        self.ready_pin = getattr(dut, f"enc{index}_ready_o")
        self.mask = (1 << width) - 1
        self.sin = []
        self.cos = []
        self.gaps = []
        self.count = 0
        self.position = 0
        self.idle = 0
        self.accepted = []
        self.presenting = False
        self.valid_level = 0
        self.sin_level = None
        self.cos_level = None
        self.ready = False
        self.done = Event()
        self.done.set()

    def load(self, sin, cos, gaps=None):
        self.sin = [int(value) & self.mask for value in sin]
        self.cos = [int(value) & self.mask for value in cos]
        self.count = len(self.sin)
        self.gaps = [0] * self.count if gaps is None else [int(gap) for gap in gaps]
        self.position = 0
        self.idle = self.gaps[0] if self.count else 0
        self.accepted = []
        self.presenting = False
        self.done.clear()
        if not self.count:
            self.done.set()

    def _drive_valid(self, level):
        if level != self.valid_level:
            self.valid.value = level
            self.valid_level = level

    def edge(self, cycle):
        """Handshake at this edge, then drive the next cycle."""
        if self.presenting and self.ready:
            self.accepted.append(cycle)
            self.position += 1
            self.presenting = False
            if self.position < self.count:
                self.idle = self.gaps[self.position]

        if self.position < self.count:
            if self.idle:
                self.idle -= 1
                self._drive_valid(0)
            elif not self.presenting:
                sin = self.sin[self.position]
                cos = self.cos[self.position]
                if sin != self.sin_level:
                    self.sin_pin.value = sin
                    self.sin_level = sin
                if cos != self.cos_level:
                    self.cos_pin.value = cos
                    self.cos_level = cos
                self._drive_valid(1)
                self.presenting = True
        else:
            self._drive_valid(0)
            if not self.done.is_set():
                self.done.set()

    def stop(self):
        """End the stream after the sample on the port, if any."""
        self.count = self.position + int(self.presenting)

    def sample_ready(self):
        self.ready = bool(resolve(self.ready_pin))


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

class SampleBench:
    """Session with encoder drivers, a cycle count, pin watch and the model."""

    def __init__(self, dut):
        self.dut = dut
        self.scu = Scu(dut)
        self.options = self.scu.options
        self.width = self.options.sample_w
        self.has_enc1 = bool(self.options.has_enc1)
        self.has_channel_b = self.options.has_channel_b
        self.model = sm.SamplePathModel(self.width, bool(self.options.has_diverse),
                                        self.has_enc1)
        self.ports = [EncoderPort(dut, 0, self.width), EncoderPort(dut, 1, self.width)]
        self.encoder_configs = [sm.EncoderConfig(), sm.EncoderConfig()]
        self.motion_config = sm.MotionConfig()
        self.cycle = 0
        self.actions = []
        self.watching = False
        self.low_edge = None
        self.ready_log = None
        self.fast = False
        self.ready_drops = 0
        self.background = {}
        self.task = None

    async def start(self):
        await self.scu.power_on()
        self.task = cocotb.start_soon(self._clock())
        await self.scu.sys_cycles(2)

    async def _clock(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_sys_i)
            self.cycle += 1
            for port in self.ports:
                port.edge(self.cycle)
            while self.actions:
                action, done = self.actions.pop(0)
                action()
                done.append(self.cycle)

            # Long streams skip the read-only phase on most cycles to run faster. Ready
            # is then taken as high and checked every READY_CHECK cycles.
            if self.fast and not self.watching and self.ready_log is None \
                    and self.cycle % READY_CHECK:
                continue
            await ReadOnly()
            for port in self.ports:
                port.sample_ready()
            if self.fast:
                for port in self.ports:
                    if port.count and not port.ready:
                        self.ready_drops += 1
            if self.ready_log is not None:
                self.ready_log.append((self.cycle, self.ports[0].ready, self.ports[1].ready))
            if self.watching and resolve(dut.brake_en_o) == 0 and resolve(dut.chain_en_o) == 0:
                self.low_edge = self.cycle
                self.watching = False

    # -------------------------------------------------------------------------
    # Edge-aligned actions
    # -------------------------------------------------------------------------

    async def at_edge(self, action):
        """Run an action right after the next clk_sys edge and return that edge."""
        done = []
        self.actions.append((action, done))
        while not done:
            await RisingEdge(self.dut.clk_sys_i)
        return done[0]

    async def set_door(self, is_open):
        def drive():
            self.dut.door_open_i.value = int(is_open)
        edge = await self.at_edge(drive)
        self.model.set_door(is_open, self.cycle)
        return edge

    async def set_reset(self, level, reference=False):
        pin = self.dut.rst_ref_ni if reference else self.dut.rst_sys_ni

        def drive():
            pin.value = level
        return await self.at_edge(drive)

    async def deposit(self, handle, value):
        def drive():
            handle.value = value
        return await self.at_edge(drive)

    def watch_pins(self):
        assert resolve(self.dut.brake_en_o) == 3 and resolve(self.dut.chain_en_o) == 3, \
            "pins must be energized before a trip is measured"
        self.low_edge = None
        self.watching = True

    async def wait_pins_low(self, cycles=200):
        for _ in range(cycles):
            if not self.watching:
                return self.low_edge
            await RisingEdge(self.dut.clk_sys_i)
        raise AssertionError(f"pins still energized {cycles} cycles later")

    # -------------------------------------------------------------------------
    # Streams
    # -------------------------------------------------------------------------

    async def play(self, streams, gaps=None, fast=False):
        """Present sample streams, wait until the pipeline is empty, update the model.

        streams maps an encoder index to (sin, cos), gaps to idle cycles per sample.
        """
        gaps = gaps or {}
        self.fast = fast
        for index, (sin, cos) in streams.items():
            self.ports[index].load(sin, cos, gaps.get(index))
        for index in streams:
            await self.ports[index].done.wait()
        self.fast = False
        assert not self.ready_drops, f"encoder ready low in {self.ready_drops} checks"
        await self.scu.sys_cycles(DRAIN_CYCLES)

        accepted = {}
        for index, (sin, cos) in streams.items():
            cycles = self.ports[index].accepted
            assert len(cycles) == len(sin), f"encoder {index}: {len(cycles)} of {len(sin)} accepted"
            accepted[index] = (np.asarray(cycles, dtype=np.int64), sin, cos)
        self.model.stream(accepted)
        self.model.advance(self.cycle)
        return {index: value[0] for index, value in accepted.items()}

    def start_stream(self, streams):
        """Present streams in the background, for a later stop_stream."""
        self.background = {}
        for index, (sin, cos) in streams.items():
            self.ports[index].load(sin, cos)
            self.background[index] = (sin, cos)

    async def stop_stream(self):
        """Stop the background streams and pass what was accepted to the model."""
        accepted = {}
        for index in self.background:
            self.ports[index].stop()
        for index, (sin, cos) in self.background.items():
            await self.ports[index].done.wait()
            cycles = np.asarray(self.ports[index].accepted, dtype=np.int64)
            accepted[index] = (cycles, sin[:len(cycles)], cos[:len(cycles)])
        self.model.stream(accepted)
        return max(int(cycles[-1]) for cycles, _sin, _cos in accepted.values())

    async def idle(self, cycles):
        await self.scu.sys_cycles(cycles)
        self.model.advance(self.cycle)

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------

    def system_words(self, encoders=None, motion=None):
        encoders = encoders or self.encoder_configs
        motion = motion or self.motion_config
        words = {}
        for index, config in enumerate(encoders):
            for field, value in zip(ENC_FIELDS, config.words()):
                words[f"ENC{index}_{field}"] = value
        for field, value in zip(MOTION_FIELDS, motion.words()):
            words[field] = value
        return words

    async def configure(self, encoders, motion, enable=True):
        """Program both front ends and the motion unit, then enable the encoders."""
        self.encoder_configs = [sm.EncoderConfig(**vars(config)) for config in encoders]
        self.motion_config = sm.MotionConfig(**vars(motion))
        for config in self.encoder_configs:
            config.enable = enable
        await self.scu.configure(self.system_words())
        self.model.configure_motion(self.motion_config)

        mask = 0
        for index, config in enumerate(self.encoder_configs):
            if config.enable and (index == 0 or self.has_enc1):
                mask |= 1 << index
        await self.scu.write("ENC_CTRL", mask)
        for index, config in enumerate(self.encoder_configs):
            self.model.configure_encoder(index, config, self.cycle)

    async def write_motion(self, name, value):
        """Change one motion word before the lock."""
        await self.scu.write(name, value)
        setattr(self.motion_config, name.lower(), value)
        self.model.configure_motion(self.motion_config)

    async def command(self, name, value, refused=False):
        """Protected write whose refusal depends on live state."""
        offset = self.scu.offset(name)
        await self.scu.write_raw("KEY", REG["UNLOCK_KEY"])
        self.scu.regs.write(offset, value)
        result = await self.scu.apb.write(offset, value)
        assert result.error == refused, \
            f"{name} = 0x{value & 0xFFFFFFFF:08x}: PSLVERR {int(result.error)}, " \
            f"expected {int(refused)}"
        return result

    async def preset(self, position_a=0, position_b=0):
        """Preset position A, and position B unless it is None."""
        await self.scu.write("PRESET_A", position_a & 0xFFFFFFFF)
        command = REG["MOTION_CMD_PRESET_A"]
        if self.has_channel_b and position_b is not None:
            await self.scu.write("PRESET_B", position_b & 0xFFFFFFFF)
            command |= REG["MOTION_CMD_PRESET_B"]
        else:
            position_b = None
        await self.scu.write("MOTION_CMD", command)
        self.model.preset(position_a, position_b)

    async def align(self, refused=False):
        await self.command("MOTION_CMD", REG["MOTION_CMD_ALIGN"], refused)
        accepted = self.model.align()
        assert accepted != refused, f"model {'accepts' if accepted else 'refuses'} ALIGN"

    async def clear_causes(self):
        await self.scu.write_raw("CAUSE", 0xFFFFFFFF)
        self.model.clear_causes()

    async def clear_records(self):
        """Clear both cause records, so that only the case under test can refuse ARM."""
        await self.clear_causes()
        await self.scu.write_raw("REF_CAUSE", 0xFFFFFFFF)
        for name in ("CAUSE", "REF_CAUSE"):
            value = await self.scu.read(name)
            assert not value, f"{name} 0x{value:08x} cannot be cleared"

    async def lock_and_arm(self, energize=True):
        """Lock both banks with good CRCs, ARM and energize the pins."""
        await self.scu.configure(reference=QUIET_REFERENCE)
        await self.scu.lock_all()
        await self.clear_records()
        await self.scu.arm()
        state = await self.scu.escalation_state()
        assert state == 1, f"ARM not accepted, escalation state {state}"
        if energize:
            await self.scu.energize()
            await self.scu.wait_pins_high(32)

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    async def check(self, label):
        """Compare every motion register, status flag and sample-path cause with the model."""
        problems = []
        expected = self.model.registers()
        for name in MOTION_REGISTERS:
            observed = await self.scu.read(name)
            if observed != expected[name]:
                problems.append(f"{name} 0x{observed:08x} ({signed32(observed)}), model "
                                f"0x{expected[name]:08x} ({signed32(expected[name])})")

        status = await self.scu.read("STATUS")
        for name, value in self.model.status_bits().items():
            if bool(status & REG[f"STATUS_{name}"]) != value:
                problems.append(f"STATUS.{name} {int(not value)}, model {int(value)}")

        causes = (await self.scu.read("CAUSE")) & sm.SAMPLE_CAUSES
        if causes != self.model.causes & sm.SAMPLE_CAUSES:
            problems.append(f"CAUSE {cause_names(causes)}, model "
                            f"{cause_names(self.model.causes)}")

        assert not problems, f"{label}: " + "; ".join(problems)
        self.dut._log.info("%s: motion registers, status and causes match the model", label)

    async def read_signed(self, name):
        return signed32(await self.scu.read(name))


def report_latency(dut, name, event_edge, low_edge):
    latency = low_edge - event_edge
    width = len(dut.enc0_sin_i)
    dut._log.info("trip latency %-28s %3d clk_sys cycles at W = %d (limit %d)", name, latency,
                  width, LATENCY_LIMIT)
    with open("latency_sample.txt", "a") as record:
        record.write(f"{name:<28} W={width:<3} {latency:3d} cycles  limit {LATENCY_LIMIT}\n")
    assert 0 < latency <= LATENCY_LIMIT, f"{name}: latency {latency} outside 1 to {LATENCY_LIMIT}"
    return latency


# -----------------------------------------------------------------------------
# Common set-ups
# -----------------------------------------------------------------------------

def open_window(**fields):
    """Encoder set-up that accepts any sample other than (0, 0)."""
    values = {"amp_min": 0, "amp_max": (1 << sm.AMP_BITS) - 1}
    values.update(fields)
    return sm.EncoderConfig(**values)


def pair(config):
    return [sm.EncoderConfig(**vars(config)), sm.EncoderConfig(**vars(config))]


async def start_bench(dut, encoders=None, motion=None):
    bench = SampleBench(dut)
    await bench.start()
    await bench.configure(encoders or pair(sm.EncoderConfig()), motion or sm.MotionConfig())
    return bench


async def settle_at(bench, angle, count=8, radius=stim.DEFAULT_RADIUS):
    """A few samples at one angle on every present encoder."""
    sin, cos = stim.vectors(np.full(count, float(angle)), bench.width, radius=radius)
    await bench.play(both(bench, sin, cos))


def both(bench, sin, cos, sin1=None, cos1=None):
    streams = {0: (sin, cos)}
    if bench.has_enc1:
        streams[1] = (sin if sin1 is None else sin1, cos if cos1 is None else cos1)
    return streams


# -----------------------------------------------------------------------------
# Throughput and basic tracking
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_ready_follows_reset(dut):
    bench = SampleBench(dut)
    await bench.start()
    assert bench.ports[0].ready, "enc0_ready_o low out of reset"
    if bench.has_enc1:
        assert bench.ports[1].ready, "enc1_ready_o low out of reset"
    else:
        assert not bench.ports[1].ready, "enc1_ready_o high without the second encoder"

    # ready low in a system reset, high again after it
    bench.ready_log = []
    fall = await bench.set_reset(0)
    await bench.scu.sys_cycles(12)
    rise = await bench.set_reset(1)
    await bench.scu.sys_cycles(12)
    log = bench.ready_log
    bench.ready_log = None
    low = [cycle - fall for cycle, ready0, _ready1 in log if cycle > fall and not ready0]
    high = [cycle - rise for cycle, ready0, _ready1 in log if cycle > rise and ready0]
    dut._log.info("enc0_ready_o low from edge %d after rst_sys_ni falls, high from edge %d "
                  "after it rises", low[0], high[0])
    for cycle, ready0, ready1 in log:
        if fall + 3 <= cycle <= rise:
            assert not ready0 and not ready1, f"ready high in reset at edge {cycle - fall}"
        if cycle > rise + 4:
            assert ready0, f"enc0_ready_o low {cycle - rise} edges after reset release"
            assert ready1 == bench.has_enc1, "enc1_ready_o wrong after reset release"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_throughput_back_to_back(dut):
    encoder = open_window()
    motion = sm.MotionConfig(xc_tol=16, xc_debounce=4, speed_k=6)
    bench = await start_bench(dut, pair(encoder), motion)
    await settle_at(bench, 1000.0)
    await bench.preset(0, 0)
    await bench.check("after preset")

    count = 10000
    rng = np.random.default_rng(11)
    speeds = stim.trapezoid(count, 900.0, 1500)
    sin0, cos0 = stim.rotation(bench.width, speeds, 1000.0, radius=0.8, noise=1.0, rng=rng)
    sin1, cos1 = stim.rotation(bench.width, speeds, 1000.0, radius=0.6, noise=1.0, rng=rng)
    accepted = await bench.play(both(bench, sin0, cos0, sin1, cos1))
    for index, cycles in accepted.items():
        gaps = np.diff(cycles)
        assert np.all(gaps == 1), f"encoder {index}: stall of {gaps.max()} cycles"
    await bench.check(f"{count} back-to-back pairs")
    assert not bench.model.causes, f"stimulus tripped: {cause_names(bench.model.causes)}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_throughput_random_gaps(dut):
    encoders = [open_window(sin_offset=500, cos_offset=-300, sin_gain=0x8200, cos_gain=0x7E00),
                open_window(sin_offset=-900, cos_offset=40, sin_gain=0x7F00, cos_gain=0x8300)]
    motion = sm.MotionConfig(xc_tol=16, xc_debounce=4, speed_k=3)
    bench = await start_bench(dut, encoders, motion)
    await settle_at(bench, -5000.0)
    await bench.preset(123456, 123456)

    rng = np.random.default_rng(12)
    start = -5000.0
    for chunk in range(4):
        count = 2500
        speeds = stim.constant(count, rng.uniform(-1500.0, 1500.0))
        sin0, cos0 = stim.rotation(bench.width, speeds, start, radius=0.9, noise=0.7, rng=rng,
                                   sin_offset=500, cos_offset=-300)
        sin1, cos1 = stim.rotation(bench.width, speeds, start, radius=0.7, noise=0.7, rng=rng,
                                   sin_offset=-900, cos_offset=40)
        start += float(np.sum(speeds))
        gaps = {0: stim.random_gaps(count, 0.3, 4, 100 + chunk),
                1: stim.random_gaps(count, 0.3, 4, 200 + chunk)}
        await bench.play(both(bench, sin0, cos0, sin1, cos1), gaps)
        await bench.check(f"random gaps, chunk {chunk}")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_angle_wrap_both_directions(dut):
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(speed_k=2))
    half = 1 << (bench.width - 1)
    await settle_at(bench, half - 300.0)
    await bench.preset(0, 0)

    # forward across +1 and back across it in one run, then each way at a steady speed
    speeds = stim.reversal(400, 40.0, 50)
    sin, cos = stim.rotation(bench.width, speeds, half - 300.0, radius=0.95)
    await bench.play(both(bench, sin, cos))
    await bench.check("wrap forward then reverse")

    for label, speed in (("forward", 7.0), ("reverse", -7.0), ("forward to the wrap point", 3.0)):
        start = half - 300.0 if speed > 0 else -half + 300.0
        await settle_at(bench, start)
        sin, cos = stim.rotation(bench.width, stim.constant(100, speed), start, radius=0.95)
        await bench.play(both(bench, sin, cos))
        await bench.check(f"wrap {label}")

    # samples exactly on the negative x axis
    full = half - 1
    sin = np.array([1, 0, -1, 0, 1, 0, -1], dtype=np.int64)
    cos = np.array([-full, -full, -full, -half, -half, -full, -full], dtype=np.int64)
    await bench.play(both(bench, sin, cos))
    await bench.check("negative x axis")
    assert not bench.model.causes & ~sm.DISAGREE, cause_names(bench.model.causes)


def window_samples(config, width, seed, per_case=6):
    """Raw pairs whose trimmed amplitude sits on and beside each window edge.

    Saturating pairs, a pair that trims to (0, 0) and plain random pairs are
    added, and the order is shuffled.
    """
    half = 1 << (width - 1)
    rng = np.random.default_rng(seed)
    sin = rng.integers(-half, half, size=400000)
    cos = rng.integers(-half, half, size=400000)
    t_sin, t_cos, _ok = sm.front_end(sin, cos, config, width)
    amp = sm.amplitude(t_sin, t_cos, width)

    picks = []
    for target in (config.amp_min - 1, config.amp_min, config.amp_max, config.amp_max + 1):
        picks += list(np.flatnonzero(amp == target)[:per_case])
    saturated = (np.abs(t_sin) >= half - 1) | (np.abs(t_cos) >= half - 1)
    picks += list(np.flatnonzero(saturated)[:per_case])
    picks += list(range(per_case))
    order = rng.permutation(len(picks))
    sin = np.append(sin[picks][order], sm.sign_extend(config.sin_offset, sm.OFFSET_BITS))
    cos = np.append(cos[picks][order], sm.sign_extend(config.cos_offset, sm.OFFSET_BITS))
    return sin, cos


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_trim_and_amplitude_window(dut):
    encoders = [
        sm.EncoderConfig(sin_offset=-1234, cos_offset=777, sin_gain=0x9000, cos_gain=0x7000,
                         amp_min=0x3000, amp_max=0x12000, invalid_limit=3),
        sm.EncoderConfig(sin_offset=-20000, cos_offset=15000, sin_gain=0xFFFF,
                         cos_gain=0x2000, amp_min=0x0100, amp_max=0x0C000, invalid_limit=3),
    ]
    bench = await start_bench(dut, encoders, sm.MotionConfig(xc_tol=0xFFFF, speed_k=0))
    streams = {index: window_samples(bench.encoder_configs[index], bench.width, 30 + index)
               for index in ([0, 1] if bench.has_enc1 else [0])}
    count = min(len(sin) for sin, _cos in streams.values())

    problems = []
    for position in range(count):
        step = {index: (sin[position:position + 1], cos[position:position + 1])
                for index, (sin, cos) in streams.items()}
        await bench.play(step)
        expected = bench.model.registers()
        for name in ("ANGLE_A", "ANGLE_B", "POS_A", "POS_B"):
            observed = await bench.scu.read(name)
            if observed != expected[name]:
                problems.append(f"sample {position}: {name} {signed32(observed)}, "
                                f"model {signed32(expected[name])}")
    for problem in problems[:40]:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} mismatches"
    await bench.check(f"{count} samples around the amplitude window")


# -----------------------------------------------------------------------------
# Channel corners through the top
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_top_level_corners(dut):
    bench = await start_bench(dut, pair(open_window(invalid_limit=0xFFFF)),
                              sm.MotionConfig(xc_tol=0xFFFF))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    x, y = corner_pairs(bench.width)
    problems = []
    for index in range(len(x)):
        sin = np.array([y[index]], dtype=np.int64)
        cos = np.array([x[index]], dtype=np.int64)
        before = bench.model.registers()
        await bench.play(both(bench, sin, cos))
        expected = bench.model.registers()
        for name in ("ANGLE_A", "ANGLE_B", "POS_A", "POS_B"):
            observed = await bench.scu.read(name)
            if observed != expected[name]:
                problems.append(f"({x[index]}, {y[index]}) {name} {signed32(observed)}, "
                                f"model {signed32(expected[name])}")
        if x[index] == 0 and y[index] == 0:
            assert expected == before, "model changed state on (0, 0)"
    for problem in problems[:40]:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} corner mismatches"
    await bench.check(f"{len(x)} corners")


# -----------------------------------------------------------------------------
# Speed filter
# -----------------------------------------------------------------------------

async def speed_limit_case(dut, k, step):
    """Constant speed below the limit, then the limit moved just under it.

    Only encoder 0 runs, with position B left unreferenced, which halves the
    work per cycle of the long runs at k = 15.
    """
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(speed_k=k, overspeed=abs(step) * SPEED_ONE))
    count = sm.settle_count(step, k) + 100
    sin, cos = stim.constant_steps(bench.width, 0, step, count + 8)
    await bench.play({0: (sin[:8], cos[:8])})
    await bench.preset(0, None)

    await bench.play({0: (sin[8:], cos[8:])}, fast=True)
    speed = bench.model.speed(0)
    assert speed == step * SPEED_ONE, f"model speed {speed}, expected {step * SPEED_ONE}"
    await bench.check(f"k={k} step {step}, limit equal to the speed")
    assert not bench.model.causes & sm.OVERSPEED

    await bench.write_motion("OVERSPEED", abs(step) * SPEED_ONE - 1)
    await bench.idle(8)
    await bench.check(f"k={k} step {step}, limit one below the speed")
    assert bench.model.causes & sm.OVERSPEED


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_speed_filter_limit_k0_forward(dut):
    await speed_limit_case(dut, 0, 37)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_speed_filter_limit_k0_reverse(dut):
    await speed_limit_case(dut, 0, -37)


@cocotb.test(timeout_time=5000, timeout_unit="ms")
async def test_speed_filter_limit_k15_forward(dut):
    await speed_limit_case(dut, 15, 3)


@cocotb.test(timeout_time=5000, timeout_unit="ms")
async def test_speed_filter_limit_k15_reverse(dut):
    await speed_limit_case(dut, 15, -3)


async def slow_speed_case(dut, step):
    """One ulp every fourth sample at k = 15 reads a quarter ulp per sample."""
    k = 15
    true_speed = step * SPEED_ONE // 4
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(speed_k=k, overspeed=abs(true_speed) + 8))
    count = 360000
    sin, cos = stim.stepped(bench.width, 100, step, 4, count + 8)
    await bench.play({0: (sin[:8], cos[:8])})
    await bench.preset(0, None)
    await bench.play({0: (sin[8:], cos[8:])}, fast=True)
    speed = bench.model.speed(0)
    assert abs(speed - true_speed) <= 4, f"model speed {speed}, true speed {true_speed}"
    await bench.check(f"step {step} every fourth sample")
    assert not bench.model.causes & sm.OVERSPEED
    observed = await bench.read_signed("SPEED_A")
    dut._log.info("slow speed: SPEED_A %d, true speed %d", observed, true_speed)

    await bench.write_motion("OVERSPEED", abs(true_speed) - 8)
    await bench.idle(8)
    await bench.check("limit below the slow speed")
    assert bench.model.causes & sm.OVERSPEED


@cocotb.test(timeout_time=5000, timeout_unit="ms")
async def test_slow_speed_k15_reverse(dut):
    await slow_speed_case(dut, -1)


@cocotb.test(timeout_time=5000, timeout_unit="ms")
async def test_slow_speed_k15_forward(dut):
    await slow_speed_case(dut, 1)


# -----------------------------------------------------------------------------
# Cross-check
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ratio_creep_and_align(dut):
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(ratio=0x02000000, xc_offset=-700, xc_tol=40,
                                              xc_debounce=2, speed_k=2, standstill=SPEED_ONE))
    assert bench.has_enc1, "the ratio case needs the governor encoder"
    await settle_at(bench, 0.0)
    await bench.preset(-700, 0)

    # governor at half the motor speed, plus a creep that stays inside the tolerance
    count = 3000
    speeds = stim.trapezoid(count, 400.0, 600)
    motor = stim.track(speeds)
    governor = motor / 2.0 + np.linspace(0.0, 12.0, count)
    sin0, cos0 = stim.vectors(motor, bench.width, radius=0.8)
    sin1, cos1 = stim.vectors(governor, bench.width, radius=0.8)
    await bench.play({0: (sin0, cos0), 1: (sin1, cos1)})
    await bench.check("ratio 2.0 with creep")
    assert not bench.model.causes & sm.DISAGREE, "creep below the tolerance tripped the model"
    difference = await bench.read_signed("XC_DIFF")
    assert difference != 0, "creep left no difference to align"

    # ALIGN refused while moving
    speeds = stim.constant(200, 300.0)
    sin0, cos0 = stim.vectors(stim.track(speeds, motor[-1]), bench.width, radius=0.8)
    sin1, cos1 = stim.vectors(stim.track(speeds / 2.0, governor[-1]), bench.width, radius=0.8)
    await bench.play({0: (sin0, cos0), 1: (sin1, cos1)})
    assert not bench.model.standstill()
    await bench.align(refused=True)
    await bench.check("ALIGN refused at speed")

    # stop, ALIGN, then the next difference at the same place is zero
    motor_end = stim.track(speeds, motor[-1])[-1]
    governor_end = stim.track(speeds / 2.0, governor[-1])[-1]
    for _ in range(3):
        sin0, cos0 = stim.vectors(np.full(64, motor_end), bench.width, radius=0.8)
        sin1, cos1 = stim.vectors(np.full(64, governor_end), bench.width, radius=0.8)
        await bench.play({0: (sin0, cos0), 1: (sin1, cos1)})
    assert bench.model.standstill(), "model not at standstill"
    await bench.align()
    await bench.play({0: (sin0[:4], cos0[:4]), 1: (sin1[:4], cos1[:4])})
    await bench.check("after ALIGN at standstill")
    assert await bench.read_signed("XC_DIFF") == 0, "ALIGN left a difference"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_align_refused_on_saturated_difference(dut):
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(xc_tol=0xFFFF))
    top = (1 << 31) - 1
    # XC_DIFF reading either saturation bound counts as saturated
    cases = (
        ("saturated difference", 1 << 30, -(1 << 30), True),
        ("difference at the bound", 1 << 30, -(1 << 30) + 1, True),
        ("largest difference", 1 << 30, -(1 << 30) + 2, False),
        ("sum past the range", top, -100, True),
    )
    for label, position_a, position_b, refused in cases:
        await settle_at(bench, 0.0)
        await bench.preset(position_a, position_b)
        await settle_at(bench, 0.0)
        await bench.align(refused=refused)
        await bench.check(f"ALIGN with {label}")


async def disagreement_case(dut, bench):
    """Offset one channel by 200 ulp while moving and expect the trip after the debounce."""
    count = 600
    speeds = stim.constant(count, 50.0)
    angles = stim.track(speeds, 0.0)
    sin0, cos0 = stim.vectors(angles, bench.width, radius=0.8)
    if bench.has_enc1:
        shifted = angles + np.where(np.arange(count) >= 300, 200.0, 0.0)
        sin1, cos1 = stim.vectors(shifted, bench.width, radius=0.8)
        await bench.play({0: (sin0, cos0), 1: (sin1, cos1)})
    else:
        await bench.play({0: (sin0[:300], cos0[:300])})
        await bench.preset(signed32(await bench.scu.read("POS_A")),
                           signed32(await bench.scu.read("POS_B")) + 200)
        await bench.play({0: (sin0[300:], cos0[300:])})
    assert bench.model.causes & sm.DISAGREE, "offset did not trip the model"
    await bench.check("injected disagreement")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_injected_disagreement_trips(dut):
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(xc_tol=8, xc_debounce=5))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    await disagreement_case(dut, bench)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_same_encoder_random_pairs(dut):
    bench = await start_bench(dut, pair(open_window(invalid_limit=0xFFFF)),
                              sm.MotionConfig(xc_tol=0, xc_debounce=0, speed_k=0))
    assert not bench.has_enc1, "needs the build without the second encoder"
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)

    # pairs that would step within two ulp of half a turn are left out, as the
    # one-ulp claim of the datasheet excludes them
    count = 20000
    x, y = random_pairs(bench.width, count=count + 1000)
    kept = stim.bounded_steps(bench.width, x, y)[:count]
    assert len(kept) == count, f"only {len(kept)} pairs left"
    dut._log.info("%d random pairs, %d left out near half a turn", count,
                  kept[-1] + 1 - count)
    x = x[kept]
    y = y[kept]
    largest = 0
    for start in range(0, len(x), 5000):
        cos = x[start:start + 5000]
        sin = y[start:start + 5000]
        before = len(bench.model.events)
        await bench.play({0: (sin, cos)}, fast=True)
        await bench.check(f"random pairs {start} to {start + len(cos) - 1}")
        largest = max(largest, abs(bench.model.largest_difference))
        for cycle, bits in bench.model.events[before:]:
            if bits & sm.DISAGREE:
                dut._log.error("model disagreement at edge %d, difference %d", cycle,
                               bench.model.largest_difference)
    dut._log.info("largest cross-check difference %d ulp over %d pairs", largest, len(x))
    assert not bench.model.causes & sm.DISAGREE, \
        f"same-encoder channels differ by {largest} ulp"


# -----------------------------------------------------------------------------
# Stale and invalid samples
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stale_gap_then_resume(dut):
    stale_limit = 400
    encoder = open_window(stale_limit=stale_limit)
    bench = await start_bench(dut, pair(encoder),
                              sm.MotionConfig(zone_half=1 << 30, xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)

    speeds = stim.constant(1000, 200.0)
    angles = stim.track(speeds)
    sin, cos = stim.vectors(angles, bench.width)
    await bench.play(both(bench, sin, cos))
    await bench.check("moving before the gap")

    # the car moves on during a gap longer than the stale limit
    await bench.idle(3 * stale_limit)
    later = stim.track(stim.constant(500, 200.0), angles[-1] + 200.0 * 3 * stale_limit)
    sin, cos = stim.vectors(later, bench.width)
    await bench.play(both(bench, sin, cos))
    assert bench.model.causes & sm.ENC0_STALE
    assert not bench.model.referenced(0)
    await bench.check("after the gap")

    # door open trips while unreferenced, and the cause cannot be cleared
    await bench.set_door(True)
    await bench.idle(16)
    await bench.clear_causes()
    await bench.check("door open, unreferenced")
    assert bench.model.causes & sm.DOOR_ZONE
    await bench.set_door(False)
    await bench.idle(16)
    await bench.clear_causes()
    await bench.check("door closed, record cleared")

    # raise the stale limit so that the idle time of the lock sequence stays quiet
    for index in range(2 if bench.has_enc1 else 1):
        await bench.scu.write(f"ENC{index}_STALE_LIMIT", 0xFFFFFF)
        bench.encoder_configs[index].stale_limit = 0xFFFFFF
        bench.model.configure_encoder(index, bench.encoder_configs[index], bench.cycle)
    await settle_at(bench, later[-1])
    await bench.clear_causes()
    await bench.check("stale limit raised")
    assert not bench.model.causes

    # ARM refused while unreferenced
    await bench.scu.configure(reference=QUIET_REFERENCE)
    await bench.scu.lock_all()
    await bench.clear_records()
    await bench.scu.arm(expect_error=True)
    status = await bench.scu.read("STATUS")
    assert not status & REG["STATUS_SYS_READY"], "system ready while unreferenced"
    assert await bench.scu.escalation_state() == 0, "ARM accepted while unreferenced"

    # after a preset the door opens inside the zone without a trip, and ARM is accepted
    await bench.preset(0, 0)
    await bench.set_door(True)
    await bench.idle(16)
    await bench.check("door open after preset")
    assert not bench.model.causes
    await bench.set_door(False)
    await bench.idle(16)
    await bench.clear_records()
    await bench.scu.arm()
    assert await bench.scu.escalation_state() == 1, "ARM refused after preset"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_stale_limit_boundary(dut):
    stale_limit = 200
    bench = await start_bench(dut, pair(open_window(stale_limit=stale_limit)),
                              sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)

    # handshakes stale_limit + 1 apart stay quiet, one cycle more is stale
    for spacing in (stale_limit, stale_limit + 1, stale_limit + 2, stale_limit + 3):
        await bench.clear_causes()
        sin, cos = stim.vectors(np.zeros(3), bench.width)
        await bench.play({0: (sin, cos)}, {0: np.array([0, spacing - 1, 0])})
        accepted = bench.ports[0].accepted
        assert accepted[1] - accepted[0] == spacing
        await bench.check(f"valid samples {spacing} cycles apart")
        assert bool(bench.model.causes & sm.ENC0_STALE) == (spacing > stale_limit + 1)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_invalid_limit_boundary(dut):
    invalid_limit = 5
    bench = await start_bench(dut, pair(sm.EncoderConfig(invalid_limit=invalid_limit)),
                              sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    good = stim.vectors(np.zeros(1), bench.width)
    weak = stim.vectors(np.zeros(invalid_limit + 1), bench.width, radius=0.1)

    # a run of invalid_limit invalid samples stays quiet, one more is an amplitude fault
    for run in (invalid_limit, invalid_limit + 1):
        await bench.clear_causes()
        sin = np.concatenate([good[0], weak[0][:run], good[0]])
        cos = np.concatenate([good[1], weak[1][:run], good[1]])
        await bench.play({0: (sin, cos)})
        await bench.check(f"run of {run} invalid samples")
        assert bool(bench.model.causes & sm.ENC0_AMP) == (run > invalid_limit)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_invalid_samples_do_not_restart_stale(dut):
    stale_limit = 300
    encoder = sm.EncoderConfig(stale_limit=stale_limit, invalid_limit=0xFFFF)
    bench = await start_bench(dut, pair(encoder), sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    await bench.check("before the invalid run")

    # samples far inside the amplitude window, one per cycle
    count = 2 * stale_limit
    sin, cos = stim.vectors(np.zeros(count), bench.width, radius=0.1)
    await bench.play(both(bench, sin, cos))
    assert bench.model.causes & sm.ENC0_STALE and not bench.model.causes & sm.ENC0_AMP
    await bench.check("after invalid samples")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_position_overflow_edges(dut):
    top = (1 << 31) - 1
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(xc_tol=0xFFFF))

    # up to the end of the range, one ulp past it, then back inside
    for start, steps in ((top - 100, (100, 1, -5)), (-top - 1 + 100, (-100, -1, 5))):
        sin, cos = stim.exact_vectors(bench.width, np.zeros(4))
        await bench.play(both(bench, sin, cos))
        await bench.preset(start, start)
        await bench.clear_causes()
        angle = 0
        for step in steps:
            angle += step
            sin, cos = stim.exact_vectors(bench.width, np.array([angle]))
            await bench.play(both(bench, sin, cos))
            await bench.check(f"preset {start}, step {step:+d}")
        assert bench.model.causes & sm.OVERFLOW
        await bench.preset(0, 0)


# -----------------------------------------------------------------------------
# Commands and references
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_commands_read_back(dut):
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    sin, cos = stim.rotation(bench.width, stim.constant(100, 60.0))
    await bench.play(both(bench, sin, cos))
    await bench.check("moved before the preset")

    # the preset values read back once the command settle time has passed
    await bench.preset(-5000, 7000)
    await bench.idle(COMMAND_SETTLE_CYCLES)
    observed = {name: await bench.read_signed(name) for name in ("POS_A", "POS_B")}
    assert observed == {"POS_A": -5000, "POS_B": 7000}, \
        f"positions read {observed} right after the preset"
    await bench.check("after the preset")

    # the same for ALIGN, once both channels stand still
    sin, cos = stim.vectors(np.full(200, 6000.0), bench.width)
    await bench.play(both(bench, sin, cos))
    expected = signed32(bench.model.registers()["XC_DIFF"])
    await bench.align()
    await bench.idle(COMMAND_SETTLE_CYCLES)
    observed = await bench.read_signed("ALIGN_ADJ")
    assert observed == expected, f"ALIGN_ADJ read {observed} right after ALIGN, expected {expected}"
    await bench.check("after ALIGN")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_encoder_disable_and_enable(dut):
    stale_limit = 300
    encoder = open_window(stale_limit=stale_limit, invalid_limit=2)
    bench = await start_bench(dut, pair(encoder), sm.MotionConfig(xc_tol=64))
    assert bench.has_enc1, "needs the governor encoder"
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    sin, cos = stim.rotation(bench.width, stim.constant(200, 40.0))
    await bench.play(both(bench, sin, cos))
    await bench.check("both encoders enabled")

    # encoder 1 disabled: its samples are dropped, it loses the reference and raises nothing
    await bench.scu.write("ENC_CTRL", 0x1)
    bench.encoder_configs[1].enable = False
    bench.model.configure_encoder(1, bench.encoder_configs[1], bench.cycle)
    weak = stim.vectors(np.zeros(20), bench.width, radius=0.01)
    sin, cos = stim.rotation(bench.width, stim.constant(20, 40.0), 8000.0)
    await bench.play({0: (sin, cos), 1: weak})
    await bench.idle(2 * stale_limit)
    await bench.check("encoder 1 disabled")
    assert not bench.model.referenced(1)

    # enabled again: both counts restart, so neither condition is present at once
    await bench.scu.write("ENC_CTRL", 0x3)
    bench.encoder_configs[1].enable = True
    bench.model.configure_encoder(1, bench.encoder_configs[1], bench.cycle)
    await bench.idle(stale_limit // 2)
    await bench.check("encoder 1 enabled again")
    await bench.play({0: (sin[-1:], cos[-1:]), 1: (sin[-1:], cos[-1:])})
    await bench.preset(0, 0)
    await bench.play({0: (sin[-1:], cos[-1:]), 1: (sin[-1:], cos[-1:])})
    await bench.check("encoder 1 preset again")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reference_lost_on_system_clock_cause(dut):
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    await bench.check("referenced")

    # an unreachable SYSCLK_MIN latches SYSCLK_RANGE in the reference record
    await bench.scu.write("SYSCLK_MIN", 0xFFFFF)
    await bench.scu.ref_cycles(160)
    cause = await bench.scu.read("REF_CAUSE")
    assert cause & REG["REF_CAUSE_SYSCLK_RANGE"], f"REF_CAUSE 0x{cause:03x}"
    bench.model.set_sysclk_fault(True)
    await settle_at(bench, 0.0)
    await bench.check("system clock cause latched")

    # the cause cleared, the positions stay unreferenced until the next preset
    await bench.scu.write("SYSCLK_MIN", 0)
    await bench.scu.ref_cycles(160)
    await bench.scu.write_raw("REF_CAUSE", 0xFFFFFFFF)
    cause = await bench.scu.read("REF_CAUSE")
    assert not cause, f"REF_CAUSE 0x{cause:03x} after the clear"
    bench.model.set_sysclk_fault(False)
    await settle_at(bench, 0.0)
    await bench.check("system clock cause cleared")
    await bench.preset(0, 0)
    await settle_at(bench, 0.0)
    await bench.check("preset again")


# -----------------------------------------------------------------------------
# Door zone and runtime registers
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_door_zone_edges(dut):
    half_width = 1000
    center = -123456
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(zone_half=half_width, xc_tol=0xFFFF))
    await settle_at(bench, 0.0)
    assert await bench.scu.write("ZONE_CENTER", center & 0xFFFFFFFF) is not None
    assert bench.model.set_zone_center(center)

    # exactly on each edge no trip, one ulp beyond it the door-zone condition
    for offset, trips in ((half_width, False), (-half_width, False),
                          (half_width + 1, True), (-half_width - 1, True)):
        await bench.preset(center + offset, 0)
        await bench.set_door(True)
        await bench.idle(16)
        await bench.check(f"door open at zone center {offset:+d}")
        assert bool(bench.model.causes & sm.DOOR_ZONE) == trips
        await bench.set_door(False)
        await bench.idle(16)
        await bench.clear_causes()



@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_zone_center_moves_between_landings(dut):
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(zone_half=500, xc_tol=64))
    landing = 3 << (bench.width - 1)
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    await bench.lock_and_arm()

    # travel one and a half turns to the next landing with the doors closed
    speeds = stim.trapezoid(4000, landing / 2999.0, 1000)
    angles = stim.track(speeds)
    sin, cos = stim.vectors(angles, bench.width)
    await bench.play(both(bench, sin, cos))
    await settle_at(bench, angles[-1])
    position = await bench.read_signed("POS_A")
    await bench.check("at the next landing")
    assert abs(position - landing) < 4 * landing // 100, f"travelled to {position}"

    await bench.command("ZONE_CENTER", landing, refused=False)
    assert bench.model.set_zone_center(landing)

    # doors open inside the new zone, the move is refused while open
    await bench.set_door(True)
    await bench.idle(32)
    await bench.command("ZONE_CENTER", 0, refused=True)
    assert not bench.model.set_zone_center(0)
    await bench.check("doors open at the new landing")
    assert resolve(dut.brake_en_o) == 3 and resolve(dut.chain_en_o) == 3, "pins dropped"

    # an upset of the stored center trips the runtime check
    bench.watch_pins()
    handle = dut.u_regfile.zone_center_q
    edge = await bench.deposit(handle, resolve(handle) ^ 0x10)
    low = await bench.wait_pins_low()
    report_latency(dut, "ZONE_CENTER upset", edge, low)
    assert (await bench.scu.read("CAUSE")) & RUNTIME_CAUSE, "RUNTIME not recorded"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_zone_center_complement_upset(dut):
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(zone_half=500))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    await bench.lock_and_arm()
    bench.watch_pins()
    handle = dut.u_regfile.zone_center_inv_q
    edge = await bench.deposit(handle, resolve(handle) ^ 0x1)
    low = await bench.wait_pins_low()
    report_latency(dut, "ZONE_CENTER complement upset", edge, low)
    assert (await bench.scu.read("CAUSE")) & RUNTIME_CAUSE, "RUNTIME not recorded"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_align_while_armed_then_upset(dut):
    bench = await start_bench(dut, pair(open_window()),
                              sm.MotionConfig(xc_tol=64, standstill=SPEED_ONE))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    sin, cos = stim.vectors(np.full(16, 0.0), bench.width)
    sin1, cos1 = stim.vectors(np.full(16, 9.0), bench.width)
    await bench.play({0: (sin, cos), 1: (sin1, cos1)} if bench.has_enc1 else {0: (sin, cos)})
    await bench.lock_and_arm()

    await bench.align()
    await bench.idle(64)
    await bench.check("ALIGN while armed")
    cause = await bench.scu.read("CAUSE")
    assert not cause & CRC_CAUSE, "ALIGN while locked raised a CRC cause"
    assert resolve(dut.brake_en_o) == 3 and resolve(dut.chain_en_o) == 3, "pins dropped"

    # presets are refused while armed and change nothing
    await bench.scu.write("PRESET_A", 4321)
    await bench.command("MOTION_CMD", REG["MOTION_CMD_PRESET_A"], refused=True)
    await bench.check("preset refused while armed")

    bench.watch_pins()
    handle = dut.u_motion.align_adj_q
    edge = await bench.deposit(handle, resolve(handle) ^ 0x100)
    low = await bench.wait_pins_low()
    report_latency(dut, "ALIGN_ADJ upset", edge, low)
    assert (await bench.scu.read("CAUSE")) & RUNTIME_CAUSE, "RUNTIME not recorded"


# -----------------------------------------------------------------------------
# Resets in mid-stream
# -----------------------------------------------------------------------------

async def reset_mid_stream(dut, reference):
    """One reset alone while both encoders stream, then the path is used again.

    A system reset clears the sample path and its registers. A reference reset
    clears only the fault record on the system side, so the stream runs on.
    """
    bench = await start_bench(dut, pair(open_window()), sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)
    angles = stim.track(stim.constant(3000, 150.0))
    sin, cos = stim.vectors(angles, bench.width)
    present = [0, 1] if bench.has_enc1 else [0]
    for index in present:
        bench.ports[index].load(sin, cos)

    # reset in mid-stream
    await bench.scu.sys_cycles(700)
    bench.ready_log = []
    fall = await bench.set_reset(0, reference)
    if reference:
        await bench.scu.ref_cycles(4)
    else:
        await bench.scu.sys_cycles(20)
    rise = await bench.set_reset(1, reference)
    for index in present:
        await bench.ports[index].done.wait()
    await bench.scu.sys_cycles(DRAIN_CYCLES)
    log = bench.ready_log
    bench.ready_log = None

    name = "rst_ref_ni" if reference else "rst_sys_ni"
    for index in present:
        accepted = bench.ports[index].accepted
        assert len(accepted) == len(sin), f"encoder {index} lost samples over the reset"
    if reference:
        dropped = [cycle - fall for cycle, ready0, _ready1 in log if not ready0]
        assert not dropped, f"enc0_ready_o low at edges {dropped[:4]} after {name} fell"
        for index in present:
            gaps = np.diff(bench.ports[index].accepted)
            assert np.all(gaps == 1), f"encoder {index} stalled for {gaps.max()} cycles"
        bench.model.stream({index: (np.asarray(bench.ports[index].accepted), sin, cos)
                            for index in present})
        bench.model.reset_record()
        bench.scu.regs.reset_reference()
        await bench.check(f"stream across {name}")
        await settle_at(bench, angles[-1])
        await bench.check(f"samples after {name}")
        return

    # no handshake in reset, and the held sample goes in the first cycle after it
    held = [cycle - fall for cycle, ready0, _ready1 in log if fall + 3 <= cycle <= rise and ready0]
    assert not held, f"enc0_ready_o high at edges {held[:4]} after {name} fell"
    first = next(cycle for cycle, ready0, _ready1 in log if cycle > rise and ready0)
    dut._log.info("%s: enc0_ready_o high again %d edges after the rise", name, first - rise)
    for index in present:
        after = [cycle for cycle in bench.ports[index].accepted if cycle > rise]
        assert after and after[0] == first + 1, \
            f"encoder {index}: first handshake at edge {after[:1]}, ready high after edge {first}"

    # the whole path comes back from reset, with the encoders disabled
    bench.model.reset_system(bench.cycle, keep_record=True)
    bench.scu.regs.reset_system()
    await bench.check(f"after {name} with the encoders disabled")

    await bench.configure(pair(open_window()), sm.MotionConfig(xc_tol=64))
    sin, cos = stim.vectors(stim.track(stim.constant(500, -90.0), 7000.0), bench.width)
    await bench.play(both(bench, sin, cos))
    await bench.preset(5, 5)
    sin, cos = stim.vectors(stim.track(stim.constant(500, -90.0), -38000.0), bench.width)
    await bench.play(both(bench, sin, cos))
    await bench.check(f"stream after {name}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_system_reset_mid_stream(dut):
    await reset_mid_stream(dut, reference=False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reference_reset_mid_stream(dut):
    await reset_mid_stream(dut, reference=True)


# -----------------------------------------------------------------------------
# Trip latency
# -----------------------------------------------------------------------------

async def armed_bench(dut, encoder=None, motion=None, preset=0):
    bench = await start_bench(dut, pair(encoder or open_window()),
                              motion or sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(preset, preset)
    await bench.lock_and_arm()
    return bench


async def measure_sample_trip(dut, bench, name, cause, streams):
    bench.watch_pins()
    before = len(bench.model.events)
    await bench.play(streams)
    event = bench.model.first_event(cause)
    assert event is not None, f"{name}: stimulus did not trip the model"
    assert all(not bits & ~cause for cycle, bits in bench.model.events[before:]
               if cycle < event), "another cause tripped first"
    low = bench.low_edge
    assert low is not None, f"{name}: pins still energized"
    cause_bits = (await bench.scu.read("CAUSE")) & sm.SAMPLE_CAUSES
    assert cause_bits & cause, f"{name}: CAUSE reads {cause_names(cause_bits)}"
    return report_latency(dut, name, event, low)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_amplitude(dut):
    bench = await armed_bench(dut, open_window(amp_min=0x4000, invalid_limit=4))
    good = stim.vectors(np.zeros(20), bench.width, radius=0.8)
    weak = stim.vectors(np.zeros(10), bench.width, radius=0.2)
    sin = np.concatenate([good[0], weak[0]])
    cos = np.concatenate([good[1], weak[1]])
    await measure_sample_trip(dut, bench, "amplitude", sm.ENC0_AMP, {0: (sin, cos)})


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_stale(dut):
    stale_limit = 200
    bench = await start_bench(dut, pair(open_window(stale_limit=stale_limit)),
                              sm.MotionConfig(xc_tol=64))
    await settle_at(bench, 0.0)
    await bench.preset(0, 0)

    # samples keep coming while the banks are locked and armed, then stop
    sin, cos = stim.vectors(np.zeros(100000), bench.width)
    bench.start_stream(both(bench, sin, cos))
    await bench.lock_and_arm()
    bench.watch_pins()
    last = await bench.stop_stream()
    low = await bench.wait_pins_low(stale_limit + 100)
    bench.model.advance(bench.cycle)
    assert bench.model.causes & sm.ENC0_STALE
    report_latency(dut, "stale", last + stale_limit + 1, low)


async def overspeed_case(dut, direction):
    limit = 100 * SPEED_ONE
    bench = await armed_bench(dut, motion=sm.MotionConfig(speed_k=0, overspeed=limit,
                                                          xc_tol=64))
    speeds = np.concatenate([stim.constant(40, 60.0), stim.constant(20, 140.0)]) * direction
    sin, cos = stim.rotation(bench.width, speeds)
    await measure_sample_trip(dut, bench, f"overspeed {'forward' if direction > 0 else 'reverse'}",
                              sm.OVERSPEED, both(bench, sin, cos))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_overspeed_forward(dut):
    await overspeed_case(dut, 1)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_overspeed_reverse(dut):
    await overspeed_case(dut, -1)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_door_zone(dut):
    bench = await armed_bench(dut, motion=sm.MotionConfig(zone_half=1000, xc_tol=64))
    sin, cos = stim.rotation(bench.width, stim.constant(50, 100.0))
    await bench.play(both(bench, sin, cos))
    assert abs(bench.model.channels[0].position) > 1000
    bench.watch_pins()
    edge = await bench.set_door(True)
    low = await bench.wait_pins_low()
    assert bench.model.causes & sm.DOOR_ZONE
    report_latency(dut, "door zone", edge, low)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_position_overflow(dut):
    bench = await armed_bench(dut, preset=(1 << 31) - 3000)
    sin, cos = stim.rotation(bench.width, stim.constant(60, 100.0))
    await measure_sample_trip(dut, bench, "position overflow", sm.OVERFLOW,
                              both(bench, sin, cos))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_trip_latency_disagreement(dut):
    bench = await armed_bench(dut, motion=sm.MotionConfig(xc_tol=8, xc_debounce=4))
    count = 60
    angles = stim.track(stim.constant(count, 50.0))
    sin0, cos0 = stim.vectors(angles, bench.width)
    sin1, cos1 = stim.vectors(angles + np.where(np.arange(count) >= 20, 300.0, 0.0),
                              bench.width)
    await measure_sample_trip(dut, bench, "disagreement", sm.DISAGREE,
                              {0: (sin0, cos0), 1: (sin1, cos1)})
