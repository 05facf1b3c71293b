# =============================================================================
# tb_foc_mutants.py : tks_foc checks added for surviving mutants
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import (CAUSES, CLEAR_KEY, RUN_STATE, SOFTWARE_TRIP_KEY,  # noqa: E402
                     FocEnv, SampleSet, TestbenchError, ctrl, field_get, field_value,
                     setup_duty, wait_trigger)
from model.foc import update_model as um  # noqa: E402
from tb_foc_regs import wait_state  # noqa: E402

RESET_PERIOD = 16650
PERIOD = 256
ANSWER_DELAY = 20
RESULT_WAIT = 160
TRIP_FILTER = 4


class Checker:
    """Collects failed checks so that one run reports all of them."""

    def __init__(self, env):
        self.env = env
        self.failures = []

    def check(self, condition, text):
        if not condition:
            self.env.log.error(text)
            self.failures.append(text)
        return condition

    def equal(self, observed, expected, text):
        return self.check(observed == expected,
                          f"{text}: {observed:#x}, expected {expected:#x}")

    def done(self):
        if self.failures:
            raise TestbenchError(f"{len(self.failures)} checks failed, first: {self.failures[0]}")


async def start(dut, seed):
    env = FocEnv(dut, seed=seed)
    await env.start()
    return env


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


async def run_loop(env, mode, **registers):
    """Start a stopped block in CURRENT or VOLTAGE mode at PERIOD 256 with
    DOUBLE and no minimum pulse; returns the cycle of the CTRL write."""
    await env.write_reg("MIN_PULSE", 0)
    await env.write_reg("DEADTIME", 10)
    await env.write_reg("PERIOD", PERIOD)
    control = registers.pop("CTRL_EXTRA", 0)
    await env.configure(**registers)
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE=mode, DOUBLE=1) | control)
    return env.accesses[-1].cycle


def loop_config(mode, **fields):
    return um.Config(mode=um.MODE_CURRENT if mode == "CURRENT" else um.MODE_VOLTAGE,
                     double=1, period=PERIOD, min_pulse=0, **fields)


def model_samples(env, sample):
    vdc = env.adc.default.vdc if sample.vdc is None else sample.vdc
    return um.SampleSet(ia=sample.ia, ib=sample.ib, ic=sample.ic, vdc=vdc,
                        theta=sample.theta or 0, omega=sample.omega or 0)


async def results_of_updates(env, count):
    """VD_CMD, VQ_CMD and the sample set of each of the next count updates."""
    results = []
    for _ in range(count):
        trigger = await wait_trigger(env)
        await env.until(trigger + RESULT_WAIT)
        driven = env.adc.sets[-1]
        if driven.trigger != trigger:
            raise TestbenchError(f"no answer to the trigger of cycle {trigger}")
        vd = signed(await env.read_reg("VD_CMD"), 18)
        vq = signed(await env.read_reg("VQ_CMD"), 18)
        results.append((vd, vq, driven.sample))
    return results


# -----------------------------------------------------------------------------
# Reset values and access refusals
# -----------------------------------------------------------------------------

@cocotb.test()
async def reset_quiet(dut):
    """Events, counters, lock and the carrier read their reset values, and a
    data bit 0 written elsewhere never sets LOCK."""
    env = await start(dut, 101)
    checker = Checker(env)
    expected = {"EVENTS": 0, "COUNT_UPDATES": 0, "COUNT_LATE": 0, "COUNT_DROPPED": 0,
                "LOCK": 0, "TRIP": 0, "CMP_PERIOD": RESET_PERIOD, "STATUS": 1 << 5}
    for name, value in expected.items():
        checker.equal(await env.read_reg(name), value, f"{name} after reset")

    await env.write_reg("DUTY_A", 1)
    await env.write_reg("KP_D", 0xFFFF)
    checker.equal(await env.read_reg("LOCK"), 0, "LOCK after writes with data bit 0 set")
    await env.write_reg("LOCK", 0)
    checker.equal(await env.read_reg("LOCK"), 0, "LOCK after a write of 0")
    await env.write_reg("PERIOD", 1001)
    checker.equal(await env.read_reg("PERIOD"), 1001, "PERIOD written with LOCK clear")
    checker.done()


@cocotb.test()
async def ctrl_refusals(dut):
    """CTRL writes with a reserved MODE or SAFE_STATE, or with ENABLE while
    TRIPPED, complete with PSLVERR and change nothing."""
    env = await start(dut, 102)
    checker = Checker(env)
    base = ctrl(MODE="VOLTAGE", DECOUPLE=1)
    await env.write_reg("CTRL", base)

    refused = {"MODE 3": field_value("CTRL", MODE=3),
               "SAFE_STATE 3": field_value("CTRL", SAFE_STATE=3)}
    for label, value in refused.items():
        checker.check(await env.write("CTRL", value), f"CTRL write with {label} accepted")
        checker.equal(await env.read_reg("CTRL"), base, f"CTRL after the refused {label}")

    await env.write_reg("TRIP_CLEAR", SOFTWARE_TRIP_KEY)
    await env.wait_cycles(2)
    checker.check(await env.write("CTRL", ctrl(ENABLE=1, MODE="DUTY")),
                  "CTRL write with ENABLE accepted while TRIPPED")
    checker.equal(await env.read_reg("CTRL"), base, "CTRL after the refused ENABLE")
    checker.check(not await env.write("CTRL", ctrl(MODE="DUTY")),
                  "CTRL write without ENABLE refused while TRIPPED")
    checker.done()


# -----------------------------------------------------------------------------
# Updates, events and the active set
# -----------------------------------------------------------------------------

@cocotb.test()
async def duty_updates_and_stop(dut):
    """Every answered set completes one update without a trip, and the active
    set is discarded when the block leaves RUNNING."""
    env = await start(dut, 103)
    checker = Checker(env)
    duty = (64, 128, 192)
    await setup_duty(env, period=PERIOD, double=True, duty=duty, deadtime=10, min_pulse=20)
    for _ in range(6):
        trigger = await wait_trigger(env)
    await env.until(trigger + RESULT_WAIT)

    answered = len(env.adc.sets)
    checker.check(answered == 6, f"{answered} sets answered six triggers")
    checker.equal(await env.read_reg("TRIP"), 0, "TRIP while running")
    checker.equal(await env.read_reg("COUNT_UPDATES"), answered, "COUNT_UPDATES")
    checker.equal(await env.read_reg("COUNT_DROPPED"), 0, "COUNT_DROPPED")
    checker.equal(await env.read_reg("EVENTS"), 1 << 3, "EVENTS")
    checker.equal(await env.read_reg("LOCK"), 0, "LOCK")
    status = await env.read_reg("STATUS")
    checker.equal(field_get("STATUS", status, "ACTIVE"), 1, "STATUS.ACTIVE while running")
    for name, value in zip(("CMP_A", "CMP_B", "CMP_C"), duty):
        checker.equal(await env.read_reg(name), value, f"{name} while running")

    await env.write_reg("CTRL", ctrl(MODE="DUTY", DOUBLE=1))
    await wait_state(env, RUN_STATE["STOPPED"], 2 * PERIOD)
    await env.wait_cycles(2)
    status = await env.read_reg("STATUS")
    checker.equal(field_get("STATUS", status, "ACTIVE"), 0, "STATUS.ACTIVE once STOPPED")
    checker.equal(field_get("STATUS", status, "PENDING"), 0, "STATUS.PENDING once STOPPED")
    for name in ("CMP_A", "CMP_B", "CMP_C"):
        checker.equal(await env.read_reg(name), 0, f"{name} once STOPPED")
    checker.done()


# -----------------------------------------------------------------------------
# Over-current limits
# -----------------------------------------------------------------------------

@cocotb.test()
async def overcurrent_bounds(dut):
    """Two-phase sets with a current exactly at +/-OC_LIMIT, measured or
    reconstructed, do not trip, and one LSB beyond the limit does."""
    env = await start(dut, 104)
    checker = Checker(env)
    limit = 1000
    inside = [(0, -limit), (0, limit), (-limit, 0), (limit, 0),
              (-limit // 2, -limit // 2), (limit // 2, limit // 2)]
    beyond = (0, -limit - 1)
    sets = [SampleSet(ia=a, ib=b, ic=0) for a, b in inside + [beyond]]
    env.adc.values = lambda index, trigger: sets[min(index, len(sets) - 1)]
    await setup_duty(env, period=PERIOD, double=True, OC_LIMIT=limit)

    for index in range(len(inside)):
        trigger = await wait_trigger(env)
        await env.until(trigger + ANSWER_DELAY + 4)
        causes, _ = await env.trip_cause()
        if not checker.check(causes == 0, f"set {inside[index]} tripped with causes {causes:#x}"):
            break

    if not checker.failures:
        trigger = await wait_trigger(env)
        await env.until(trigger + ANSWER_DELAY + 4)
        causes, first = await env.trip_cause()
        checker.equal(causes, 1 << CAUSES["OVERCURRENT"], f"TRIP.CAUSES after {beyond}")
        checker.equal(first, CAUSES["OVERCURRENT"], f"TRIP.FIRST after {beyond}")
    checker.done()


# -----------------------------------------------------------------------------
# Hardware trip and gate cut
# -----------------------------------------------------------------------------

def legs_switched(env, first, last):
    """True when every gate is on in some cycle of the window."""
    high, low, _ = env.gates.trace(first, last)
    return all(((high >> leg) & 1).any() and ((low >> leg) & 1).any() for leg in range(3))


@cocotb.test()
async def hardware_trip_restart(dut):
    """A latched HARDWARE trip is cleared once trip_ni is high again, and the
    gates switch again after the next start."""
    env = await start(dut, 105)
    checker = Checker(env)
    await setup_duty(env, period=PERIOD, double=True)
    await wait_trigger(env)
    await wait_trigger(env)
    await env.wait_cycles(2 * PERIOD)
    checker.check(legs_switched(env, env.cycle - 2 * PERIOD, env.cycle - 1),
                  "a gate never on before the trip")

    await env.trip_pulse(TRIP_FILTER + 10)
    await env.wait_cycles(20)
    causes, first = await env.trip_cause()
    checker.equal(causes, 1 << CAUSES["HARDWARE"], "TRIP.CAUSES after the pulse")
    checker.equal(first, CAUSES["HARDWARE"], "TRIP.FIRST after the pulse")

    checker.check(not await env.write("TRIP_CLEAR", CLEAR_KEY), "clear refused with trip_ni high")
    await env.wait_cycles(2)
    checker.equal(int(dut.state_o.value), RUN_STATE["STOPPED"], "state_o after the clear")
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1))
    await wait_trigger(env)
    await wait_trigger(env)
    await env.wait_cycles(2 * PERIOD)
    checker.check(legs_switched(env, env.cycle - 2 * PERIOD, env.cycle - 1),
                  "a gate never on after the restart")
    checker.done()


@cocotb.test()
async def glitch_release(dut):
    """A trip_ni glitch between two edges cuts an on gate, which comes back
    from the cycle that starts at the third rising edge after the rise."""
    env = await start(dut, 106)
    await setup_duty(env, period=PERIOD, double=True, duty=(64, 128, 192))
    await wait_trigger(env)
    await wait_trigger(env)
    valley = await wait_trigger(env) - 1

    # Leg c (C = 192) is high from count 192 on the way down to 191 on the way up
    glitch = valley + 8
    high, low, _ = env.gates.trace(glitch - 4, glitch - 1)
    if not all((value >> 2) & 1 for value in high):
        raise TestbenchError(f"leg c high gate off before the glitch: {list(high)}")
    await env.trip_pulse(0, at_cycle=glitch, offset_ps=800, length_ps=500)
    await env.until(glitch + 6)
    high, _, _ = env.gates.trace(glitch, glitch + 5)
    expected = [0, 0, 0, 1, 1, 1]
    observed = [int((value >> 2) & 1) for value in high]
    if observed != expected:
        raise TestbenchError(f"leg c high gate in cycles {glitch} to {glitch + 5}: {observed}, "
                             f"expected {expected}")
    causes, _ = await env.trip_cause()
    if causes:
        raise TestbenchError(f"the glitch tripped with causes {causes:#x}")


# -----------------------------------------------------------------------------
# Update datapath against the model
# -----------------------------------------------------------------------------

@cocotb.test()
async def voltage_compares(dut):
    """VOLTAGE mode compare values at angles in every sector equal the update model."""
    env = await start(dut, 107)
    checker = Checker(env)
    vd_ref, vq_ref = 0x0800, 0x1800
    thetas = [(index * 0x2AAB + 0x0800 + index * 0x155) & 0xFFFF for index in range(13)]
    env.adc.values = lambda index, trigger: SampleSet(
        theta=thetas[min(index, len(thetas) - 1)], omega=0)
    config = loop_config("VOLTAGE", vd_ref=vd_ref, vq_ref=vq_ref)
    await run_loop(env, "VOLTAGE", VREF=(vd_ref & 0xFFFF) | (vq_ref << 16))

    for index in range(len(thetas)):
        await wait_trigger(env)
        if index == 0:
            continue
        driven = env.adc.sets[index - 1]
        expected = um.update(env.adc_w, model_samples(env, driven.sample), config)
        for name in ("CMP_A", "CMP_B", "CMP_C"):
            value = getattr(expected, name.lower())
            checker.equal(await env.read_reg(name), value,
                          f"{name} of theta {driven.sample.theta:#06x}")
    checker.done()


@cocotb.test()
async def decouple_off_rounding(dut):
    """CURRENT mode without decoupling adds no feed-forward, seen in VD_CMD
    where u_d lies exactly half an LSB of the register format from a step."""
    env = await start(dut, 108)
    checker = Checker(env)
    references = [1, -1, 3, -5]
    env.adc.values = lambda index, trigger: SampleSet(theta=0x1234, omega=-300)
    config = loop_config("CURRENT", kp_d=2048, lq=0x4000, psi=0x2000)
    await run_loop(env, "CURRENT", KP_D=2048, LQ=0x4000, PSI=0x2000, IREF=references[0] & 0xFFFF)

    for index, reference in enumerate(references):
        trigger = await wait_trigger(env)
        await env.until(trigger + RESULT_WAIT)
        driven = env.adc.sets[-1]
        config.id_ref = reference
        expected = um.update(env.adc_w, model_samples(env, driven.sample), config)
        vd = signed(await env.read_reg("VD_CMD"), 18)
        checker.equal(vd & 0x3FFFF, expected.vd_reg & 0x3FFFF, f"VD_CMD with ID_REF {reference}")
        if index + 1 < len(references):
            await env.write_reg("IREF", references[index + 1] & 0xFFFF)
    checker.done()


@cocotb.test()
async def integrator_saturation(dut):
    """A d integrator driven into its positive limit while the decoupling
    holds u_d inside the voltage limit, against the update model."""
    env = await start(dut, 109)
    checker = Checker(env)
    sample = SampleSet(ia=-2000, ib=2000, ic=0, theta=0, omega=32767)
    env.adc.values = lambda index, trigger: sample
    config = loop_config("CURRENT", decouple=1, ki_d=0xFFFF, id_ref=32767, lq=0xFFFF,
                         offset_a=2000, offset_b=-1750)
    await run_loop(env, "CURRENT", KI_D=0xFFFF, IREF=32767, LQ=0xFFFF, OFFSET_A=2000,
                   OFFSET_B=(-1750) & 0xFFFF, CTRL_EXTRA=ctrl(DECOUPLE=1))

    integrators = um.Integrators()
    saturated = False
    for vd, vq, driven in await results_of_updates(env, 4):
        expected = um.update(env.adc_w, model_samples(env, driven), config, integrators)
        integrators = expected.integrators
        saturated |= integrators.d == (1 << 39) - 1
        checker.equal(vd & 0x3FFFF, expected.vd_reg & 0x3FFFF, "VD_CMD")
        checker.equal(vq & 0x3FFFF, expected.vq_reg & 0x3FFFF, "VQ_CMD")
    checker.check(saturated, "the model integrator never reached its positive limit")
    checker.done()
