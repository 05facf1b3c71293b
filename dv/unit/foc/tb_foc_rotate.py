# =============================================================================
# tb_foc_rotate.py : rotator unit testbench against the update model
# =============================================================================

import collections
import math
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.foc import update_model as model

PERIOD_PS   = 3000
DATA_MASK   = (1 << model.DATA_W) - 1
LATENCY     = 20
IN_FLIGHT   = LATENCY - 1
READY_LIMIT = 64

VECTORS = int(os.environ.get("TKS_ROTATE_VECTORS", "20000"))
FLUSHES = int(os.environ.get("TKS_ROTATE_FLUSHES", "2000"))
SEED    = int(os.environ.get("TKS_ROTATE_SEED", "1"))

QUARTER = 1 << (model.ADV_ANGLE_W - 2)

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


def corner_vectors():
    """Axes, diagonals and quarter-turn boundaries at the largest magnitudes below 4 pu."""
    unit = 1 << model.DATA_FRAC
    limit = 4 * unit
    largest = limit - 1
    diagonal = math.isqrt((limit * limit - 1) // 2)
    points = [(0, 0), (1, 0), (-1, -1), (unit, 0), (0, unit), (-unit, 0), (0, -unit),
              (largest, 0), (0, largest), (-largest, 0), (0, -largest),
              (diagonal, diagonal), (-diagonal, diagonal), (-diagonal, -diagonal),
              (diagonal, -diagonal)]
    angles = [0, 1, model.ADV_ANGLE_MASK - 1, model.ADV_ANGLE_MASK]
    for turn in range(1, 4):
        angles += [turn * QUARTER - 1, turn * QUARTER, turn * QUARTER + 1]
    angles += [QUARTER - 1, QUARTER // 2, 3 * QUARTER // 2, 5 * QUARTER // 2, 7 * QUARTER // 2,
               0x2AAAA]
    x, y, phi = [], [], []
    for vector in points:
        assert vector[0] ** 2 + vector[1] ** 2 < limit * limit
        for angle in angles:
            x.append(vector[0])
            y.append(vector[1])
            phi.append(angle)
    return np.array(x), np.array(y), np.array(phi)


def random_vectors(count, rng):
    """Vectors below 4 pu in magnitude at any angle, some of them small."""
    scale = np.where(rng.random(count) < 0.1, rng.uniform(0.0, 2.0 ** -10, count),
                     rng.uniform(0.0, 4.0, count))
    magnitude = scale * 2.0 ** model.DATA_FRAC
    direction = rng.uniform(0.0, 2.0 * math.pi, count)
    x = np.round(magnitude * np.cos(direction)).astype(np.int64)
    y = np.round(magnitude * np.sin(direction)).astype(np.int64)
    inside = x * x + y * y < (4 << model.DATA_FRAC) ** 2
    phi = rng.integers(0, model.ADV_ANGLE_MASK, count, endpoint=True)
    return x[inside], y[inside], phi[inside]


def stimulus(count, seed):
    rng = np.random.default_rng(seed)
    corner_x, corner_y, corner_phi = corner_vectors()
    x, y, phi = random_vectors(count - len(corner_x), rng)
    return (np.concatenate([corner_x, x]), np.concatenate([corner_y, y]),
            np.concatenate([corner_phi, phi]))


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


async def reset(dut):
    dut.rst_ni.value = 0
    dut.flush_i.value = 0
    dut.valid_i.value = 0
    dut.x_i.value = 0
    dut.y_i.value = 0
    dut.angle_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
    await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


def read_signed(handle):
    value = handle.value
    if not value.is_resolvable:
        return None
    return value.to_signed()


class Bench:
    """Drives one cycle at a time and checks every cycle's outputs.

    Inputs are driven at the falling edge of cycle t and taken at the rising
    edge that ends it. The result of a vector taken in cycle t is read at the
    falling edge of cycle t + LATENCY.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ready = False
        self.flushed_in = None
        self.taken = {}
        self.dropped = {}
        self.take_cycles = []
        self.errors = []
        self.checked = 0
        self.flushed = 0
        self.last_result = None
        self.flushes_on_result = 0
        self.x = self.y = self.phi = []
        self.expected_x = self.expected_y = []

    def load(self, x, y, phi):
        expected_x, expected_y = model.rotate(x, y, phi)
        self.x, self.y, self.phi = x.tolist(), y.tolist(), phi.tolist()
        self.expected_x, self.expected_y = expected_x.tolist(), expected_y.tolist()

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def vector_text(self, index):
        return f"vector {index} (x={self.x[index]} y={self.y[index]} angle={self.phi[index]})"

    async def start(self):
        await reset(self.dut)
        await FallingEdge(self.dut.clk_i)
        self.sample()

    # Outputs of the current cycle
    def sample(self):
        dut = self.dut
        due = self.cycle - LATENCY
        index = self.taken.pop(due, None)
        flush_cycle = self.dropped.pop(due, None)

        valid = dut.valid_o.value
        if not valid.is_resolvable:
            self.error(f"valid_o is {valid}")
        elif int(valid):
            if index is not None:
                observed = (read_signed(dut.x_o), read_signed(dut.y_o))
                expected = (self.expected_x[index], self.expected_y[index])
                if observed != expected:
                    self.error(f"{self.vector_text(index)} expected {expected} "
                               f"observed {observed}")
                self.checked += 1
                self.last_result = self.cycle
            elif flush_cycle is not None:
                self.error(f"valid_o for the vector of cycle {due}, flushed in cycle "
                           f"{flush_cycle}")
            else:
                self.error(f"valid_o without a vector in cycle {due}")
        elif index is not None:
            self.error(f"no valid_o for {self.vector_text(index)} taken in cycle {due}")

        ready = dut.ready_o.value
        if not ready.is_resolvable:
            self.error(f"ready_o is {ready}")
            self.ready = False
        else:
            self.ready = bool(int(ready))
        if self.flushed_in == self.cycle - 1 and not self.ready:
            self.error(f"ready_o low in the cycle after the flush in cycle {self.flushed_in}")

    # Drive the current cycle and move to the next
    async def step(self, index=None, flush=False):
        dut = self.dut
        assert not (flush and index is not None)
        if index is not None:
            assert self.ready, "bench offered a vector while ready_o was low"
            dut.valid_i.value = 1
            dut.x_i.value = self.x[index] & DATA_MASK
            dut.y_i.value = self.y[index] & DATA_MASK
            dut.angle_i.value = self.phi[index]
            self.taken[self.cycle] = index
            self.take_cycles.append(self.cycle)
        else:
            dut.valid_i.value = 0
            dut.x_i.value = self.rng.getrandbits(model.DATA_W)
            dut.y_i.value = self.rng.getrandbits(model.DATA_W)
            dut.angle_i.value = self.rng.getrandbits(model.ADV_ANGLE_W)

        dut.flush_i.value = int(flush)
        if flush:
            self.flushed_in = self.cycle
            if self.last_result == self.cycle:
                self.flushes_on_result += 1
            for cycle in range(self.cycle - IN_FLIGHT, self.cycle):
                if cycle in self.taken:
                    self.taken.pop(cycle)
                    self.dropped[cycle] = self.cycle
                    self.flushed += 1

        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.sample()

    def in_flight(self):
        return bool(self.taken or self.dropped)

    async def offer(self, index, gap=0):
        """Idle for gap cycles, then offer the vector in the first cycle with
        ready_o high; returns the cycle in which it was taken."""
        for _ in range(gap):
            await self.step()
        waited = 0
        while not self.ready:
            waited += 1
            if waited > READY_LIMIT:
                self.error(f"ready_o low for {READY_LIMIT} cycles")
                self.finish("stalled")
            await self.step()
        taken = self.cycle
        await self.step(index)
        return taken

    async def drain(self):
        while self.taken or self.dropped:
            await self.step()
        for _ in range(8):
            await self.step()

    def finish(self, label):
        log = self.dut._log
        log.info(f"{label}: {self.checked} results checked, {self.flushed} vectors flushed, "
                 f"{len(self.errors)} errors")
        for line in self.errors[:20]:
            log.error(line)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_back_to_back(dut):
    """Every vector in the first cycle in which the rotator is ready."""
    bench = Bench(dut, SEED)
    await bench.start()
    bench.load(*stimulus(VECTORS, SEED))
    for index in range(len(bench.x)):
        await bench.offer(index)
    await bench.drain()

    first, last = bench.take_cycles[0], bench.take_cycles[-1]
    run = last + LATENCY - first + 1
    spacing = collections.Counter(later - earlier for earlier, later
                                  in zip(bench.take_cycles, bench.take_cycles[1:]))
    dut._log.info(f"back to back: {len(bench.x)} vectors in {run} cycles, "
                  f"{run / len(bench.x):.2f} cycles per vector, "
                  f"spacing {dict(sorted(spacing.items()))}")
    bench.finish("back to back")


@cocotb.test()
async def test_random_gaps(dut):
    """Short and long idle gaps with random data on the inputs."""
    bench = Bench(dut, SEED)
    await bench.start()
    for stream, chance in enumerate((0.6, 0.1)):
        bench.load(*stimulus(VECTORS // 2, SEED + 1 + stream))
        for index in range(len(bench.x)):
            while not (bench.ready and bench.rng.random() < chance):
                await bench.step()
            await bench.offer(index)
        await bench.drain()
    bench.finish("random gaps")


@cocotb.test()
async def test_flush(dut):
    """Flush at every point of a vector's flight, then the next vector."""
    bench = Bench(dut, SEED)
    await bench.start()
    rng = bench.rng
    bench.load(*stimulus(3 * FLUSHES, SEED + 7))
    points = collections.Counter()
    idle_flushes = 0
    index = 0
    gap = 0

    for trial in range(FLUSHES):
        if index + 3 > len(bench.x):
            break

        # Sometimes a vector ahead, whose result can show in the flush cycle
        if rng.random() < 0.3:
            await bench.offer(index, gap)
            index += 1
            gap = 0

        # A vector and its flush, at every offset in turn for the first rounds
        taken = await bench.offer(index, gap)
        index += 1
        offset = trial % IN_FLIGHT + 1 if trial < 20 * IN_FLIGHT else rng.randint(1, IN_FLIGHT)
        while bench.cycle < taken + offset:
            await bench.step()
        points[offset] += 1
        await bench.step(flush=True)

        # The next vector at once or after a gap, sometimes flushed in turn
        gap = 0 if rng.random() < 0.5 else rng.randint(1, 30)
        if rng.random() < 0.2:
            continue
        taken = await bench.offer(index, gap)
        index += 1
        gap = 0
        while bench.cycle <= taken + LATENCY:
            await bench.step()

        # A flush with nothing in flight
        if rng.random() < 0.1:
            for _ in range(rng.randint(0, 3)):
                await bench.step()
            assert not bench.in_flight()
            await bench.step(flush=True)
            idle_flushes += 1

    await bench.drain()
    dut._log.info(f"flush offsets {dict(sorted(points.items()))}, "
                  f"{idle_flushes} flushes with nothing in flight, "
                  f"{bench.flushes_on_result} in the cycle of an earlier result")
    bench.finish("flush")
    missing = [offset for offset in range(1, IN_FLIGHT + 1) if not points[offset]]
    assert not missing, f"no flush at offsets {missing}"
    assert bench.flushes_on_result, "no flush in the cycle of an earlier result"


@cocotb.test()
async def test_corners(dut):
    """Corner vectors back to back and then with a gap before each."""
    bench = Bench(dut, SEED)
    await bench.start()
    bench.load(*corner_vectors())
    for index in range(len(bench.x)):
        await bench.offer(index)
    for index in range(len(bench.x)):
        await bench.offer(index, bench.rng.randint(0, LATENCY + 2))
    await bench.drain()
    bench.finish("corners")
