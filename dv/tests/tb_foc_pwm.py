# =============================================================================
# tb_foc_pwm.py : carrier, compare load and dead time at the tks_foc pins
# =============================================================================

import os

import cocotb
import numpy as np

from foc_env import (COMPARE_READS, FocEnv, TestbenchError, check_run, ctrl,
                     setup_duty, stretches, wait_trigger, write_duty)

SEED = int(os.environ.get("TKS_FOC_SEED", "1"))


async def start(dut, salt):
    env = FocEnv(dut, seed=SEED * 1000 + salt)
    await env.start()
    return env


def random_duty(env, period):
    return tuple(env.rng.randrange(period + 1) for _ in range(3))


async def check_active_registers(env):
    """Reads of the active set and carrier registers, which check_run holds
    against the model's active set and carrier."""
    for name in COMPARE_READS:
        await env.read_reg(name)
    await check_run(env, "active set")


# -----------------------------------------------------------------------------
# Steady DUTY mode
# -----------------------------------------------------------------------------

async def steady(dut, period, double, updates, salt, deadtime=10, min_pulse=20):
    env = await start(dut, salt)
    await setup_duty(env, period=period, deadtime=deadtime, min_pulse=min_pulse,
                     duty=random_duty(env, period), double=double)
    for _ in range(updates):
        await wait_trigger(env)
        await write_duty(env, random_duty(env, period))
    await env.wait_cycles(3 * period)
    result = await check_run(env, f"PERIOD {period} DOUBLE {int(double)}")
    assert len(result.loads) >= updates - 1, f"only {len(result.loads)} sets loaded"
    await check_active_registers(env)
    env.check_never_both_on()


@cocotb.test()
async def test_duty_single_256(dut):
    await steady(dut, 256, False, 8, 1)


@cocotb.test()
async def test_duty_double_256(dut):
    await steady(dut, 256, True, 12, 2)


@cocotb.test()
async def test_duty_double_odd_period(dut):
    await steady(dut, 1001, True, 6, 3, deadtime=37, min_pulse=90)


@cocotb.test()
async def test_duty_period_65535(dut):
    env = await start(dut, 4)
    await setup_duty(env, period=65535, deadtime=200, min_pulse=500,
                     duty=(30000, 500, 65035), double=False)
    await wait_trigger(env)
    await write_duty(env, (65535, 0, 40000))
    await wait_trigger(env)
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1))
    await write_duty(env, (1000, 64000, 32768))
    await wait_trigger(env)
    await write_duty(env, (65534, 1, 20000))
    await wait_trigger(env)
    await env.wait_cycles(66000)
    result = await check_run(env, "PERIOD 65535")
    assert len(result.loads) >= 3, f"only {len(result.loads)} sets loaded"
    await check_active_registers(env)


# -----------------------------------------------------------------------------
# PERIOD and DOUBLE changed while running
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_period_double_change(dut):
    env = await start(dut, 5)
    await setup_duty(env, period=400, deadtime=12, min_pulse=30, duty=(100, 200, 300),
                     double=True)
    double = 1
    for _ in range(24):
        await wait_trigger(env)
        # Changes land at random offsets around the copy of the update they race
        await env.wait_cycles(env.rng.randrange(40))
        action = env.rng.randrange(3)
        period = env.rng.choice([256, 300, 400, 517, 1000])
        if action == 0:
            await env.write_reg("PERIOD", period)
        elif action == 1:
            double ^= 1
            await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=double))
        await write_duty(env, random_duty(env, 256))
    await env.wait_cycles(2200)
    result = await check_run(env, "PERIOD and DOUBLE changes")
    periods = {loaded.period for _, loaded in result.loads}
    assert len(periods) > 2, f"the loads used only the periods {periods}"
    for cycle, loaded in result.loads:
        if result.carrier[cycle] != (loaded.period, loaded.double):
            raise TestbenchError(f"model loaded a set of {loaded.period} in cycle {cycle} "
                                 f"against a carrier of {result.carrier[cycle]}")
    await check_active_registers(env)


@cocotb.test()
async def test_period_write_at_valley(dut):
    env = await start(dut, 6)
    await setup_duty(env, period=300, deadtime=10, min_pulse=20, duty=(100, 150, 200))
    trigger = await wait_trigger(env)
    valley = trigger - 1 + 600
    await env.write_at("PERIOD", 450, valley)
    await env.wait_cycles(3000)
    result = await check_run(env, "PERIOD written at a valley")
    relative = valley - env.reset_cycle
    assert result.carrier[relative] == (300, 0) and result.carrier[relative + 599] == (300, 0)
    assert result.carrier[relative + 600] == (450, 0), "the new PERIOD missed the next valley"


# -----------------------------------------------------------------------------
# Minimum pulse at every update point
# -----------------------------------------------------------------------------

def pulse_errors(env, first, last, deadtime, min_pulse):
    """Every on-stretch of a gate between cycles first and last must be at
    least MIN_PULSE - DEADTIME long."""
    high, low, _ = env.gates.trace(first, last)
    errors = []
    for leg in range(3):
        for side, trace in (("high", high), ("low", low)):
            bits = (trace >> leg) & 1
            for start, length in stretches(bits):
                inner = start > 0 and start + length < len(bits)
                if inner and length < min_pulse - deadtime:
                    errors.append(f"leg {leg} {side} on for {length} cycles at cycle "
                                  f"{first + start}")
    return errors


async def min_pulse_run(dut, double, salt):
    period, deadtime, min_pulse = 1000, 60, 100
    env = await start(dut, salt)
    edges = [0, 1, 49, 50, 51, 99, 100, 101, 150, 500, 850, 899, 900, 901, 949, 950, 951,
             999, 1000]
    await setup_duty(env, period=period, deadtime=deadtime, min_pulse=min_pulse,
                     duty=(0, 1000, 100), double=double)
    first = None
    for _ in range(24 if double else 12):
        trigger = await wait_trigger(env)
        first = trigger if first is None else first
        await write_duty(env, tuple(env.rng.choice(edges) for _ in range(3)))
    await env.wait_cycles(2 * period + 200)
    result = await check_run(env, f"minimum pulse DOUBLE {int(double)}")

    # Reference stretches of the model and pulses at the pins
    errors = pulse_errors(env, first + 2 * period, env.cycle - 1, deadtime, min_pulse)
    begin = first + 2 * period - env.reset_cycle
    for leg in range(3):
        for request in (1, 2):
            bits = (result.request[begin:, leg] == request).astype(int)
            short = [item for item in stretches(bits)[1:-1] if item[1] < min_pulse]
            if short:
                errors.append(f"model reference of leg {leg} has a stretch of {short[0][1]}")
    assert not errors, "\n".join(errors[:10])
    env.check_never_both_on()


@cocotb.test()
async def test_min_pulse_double(dut):
    await min_pulse_run(dut, True, 7)


@cocotb.test()
async def test_min_pulse_single(dut):
    await min_pulse_run(dut, False, 8)


@cocotb.test()
async def test_duty_zero_and_full(dut):
    period = 256
    env = await start(dut, 9)
    await setup_duty(env, period=period, deadtime=10, min_pulse=20, duty=(0, period, 128),
                     double=True)
    await wait_trigger(env)
    await env.wait_cycles(6 * period)
    start_cycle = env.cycle
    await env.wait_cycles(6 * period)
    await check_run(env, "duty 0 and PERIOD")
    high, low, _ = env.gates.trace(start_cycle, env.cycle - 1)
    assert not np.any(high & 1), "leg a high side on with duty 0"
    assert np.all(low & 1), "leg a low side not on for the whole period with duty 0"
    assert not np.any(low & 2), "leg b low side on with duty PERIOD"
    assert np.all(high & 2), "leg b high side not on for the whole period with duty PERIOD"

