# =============================================================================
# tb_foc_rotate.py : rotator unit testbench against the update model
# =============================================================================

import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.foc import update_model as model

PERIOD_PS = 3000
DATA_MASK = (1 << model.DATA_W) - 1

VECTORS = int(os.environ.get("TKS_ROTATE_VECTORS", "20000"))
SEED = int(os.environ.get("TKS_ROTATE_SEED", "1"))

# Latency of the full stream, which the streams with gaps must keep
measured = {}

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


def edge_vectors():
    """Axes, quadrant boundaries and the largest magnitudes below 4 pu."""
    unit = 1 << model.DATA_FRAC
    largest = 4 * unit - 1
    diagonal = math.isqrt((largest * largest) // 2) - 1
    points = [(0, 0), (unit, 0), (0, unit), (-unit, 0), (0, -unit), (largest, 0), (0, largest),
              (-largest, 0), (0, -largest), (diagonal, diagonal), (-diagonal, diagonal),
              (-diagonal, -diagonal), (diagonal, -diagonal), (1, 0), (-1, -1)]
    angles = [0, 1, (1 << 18) - 1, 1 << 18, (1 << 18) + 1, 1 << 19, 3 << 18, (1 << 20) - 1,
              1 << 17, 3 << 17, 0x2AAAA]
    x, y, phi = [], [], []
    for vector in points:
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
    edge_x, edge_y, edge_phi = edge_vectors()
    x, y, phi = random_vectors(count - len(edge_x), rng)
    return (np.concatenate([edge_x, x]), np.concatenate([edge_y, y]),
            np.concatenate([edge_phi, phi]))


# -----------------------------------------------------------------------------
# Driver and checker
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


async def stream(dut, x, y, phi, valid_chance, rng):
    """Feed the vectors, one per cycle with valid_i at the given chance, and
    check every output in order against the model's rotator."""
    expected_x, expected_y = model.rotate(x, y, phi)
    count = len(x)
    sent_cycles = []
    errors = []
    latencies = set()
    received = 0
    cycle = 0
    idle_limit = 200

    while received < count:
        await FallingEdge(dut.clk_i)

        # Outputs of this cycle
        valid = dut.valid_o.value
        if not valid.is_resolvable:
            errors.append(f"cycle {cycle}: valid_o is {valid}")
        elif int(valid):
            if received >= len(sent_cycles):
                errors.append(f"cycle {cycle}: valid_o without an input")
                break
            out_x = read_signed(dut.x_o)
            out_y = read_signed(dut.y_o)
            index = received
            latencies.add(cycle - sent_cycles[index])
            if (out_x, out_y) != (expected_x[index], expected_y[index]):
                errors.append(f"vector {index}: x={x[index]} y={y[index]} angle={phi[index]} "
                              f"expected ({expected_x[index]}, {expected_y[index]}) "
                              f"observed ({out_x}, {out_y})")
            received += 1

        # Inputs for the next edge, random data while valid_i is low
        if len(sent_cycles) < count and rng.random() < valid_chance:
            index = len(sent_cycles)
            dut.valid_i.value = 1
            dut.x_i.value = int(x[index]) & DATA_MASK
            dut.y_i.value = int(y[index]) & DATA_MASK
            dut.angle_i.value = int(phi[index])
            sent_cycles.append(cycle + 1)
        else:
            dut.valid_i.value = 0
            dut.x_i.value = int(rng.integers(0, DATA_MASK, endpoint=True))
            dut.y_i.value = int(rng.integers(0, DATA_MASK, endpoint=True))
            dut.angle_i.value = int(rng.integers(0, model.ADV_ANGLE_MASK, endpoint=True))
        cycle += 1
        if len(sent_cycles) == count and cycle - sent_cycles[-1] > idle_limit:
            errors.append(f"{count - received} outputs missing {idle_limit} cycles after "
                          "the last input")
            break

    # No output after the last one
    for _ in range(8):
        await FallingEdge(dut.clk_i)
        if dut.valid_o.value.is_resolvable and int(dut.valid_o.value):
            errors.append("valid_o after the last vector")
            break

    dut._log.info(f"{received} of {count} vectors checked, latencies {sorted(latencies)}, "
                  f"{len(errors)} errors")
    for line in errors[:20]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    assert len(latencies) == 1, f"latency not constant: {sorted(latencies)}"
    return latencies.pop()


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_every_cycle(dut):
    """One vector per cycle."""
    await reset(dut)
    x, y, phi = stimulus(VECTORS, SEED)
    measured["latency"] = await stream(dut, x, y, phi, 1.0, np.random.default_rng(SEED))
    dut._log.info(f"latency {measured['latency']} cycles")


@cocotb.test()
async def test_random_gaps(dut):
    """Vectors with random gaps; the latency stays that of the full stream."""
    await reset(dut)
    x, y, phi = stimulus(VECTORS // 4, SEED + 1)
    first = await stream(dut, x, y, phi, 0.6, np.random.default_rng(SEED + 1))
    x, y, phi = stimulus(VECTORS // 4, SEED + 2)
    second = await stream(dut, x, y, phi, 0.1, np.random.default_rng(SEED + 2))
    assert first == second, f"latency {first} with short gaps, {second} with long gaps"
    if "latency" in measured:
        assert first == measured["latency"], \
            f"latency {first} with gaps, {measured['latency']} at one vector per cycle"
