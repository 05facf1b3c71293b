# =============================================================================
# test_atan2_unit.py : unit testbench of both atan2 channels
# =============================================================================

import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from model.scu import atan2_model as model

CLOCK_PS = 3000
MISMATCH_LOG = 40
LATENCY_VARIABLE = "TKS_ATAN2_LATENCY"


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

def channel_of(dut):
    name = dut._name.lower()
    return "rma" if "rma" in name else "cordic"


def width_of(dut):
    return len(dut.in_x_i)


class Schedule:
    """Per-cycle input of a run, with the expected output of every valid cycle."""

    def __init__(self, channel, width, x, y, in_ok, valid):
        self.width = width
        self.x = np.asarray(x, dtype=np.int64)
        self.y = np.asarray(y, dtype=np.int64)
        self.in_ok = np.asarray(in_ok, dtype=bool)
        self.valid = np.asarray(valid, dtype=bool)
        self.reset = np.zeros(len(self.x), dtype=bool)
        self.out_ok, self.out_angle = model.channel_output(channel, self.x, self.y,
                                                           self.in_ok, width)

    def __len__(self):
        return len(self.x)


def stream_schedule(channel, width, x, y, in_ok=None):
    count = len(x)
    in_ok = np.ones(count, dtype=bool) if in_ok is None else in_ok
    return Schedule(channel, width, x, y, in_ok, np.ones(count, dtype=bool))


def gapped_schedule(channel, width, x, y, seed, valid_rate=0.6, ok_rate=0.9):
    """Spread the pairs over idle cycles that carry random data."""
    rng = np.random.default_rng([seed, width])
    half = 1 << (width - 1)
    count = len(x)
    valid = rng.random(int(count / valid_rate) + 64) < valid_rate
    short = count - int(valid.sum())
    if short > 0:
        valid = np.concatenate([valid, np.ones(short, dtype=bool)])
    valid[np.flatnonzero(valid)[count:]] = False

    cycles = len(valid)
    all_x = rng.integers(-half, half, cycles, dtype=np.int64)
    all_y = rng.integers(-half, half, cycles, dtype=np.int64)
    all_x[valid] = x
    all_y[valid] = y
    in_ok = rng.random(cycles) < ok_rate
    return Schedule(channel, width, all_x, all_y, in_ok, valid)


# -----------------------------------------------------------------------------
# Driver and checker
# -----------------------------------------------------------------------------

def idle_outputs_zero(dut):
    """out_ok_o and out_angle_o are zero whenever out_valid_o is low."""
    return int(dut.out_ok_o.value) == 0 and int(dut.out_angle_o.value) == 0


async def start(dut):
    """Start the clock and leave reset with random inputs on the ports."""
    Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
    width = width_of(dut)
    mask = (1 << width) - 1
    rng = np.random.default_rng(width)

    dut.rst_ni.value = 0
    for _ in range(4):
        dut.in_valid_i.value = int(rng.integers(2))
        dut.in_ok_i.value = int(rng.integers(2))
        dut.in_x_i.value = int(rng.integers(mask + 1))
        dut.in_y_i.value = int(rng.integers(mask + 1))
        await FallingEdge(dut.clk_i)
        assert int(dut.out_valid_o.value) == 0, "out_valid_o high during reset"
        assert idle_outputs_zero(dut), "out_ok_o or out_angle_o not zero during reset"

    dut.in_valid_i.value = 0
    dut.rst_ni.value = 1


async def run_schedule(dut, schedule, latency):
    """Drive one entry per cycle at the falling edge and check every output cycle.

    Outputs are sampled at the falling edge before the next input is driven. A
    sample driven in cycle k is expected at the sample of cycle k + latency.
    Cycles flagged in schedule.reset assert rst_ni at that falling edge.
    """
    width = schedule.width
    mask = (1 << width) - 1
    total = len(schedule)
    expected_valid = np.zeros(total + latency + 4, dtype=bool)
    mismatches = []
    in_reset = False
    results = 0

    for cycle in range(len(expected_valid)):
        await FallingEdge(dut.clk_i)

        # check this cycle
        out_valid = int(dut.out_valid_o.value)
        source = cycle - latency
        expect = bool(expected_valid[cycle])
        if out_valid != expect:
            mismatches.append(f"cycle {cycle}: out_valid_o {out_valid}, expected {int(expect)}")
        elif not expect:
            if not idle_outputs_zero(dut):
                mismatches.append(f"cycle {cycle}: out_ok_o or out_angle_o not zero while idle")
        else:
            results += 1
            out_ok = int(dut.out_ok_o.value)
            angle = dut.out_angle_o.value.to_signed()
            want_ok = int(schedule.out_ok[source])
            want_angle = int(schedule.out_angle[source])
            if out_ok != want_ok or angle != want_angle:
                mismatches.append(
                    f"pair ({schedule.x[source]}, {schedule.y[source]}) in_ok "
                    f"{int(schedule.in_ok[source])}: model ok {want_ok} angle {want_angle}, "
                    f"RTL ok {out_ok} angle {angle}")

        # drive the next cycle
        if cycle < total:
            if schedule.reset[cycle] != in_reset:
                in_reset = bool(schedule.reset[cycle])
                dut.rst_ni.value = 0 if in_reset else 1
                if in_reset:
                    expected_valid[cycle:] = False
                    await Timer(1, unit="ps")
                    if int(dut.out_valid_o.value) != 0:
                        mismatches.append(f"cycle {cycle}: out_valid_o high after reset assertion")
            valid = bool(schedule.valid[cycle])
            dut.in_valid_i.value = int(valid)
            dut.in_ok_i.value = int(schedule.in_ok[cycle])
            dut.in_x_i.value = int(schedule.x[cycle]) & mask
            dut.in_y_i.value = int(schedule.y[cycle]) & mask
            if valid and not in_reset:
                expected_valid[cycle + latency] = True
        else:
            dut.in_valid_i.value = 0

    for line in mismatches[:MISMATCH_LOG]:
        dut._log.error(line)
    dut._log.info(f"{results} results checked, {len(mismatches)} mismatches")
    assert not mismatches, f"{len(mismatches)} mismatches against the model"
    return results


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def setup(dut):
    channel = channel_of(dut)
    width = width_of(dut)
    latency = int(os.environ.get(LATENCY_VARIABLE, model.cordic_latency(width)))
    return channel, width, latency


@cocotb.test()
async def corners_back_to_back(dut):
    """Directed corners, one sample per cycle."""
    channel, width, latency = setup(dut)
    x, y = model.corner_pairs(width)
    await start(dut)
    results = await run_schedule(dut, stream_schedule(channel, width, x, y), latency)
    assert results == len(x)


@cocotb.test()
async def random_back_to_back(dut):
    """Random pairs of the accuracy set, one sample per cycle."""
    channel, width, latency = setup(dut)
    x, y = model.random_pairs(width)
    await start(dut)
    results = await run_schedule(dut, stream_schedule(channel, width, x, y), latency)
    assert results == len(x)


@cocotb.test()
async def random_with_gaps(dut):
    """Random pairs and corners with idle cycles and some samples flagged invalid."""
    channel, width, latency = setup(dut)
    random_x, random_y = model.random_pairs(width)
    corner_x, corner_y = model.corner_pairs(width)
    x = np.concatenate([corner_x, random_x])
    y = np.concatenate([corner_y, random_y])
    schedule = gapped_schedule(channel, width, x, y, seed=11)
    await start(dut)
    results = await run_schedule(dut, schedule, latency)
    assert results == len(x)


@cocotb.test()
async def invalid_input(dut):
    """in_ok_i low gives out_ok_o low and a zero angle."""
    channel, width, latency = setup(dut)
    corner_x, corner_y = model.corner_pairs(width)
    random_x, random_y = model.random_pairs(width, count=500, seed=model.RANDOM_SEED + 2)
    x = np.concatenate([corner_x, random_x])
    y = np.concatenate([corner_y, random_y])
    schedule = stream_schedule(channel, width, x, y, in_ok=np.zeros(len(x), dtype=bool))
    assert not schedule.out_ok.any() and not schedule.out_angle.any()
    await start(dut)
    await run_schedule(dut, schedule, latency)


@cocotb.test()
async def reset_under_traffic(dut):
    """Samples in flight at a reset are dropped and the first sample after it is kept."""
    channel, width, latency = setup(dut)
    x, y = model.random_pairs(width, count=6 * latency, seed=model.RANDOM_SEED + 3)
    schedule = stream_schedule(channel, width, x, y)
    schedule.reset[2 * latency:2 * latency + 3] = True
    schedule.reset[4 * latency + 5:4 * latency + 6] = True
    await start(dut)
    await run_schedule(dut, schedule, latency)
