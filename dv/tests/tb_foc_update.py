# =============================================================================
# tb_foc_update.py : tks_foc update results against the update model
# =============================================================================

import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import FocEnv, SampleSet, TestbenchError, ctrl, field_get  # noqa: E402
from model.foc import update_model as um  # noqa: E402

LATENCY_MAX = 128
RESULT_WAIT = LATENCY_MAX + 2
ACCESS_CYCLES = 4
MISMATCHES_SHOWN = 20

# Updates of each test per ADC_W, overridden by TKS_FOC_UPDATES for long runs
UPDATES = {12: 150, 10: 60, 16: 60}
SEED = int(os.environ.get("TKS_FOC_UPDATE_SEED", "1"))

RESULT_REGISTERS = ("ID_MEAS", "IQ_MEAS", "VD_CMD", "VQ_CMD", "VDC", "THETA")
COMPARE_REGISTERS = ("CMP_A", "CMP_B", "CMP_C", "CMP_PERIOD")

# Mode and DOUBLE of the segments, each run in turn
SEGMENTS = [(um.MODE_CURRENT, 1), (um.MODE_VOLTAGE, 0), (um.MODE_CURRENT, 0),
            (um.MODE_DUTY, 1), (um.MODE_VOLTAGE, 1), (um.MODE_DUTY, 0)]

# -----------------------------------------------------------------------------
# Register shadow
# -----------------------------------------------------------------------------


def signed16(value):
    return um.to_signed(value & 0xFFFF, 16)


def pack_pair(low, high):
    return (low & 0xFFFF) | ((high & 0xFFFF) << 16)


def config_of(registers):
    """Model configuration from the register values an update copies."""
    control = registers["CTRL"]
    return um.Config(
        mode=field_get("CTRL", control, "MODE"),
        three_phase=field_get("CTRL", control, "THREE_PHASE"),
        decouple=field_get("CTRL", control, "DECOUPLE"),
        double=field_get("CTRL", control, "DOUBLE"),
        period=registers["PERIOD"],
        min_pulse=registers["MIN_PULSE"],
        offset_a=signed16(registers["OFFSET_A"]),
        offset_b=signed16(registers["OFFSET_B"]),
        offset_c=signed16(registers["OFFSET_C"]),
        kp_d=registers["KP_D"], ki_d=registers["KI_D"],
        kp_q=registers["KP_Q"], ki_q=registers["KI_Q"],
        id_ref=signed16(registers["IREF"]), iq_ref=signed16(registers["IREF"] >> 16),
        vd_ref=signed16(registers["VREF"]), vq_ref=signed16(registers["VREF"] >> 16),
        duty_a=registers["DUTY_A"], duty_b=registers["DUTY_B"], duty_c=registers["DUTY_C"],
        ld=registers["LD"], lq=registers["LQ"], psi=registers["PSI"],
        advance=registers["ADVANCE"], mod_limit=registers["MOD_LIMIT"],
    )


RESET_VALUES = {
    "CTRL": 0, "PERIOD": 16650, "MIN_PULSE": 200, "TRIG_DELAY": 0,
    "OFFSET_A": 0, "OFFSET_B": 0, "OFFSET_C": 0, "KP_D": 0, "KI_D": 0, "KP_Q": 0, "KI_Q": 0,
    "IREF": 0, "VREF": 0, "DUTY_A": 0, "DUTY_B": 0, "DUTY_C": 0, "LD": 0, "LQ": 0, "PSI": 0,
    "ADVANCE": 0x1800, "MOD_LIMIT": 37837,
}

# -----------------------------------------------------------------------------
# Random operating points
# -----------------------------------------------------------------------------


class Stimulus:
    """Random register changes and sample sets of one run."""

    def __init__(self, adc_w, three_phase, rng):
        self.adc_w = adc_w
        self.three_phase = three_phase
        self.rng = rng
        # An even minimum pulse in one run puts duty values exactly on the
        # rounding point of the minimum-pulse rule
        self.min_pulse = int(rng.integers(0, 128)) if three_phase else 2 * int(rng.integers(1, 64))
        self.trig_delay = int(rng.integers(0, 24))
        self.answer_delay = int(rng.integers(2, 24))

    def chance(self, probability):
        return self.rng.random() < probability

    def uniform(self, low, high):
        return int(self.rng.integers(low, high, endpoint=True))

    def period(self):
        draw = self.rng.random()
        if draw < 0.6:
            return self.uniform(256, 700)
        if draw < 0.9:
            return self.uniform(700, 3000)
        if draw < 0.98:
            return self.uniform(3000, 20000)
        return self.uniform(20000, 0xFFFF)

    def gain(self, typical):
        return self.uniform(0, 0xFFFF) if self.chance(0.1) else self.uniform(0, typical)

    def reference(self):
        return self.uniform(-32768, 32767) if self.chance(0.2) else self.uniform(-16384, 16384)

    def duty(self, period):
        pulse = self.min_pulse
        near = [0, 1, pulse // 2 - 1, pulse // 2, pulse - 1, pulse, period - pulse,
                period - pulse // 2, period - pulse // 2 + 1, period - 1, period, period + 1]
        if self.chance(0.4):
            return int(np.clip(self.rng.choice(near), 0, 0xFFFF))
        return self.uniform(0, min(period + 100, 0xFFFF))

    def offset(self):
        if self.chance(0.05):
            return self.uniform(-32768, 32767)
        span = 1 << (self.adc_w - 2)
        return self.uniform(-span, span)

    def changes(self, registers, control):
        """Register writes for the next update, CTRL given by the segment."""
        writes = {}
        if control != registers["CTRL"]:
            writes["CTRL"] = control
        period = registers["PERIOD"]
        if self.chance(0.3):
            period = self.period()
            writes["PERIOD"] = period
        if self.chance(0.3):
            writes["IREF"] = pack_pair(self.reference(), self.reference())
        if self.chance(0.5):
            writes["VREF"] = pack_pair(self.reference(), self.reference())
        if self.chance(0.2):
            writes["KP_D"] = self.gain(0x4000)
            writes["KP_Q"] = self.gain(0x4000)
        if self.chance(0.2):
            writes["KI_D"] = self.gain(0x1000)
            writes["KI_Q"] = self.gain(0x1000)
        if self.chance(0.2):
            writes["MOD_LIMIT"] = 37837 if self.chance(0.3) else self.uniform(0, 0xFFFF)
        if self.chance(0.2):
            writes["ADVANCE"] = self.uniform(0, 0xFFFF)
        if self.chance(0.15):
            writes["LD"] = self.gain(0x2000)
            writes["LQ"] = self.gain(0x2000)
            writes["PSI"] = self.gain(0x2000)
        if self.chance(0.5):
            for name in ("DUTY_A", "DUTY_B", "DUTY_C"):
                writes[name] = self.duty(period)
        if self.chance(0.15):
            for name in ("OFFSET_A", "OFFSET_B", "OFFSET_C"):
                writes[name] = self.offset() & 0xFFFF
        return writes

    def sample_set(self, registers):
        """A set that trips nothing: every trimmed current, the reconstructed
        one and the phase sum within the 16-bit limits at their reset values."""
        half = 1 << (self.adc_w - 1)
        config = config_of(registers)
        while True:
            ia, ib, ic = (self.uniform(-half, half - 1) for _ in range(3))
            if self.three_phase and self.chance(0.7):
                ic = int(np.clip(-(ia + ib) + self.uniform(-half // 8, half // 8), -half,
                                 half - 1))
            samples = um.SampleSet(ia=ia, ib=ib, ic=ic)
            currents = um.trimmed_currents(self.adc_w, samples, config)
            if max(abs(value) for value in currents) <= 0xFFFF and abs(sum(currents)) <= 0xFFFF:
                break
        if self.chance(0.05):
            vdc = self.uniform(0, 3)
        elif self.chance(0.15):
            vdc = self.uniform(0, 2 * half - 1)
        else:
            vdc = self.uniform(half, 2 * half - 1)
        return SampleSet(ia=ia, ib=ib, ic=ic, vdc=vdc, theta=self.uniform(0, 0xFFFF),
                         omega=self.uniform(-32768, 32767), pos_valid=1)


# -----------------------------------------------------------------------------
# Carrier timeline
# -----------------------------------------------------------------------------


@dataclass
class Carrier:
    """Update points as the datasheet's loading rules give them."""

    point: int
    valley: bool
    period: int
    double: int
    active: tuple = None

    def advance_to_next(self, pending):
        """Move to the next update point, where the pending set (cmp_a, cmp_b,
        cmp_c, period, double) is offered; returns whether it loads."""
        self.point += self.period if self.double else 2 * self.period
        self.valley = not self.valley if self.double else True
        matches = (pending[3], pending[4]) == (self.period, self.double)
        loads = self.valley or matches
        if loads:
            self.active = pending
            if self.valley:
                self.period, self.double = pending[3], pending[4]
        return loads


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------


def expected_words(result):
    return {
        "ID_MEAS": result.id_reg & 0xFFFF_FFFF,
        "IQ_MEAS": result.iq_reg & 0xFFFF_FFFF,
        "VD_CMD": result.vd_reg & 0xFFFF_FFFF,
        "VQ_CMD": result.vq_reg & 0xFFFF_FFFF,
        "VDC": result.vdc,
        "THETA": result.theta_adv,
    }


def compare_words(active):
    cmp_a, cmp_b, cmp_c, period, double = active
    return {"CMP_A": cmp_a, "CMP_B": cmp_b, "CMP_C": cmp_c,
            "CMP_PERIOD": period | (double << 16)}


def describe(index, samples, config, integrators):
    fields = ", ".join(f"{name}={value}" for name, value in vars(config).items())
    return (f"update {index}: ia={samples.ia} ib={samples.ib} ic={samples.ic} "
            f"vdc={samples.vdc} theta={samples.theta} omega={samples.omega} "
            f"integrators=({integrators.d}, {integrators.q}) {fields}")


async def write_before(env, pending, registers, deadline):
    """Write pending registers while each can complete before the deadline cycle."""
    for name in list(pending):
        if env.cycle + ACCESS_CYCLES > deadline:
            break
        await env.write_reg(name, pending[name])
        if env.accesses[-1].cycle > deadline:
            raise TestbenchError(f"write of {name} completed in cycle {env.accesses[-1].cycle}, "
                                 f"after the deadline {deadline}")
        registers[name] = pending.pop(name)


async def run_updates(dut, three_phase, seed):
    adc_w = len(dut.adc_ia_i)
    count = int(os.environ.get("TKS_FOC_UPDATES", "0")) or UPDATES.get(adc_w, 60)
    rng = np.random.default_rng([seed, adc_w, three_phase])
    stimulus = Stimulus(adc_w, three_phase, rng)
    env = FocEnv(dut, seed=seed)
    await env.start()

    # Static settings and the first operating point, written while STOPPED
    registers = dict(RESET_VALUES)
    segment = 0
    mode, double = SEGMENTS[segment]
    control = ctrl(ENABLE=1, MODE=mode, DOUBLE=double, THREE_PHASE=three_phase,
                   DECOUPLE=int(rng.integers(0, 2)))
    setup = {"MIN_PULSE": stimulus.min_pulse, "TRIG_DELAY": stimulus.trig_delay}
    setup.update(stimulus.changes(registers, registers["CTRL"]))
    setup["PERIOD"] = stimulus.period()
    for name, value in setup.items():
        await env.write_reg(name, value)
        registers[name] = value

    sent = {}

    def answer(index, trigger):
        sent[index] = stimulus.sample_set(registers)
        return sent[index]

    env.adc.values = answer
    env.adc.delay = stimulus.answer_delay
    await env.write_reg("CTRL", control)
    registers["CTRL"] = control

    # The block starts at the next valley of the reset carrier
    await RisingEdge(dut.adc_trig_o)
    await env.wait_cycles(1)
    first_point = env.adc.triggers[0] - stimulus.trig_delay - 1
    carrier = Carrier(first_point, True, registers["PERIOD"],
                      field_get("CTRL", registers["CTRL"], "DOUBLE"))
    dut._log.info(f"ADC_W {adc_w}, THREE_PHASE {three_phase}: {count} updates, MIN_PULSE "
                  f"{stimulus.min_pulse}, TRIG_DELAY {stimulus.trig_delay}, answer after "
                  f"{stimulus.answer_delay} cycles, first update point in cycle {first_point}")

    integrators = um.Integrators()
    previous_mode = None
    segment_left = int(rng.integers(6, 25))
    pending_writes = {}
    mismatches = []
    loaded_count = 0
    modes_seen = set()
    held_seen = 0

    for index in range(count):
        config = config_of(registers)
        arrival = carrier.point + stimulus.trig_delay + 1 + stimulus.answer_delay
        await env.until(arrival + RESULT_WAIT)

        # The sample set of this update
        if len(env.adc.sets) <= index or env.adc.sets[index].cycle != arrival:
            seen = env.adc.sets[index].cycle if len(env.adc.sets) > index else None
            raise TestbenchError(f"update {index}: sample set expected in cycle {arrival}, "
                                 f"driven in {seen}; triggers {env.adc.triggers[-3:]}")
        driven = sent[index]
        samples = um.SampleSet(ia=driven.ia, ib=driven.ib, ic=driven.ic, vdc=driven.vdc,
                               theta=driven.theta, omega=driven.omega)

        # Model of the update
        if config.mode != um.MODE_CURRENT or previous_mode != um.MODE_CURRENT:
            integrators = um.Integrators()
        start_integrators = integrators
        result = um.update(adc_w, samples, config, integrators)
        integrators = result.integrators
        previous_mode = config.mode
        modes_seen.add((config.mode, config.double, config.decouple))
        if config.mode == um.MODE_CURRENT and (result.trace["held_d"] or result.trace["held_q"]):
            held_seen += 1

        # Results in the registers
        observed = {}
        for name in RESULT_REGISTERS:
            observed[name] = await env.read_reg(name)
        observed["COUNT_UPDATES"] = await env.read_reg("COUNT_UPDATES")
        expected = expected_words(result)
        expected["COUNT_UPDATES"] = index + 1

        # Active set, loaded at this update's own update point
        if carrier.active is not None:
            for name in COMPARE_REGISTERS:
                observed[name] = await env.read_reg(name)
            expected.update(compare_words(carrier.active))
        next_point_time = carrier.point + (carrier.period if carrier.double
                                           else 2 * carrier.period)
        if env.cycle >= next_point_time:
            raise TestbenchError(f"update {index}: reads ran to cycle {env.cycle}, past the "
                                 f"next update point {next_point_time}")

        wrong = {name: (expected[name], observed[name]) for name in expected
                 if expected[name] != observed[name]}
        if wrong:
            text = ", ".join(f"{name} expected {value[0]:#x} observed {value[1]:#x}"
                             for name, value in wrong.items())
            mismatches.append(f"{describe(index, samples, config, start_integrators)}: {text}")
            if len(mismatches) <= MISMATCHES_SHOWN:
                dut._log.error(mismatches[-1])

        # Next update point and whether this update's set loads there
        pending_set = (result.cmp_a, result.cmp_b, result.cmp_c, config.period, config.double)
        loaded_count += carrier.advance_to_next(pending_set)

        # Registers of the next update
        segment_left -= 1
        if segment_left == 0:
            segment = (segment + 1) % len(SEGMENTS)
            segment_left = int(rng.integers(6, 25))
        mode, double = SEGMENTS[segment]
        decouple = field_get("CTRL", registers["CTRL"], "DECOUPLE")
        if rng.random() < 0.1:
            decouple ^= 1
        control = ctrl(ENABLE=1, MODE=mode, DOUBLE=double, THREE_PHASE=three_phase,
                       DECOUPLE=decouple)
        # The writes complete after this update's copy in cycle a + 2 and by
        # cycle u - 2 of the next update point u, so that the next update
        # copies them and takes its mode from CTRL. What does not fit waits.
        pending_writes.update(stimulus.changes(registers, control))
        await write_before(env, pending_writes, registers, carrier.point - 2)

        if index % 50 == 49:
            dut._log.info(f"{index + 1} updates, {len(mismatches)} mismatches")

    # Nothing dropped, late or tripped
    trip = await env.read_reg("TRIP")
    late = await env.read_reg("COUNT_LATE")
    dropped = await env.read_reg("COUNT_DROPPED")
    status = await env.read_reg("STATUS")

    dut._log.info(f"{count} updates checked, {loaded_count} sets loaded, {held_seen} CURRENT "
                  f"updates with an axis held, modes (MODE, DOUBLE, DECOUPLE) "
                  f"{sorted(modes_seen)}, {len(mismatches)} mismatches")
    assert trip == 0, f"TRIP {trip:#x}"
    assert late == 0 and dropped == 0, f"COUNT_LATE {late}, COUNT_DROPPED {dropped}"
    assert field_get("STATUS", status, "STATE") == 1, f"STATUS {status:#x}"
    assert not mismatches, f"{len(mismatches)} of {count} updates differ, first: {mismatches[0]}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def updates_two_phase(dut):
    """Random updates in every mode with the third current reconstructed."""
    await run_updates(dut, 0, SEED)


@cocotb.test()
async def updates_three_phase(dut):
    """Random updates in every mode with three measured currents."""
    await run_updates(dut, 1, SEED + 1)
