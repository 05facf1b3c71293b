# =============================================================================
# tb_foc_deadband.py : unit testbench of the dead-band unit
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.foc.cycle_model import HIGH, LOW, OFF, DeadBand  # noqa: E402

PERIOD_PS = 3000
SEED = int(os.environ.get("TKS_DEADBAND_SEED", "1"))
SCALE = float(os.environ.get("TKS_DEADBAND_SCALE", "1.0"))
NAMES = {OFF: "OFF", HIGH: "HIGH", LOW: "LOW"}


# -----------------------------------------------------------------------------
# Request streams
# -----------------------------------------------------------------------------

def request_stream(rng, deadtime, segments):
    """Per-cycle (req, safe, safe_req) with short and long stretches, changes
    back within the dead time and switches into and out of the safe state."""
    stream = []
    req = OFF
    safe = 0
    safe_req = OFF
    for _ in range(segments):
        kind = rng.choice(["long", "swap", "swap", "short", "back", "safe", "safe_back", "off",
                           "flip"])
        if kind == "swap":
            req = LOW if req == HIGH else HIGH
            length = deadtime + 1 + rng.randrange(2 * deadtime + 8)
        elif kind == "long":
            req = rng.choice([HIGH, LOW])
            length = deadtime + 1 + rng.randrange(2 * deadtime + 8)
        elif kind == "short":
            req = rng.choice([OFF, HIGH, LOW])
            length = 1 + rng.randrange(deadtime + 1)
        elif kind == "back":
            old = req
            req = rng.choice([value for value in (OFF, HIGH, LOW) if value != old])
            stream += [(req, safe, safe_req)] * (1 + rng.randrange(max(deadtime - 1, 1)))
            req = old
            length = deadtime + rng.randrange(deadtime + 4)
        elif kind == "safe":
            safe = 1 - safe
            safe_req = rng.choice([OFF, HIGH, LOW])
            length = 1 + rng.randrange(3 * deadtime + 4)
        elif kind == "safe_back":
            safe_req = rng.choice([OFF, HIGH, LOW])
            stream += [(req, 1, safe_req)] * (1 + rng.randrange(deadtime + 2))
            safe = 0
            length = 1 + rng.randrange(2 * deadtime + 4)
        elif kind == "off":
            req = OFF
            length = 1 + rng.randrange(2 * deadtime + 2)
        else:
            # Request changes every cycle or two, so no side ever settles
            for _ in range(rng.randrange(4, 3 * deadtime + 6)):
                req = rng.choice([HIGH, LOW])
                stream.append((req, safe, safe_req))
            length = 1
        stream += [(req, safe, safe_req)] * length
    return stream


def seen(item):
    req, safe, safe_req = item
    return safe_req if safe else req


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def check_handovers(requests, high, low, deadtime):
    """Never both on, every turn-on after at least DEADTIME cycles with both
    off, and exactly DEADTIME when the new request held long enough."""
    errors = []
    exact = 0
    off_run = 1 << 30
    for t in range(len(high)):
        if high[t] and low[t]:
            errors.append(f"cycle {t}: both gates on")
        if t:
            turned_on = (high[t] and not high[t - 1]) or (low[t] and not low[t - 1])
            if turned_on and off_run < deadtime:
                errors.append(f"cycle {t}: gate on after {off_run} cycles off, dead time {deadtime}")
        off_run = off_run + 1 if not high[t] and not low[t] else 0

    # A side on in cycle x - 1 whose request changed to the other side in
    # cycle x - 1 and then held for DEADTIME + 1 cycles hands over in exactly
    # DEADTIME cycles.
    for x in range(1, len(high) - deadtime - 1):
        was_high, was_low = high[x - 1], low[x - 1]
        if not (was_high or was_low):
            continue
        other = LOW if was_high else HIGH
        window = requests[x - 1:x + deadtime]
        if len(window) < deadtime + 1 or any(value != other for value in window):
            continue
        on = low if other == LOW else high
        expected = x + deadtime
        exact += 1
        stays_off = all(not high[k] and not low[k] for k in range(x, expected))
        if not stays_off or not on[expected]:
            errors.append(f"cycle {x}: hand-over to {NAMES[other]} not exactly {deadtime} cycles")
    return errors, exact


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut

    async def start(self, deadtime):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.deadtime_i.value = deadtime
        dut.req_i.value = OFF
        dut.safe_i.value = 0
        dut.safe_req_i.value = OFF
        # The clock starts low so that the first edge sees the driven inputs
        # and not the random initial ones.
        Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
        await ClockCycles(dut.clk_i, 3)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def run(self, stream):
        """Drive one entry per cycle from the first cycle after reset; returns
        the gates of cycles 0 to len(stream)."""
        dut = self.dut
        high = []
        low = []
        last = None
        for item in stream + [(OFF, 0, OFF)]:
            await FallingEdge(dut.clk_i)
            high.append(int(dut.gate_high_o.value))
            low.append(int(dut.gate_low_o.value))
            if item != last:
                dut.req_i.value, dut.safe_i.value, dut.safe_req_i.value = item
                last = item
        return high, low


async def run_deadtime(dut, deadtime, segments):
    rng = random.Random(SEED * 7919 + deadtime)
    stream = request_stream(rng, deadtime, max(int(segments * SCALE), 4))
    bench = Bench(dut)
    await bench.start(deadtime)
    high, low = await bench.run(stream)

    requests = [seen(item) for item in stream]
    model = DeadBand(deadtime)
    expected = [(0, 0)] + [model.step(request) for request in requests]
    mismatches = [t for t in range(len(high)) if (high[t], low[t]) != expected[t]]
    errors = []
    if mismatches:
        t = mismatches[0]
        rows = [f"  {k}: q {NAMES.get(requests[k - 1], '?') if k else '-'} "
                f"gates {high[k]}{low[k]} model {expected[k][0]}{expected[k][1]}"
                for k in range(max(t - 4, 0), min(t + 4, len(high)))]
        errors.append(f"{len(mismatches)} cycles differ from the dead-band rule, first {t}:\n"
                      + "\n".join(rows))
    handover_errors, exact = check_handovers(requests, high, low, deadtime)
    errors += handover_errors[:10]
    turns = sum(1 for t in range(1, len(high)) if (high[t] and not high[t - 1])
                or (low[t] and not low[t - 1]))
    dut._log.info(f"DEADTIME {deadtime}: {len(stream)} cycles, {turns} turn-ons, "
                  f"{exact} full hand-overs, {len(mismatches)} mismatches")
    assert turns > 4 and exact > 2, "the stream made too few hand-overs"
    assert not errors, "\n".join(errors)


@cocotb.test()
async def test_deadtime_1(dut):
    await run_deadtime(dut, 1, 3000)


@cocotb.test()
async def test_deadtime_2(dut):
    await run_deadtime(dut, 2, 3000)


@cocotb.test()
async def test_deadtime_random(dut):
    deadtime = random.Random(SEED).randrange(3, 200)
    await run_deadtime(dut, deadtime, 300)


@cocotb.test()
async def test_deadtime_4095(dut):
    await run_deadtime(dut, 4095, 40)
