# =============================================================================
# tb_foc_modes.py : operating modes, run states and request ordering of tks_foc
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from foc_env import CLEAR_KEY, FocEnv, SampleSet, ctrl  # noqa: E402
from model.foc import update_model as um  # noqa: E402
from tb_foc_budget import (RegisterLog, all_off_from, busy_latency, load_case,  # noqa: E402
                           next_trigger, status_after_sets)
from tb_foc_regs import (RESET_PERIOD, RUNNING, STOPPED, TRIPPED, Checker,  # noqa: E402
                         software_trip, start_running, wait_state)

MODES = {"CURRENT": 0, "VOLTAGE": 1, "DUTY": 2}
PERIOD = 1000
DELAY = 30
RESULTS = ["ID_MEAS", "IQ_MEAS", "VD_CMD", "VQ_CMD", "VDC", "THETA"]
COMPARES = ["CMP_A", "CMP_B", "CMP_C", "CMP_PERIOD"]


def signed(value, width):
    return um.to_signed(value & ((1 << width) - 1), width)


class ModeBench:
    """Sample sets, register writes and the expected result of every update."""

    def __init__(self, env, period=PERIOD, double=1):
        self.env = env
        self.rng = env.rng
        self.adc_w = env.adc_w
        self.period = period
        self.double = double
        self.log = None
        self.points = []
        self.sets = []
        self.integrators = um.Integrators()
        self.last_current = None
        self.checker = Checker(env)
        self.delays = {}
        self.values = {}

    async def start(self, mode="CURRENT", **registers):
        rng = self.rng
        values = {
            "KP_D": rng.randrange(1 << 14), "KI_D": rng.randrange(1 << 12),
            "KP_Q": rng.randrange(1 << 14), "KI_Q": rng.randrange(1 << 12),
            "IREF": rng.getrandbits(32) & 0x3FFF_3FFF, "VREF": rng.getrandbits(32) & 0x1FFF_1FFF,
            "DUTY_A": rng.randrange(PERIOD), "DUTY_B": rng.randrange(PERIOD),
            "DUTY_C": rng.randrange(PERIOD), "LD": rng.randrange(1 << 10),
            "LQ": rng.randrange(1 << 10), "PSI": rng.randrange(1 << 10), "ADVANCE": 0x1800,
            "MOD_LIMIT": 37837, "DEADTIME": 20, "MIN_PULSE": 40, "TRIG_DELAY": 0,
        }
        values.update(registers)
        control = ctrl(ENABLE=1, MODE=mode, DOUBLE=self.double, THREE_PHASE=1, DECOUPLE=1)
        self.log = RegisterLog(self.env, CTRL=control, PERIOD=self.period, **values)
        self.env.adc.delay = self.delay
        self.env.adc.values = self.sample
        running = await start_running(self.env, mode, period=self.period, double=self.double,
                                      extra=ctrl(THREE_PHASE=1, DECOUPLE=1), **values)
        self.points.append(running)
        return running

    def delay(self, trigger):
        point = trigger - 1 - self.log.at("TRIG_DELAY", trigger)
        if not self.points or self.points[-1] != point:
            self.points.append(point)
        return self.delays.pop(len(self.env.adc.triggers) - 1, DELAY)

    def sample(self, index, trigger):
        full = 1 << (self.adc_w - 1)
        rng = self.rng
        sample = self.values.pop(index, None) or SampleSet(
            rng.randrange(-full // 2, full // 2), rng.randrange(-full // 2, full // 2),
            rng.randrange(-full // 2, full // 2), rng.randrange(full, 2 * full),
            rng.randrange(1 << 16), rng.randrange(-(1 << 15), 1 << 15), 1)
        return sample

    # Expected results

    def effective_mode(self, cycle):
        points = [point for point in self.points if point <= cycle]
        return (self.log.at("CTRL", points[-1] - 1) >> 1) & 3

    def expected(self, driven):
        """Model result of a set that started an update."""
        arrival = driven.cycle
        copy = arrival + 2
        mode = self.effective_mode(copy)
        at = lambda name: self.log.at(name, copy)  # noqa: E731
        control = at("CTRL")
        config = um.Config(
            mode=mode, three_phase=(control >> 4) & 1, decouple=(control >> 5) & 1,
            double=(control >> 3) & 1, period=at("PERIOD"), min_pulse=at("MIN_PULSE"),
            kp_d=at("KP_D"), ki_d=at("KI_D"), kp_q=at("KP_Q"), ki_q=at("KI_Q"),
            id_ref=signed(at("IREF"), 16), iq_ref=signed(at("IREF") >> 16, 16),
            vd_ref=signed(at("VREF"), 16), vq_ref=signed(at("VREF") >> 16, 16),
            duty_a=at("DUTY_A"), duty_b=at("DUTY_B"), duty_c=at("DUTY_C"),
            ld=at("LD"), lq=at("LQ"), psi=at("PSI"), advance=at("ADVANCE"),
            mod_limit=at("MOD_LIMIT"))
        sample = driven.sample
        samples = um.SampleSet(signed(sample.ia, self.adc_w), signed(sample.ib, self.adc_w),
                               signed(sample.ic, self.adc_w), sample.vdc, sample.theta,
                               signed(sample.omega, 16))

        # Integrators are zero after any point with another mode in effect
        integrators = um.Integrators()
        if mode == MODES["CURRENT"] and self.last_current is not None:
            previous = self.last_current
            between = [point for point in self.points if previous < point <= copy]
            if all(self.effective_mode(point) == MODES["CURRENT"] for point in between):
                integrators = self.integrators
        result = um.update(self.adc_w, samples, config, integrators)
        if mode == MODES["CURRENT"]:
            self.integrators = result.integrators
            self.last_current = copy
        else:
            self.last_current = None
        return result, mode

    def clear_integrators(self):
        self.last_current = None

    async def check_results(self, result, label):
        """Compare the update registers with one expected result."""
        env = self.env
        expected = {"ID_MEAS": result.id_reg, "IQ_MEAS": result.iq_reg, "VD_CMD": result.vd_reg,
                    "VQ_CMD": result.vq_reg, "VDC": result.vdc, "THETA": result.theta_adv}
        for name in RESULTS:
            data = await env.read_reg(name)
            value = expected[name] & 0xFFFF_FFFF
            self.checker.check(data == value, f"{label}: {name} {data:#x}, expected {value:#x}")

    async def check_compares(self, result, label):
        env = self.env
        expected = {"CMP_A": result.cmp_a, "CMP_B": result.cmp_b, "CMP_C": result.cmp_c,
                    "CMP_PERIOD": result.period | (result.double << 16)}
        for name in COMPARES:
            data = await env.read_reg(name)
            self.checker.check(data == expected[name], f"{label}: {name} {data}, expected "
                                                       f"{expected[name]}")

    def answered(self):
        return [driven for driven in self.env.adc.sets if driven.kind == "answer"]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def every_mode_running(dut):
    """Each mode and each change between two modes while running."""
    env = FocEnv(dut, seed=21)
    await env.start()
    bench = ModeBench(env)
    await bench.start("CURRENT")
    checker = bench.checker
    sequence = ["CURRENT", "VOLTAGE", "DUTY", "CURRENT", "DUTY", "VOLTAGE", "CURRENT"]
    done = 0
    for section, mode in enumerate(sequence):
        for step in range(5):
            trigger = await next_trigger(env)
            sets = bench.answered()
            # Every set before this trigger has completed its update and been loaded
            while done < len(sets) and sets[done].cycle < trigger:
                result, effective = bench.expected(sets[done])
                done += 1
            if done:
                label = f"{mode} update {done - 1}"
                checker.check(effective == MODES[mode], f"{label}: model mode {effective}")
                await bench.check_results(result, label)
                await bench.check_compares(result, label)
                status = await env.read_reg("STATUS")
                effective = bench.effective_mode(env.cycle - 1)
                checker.check((status >> 2) & 3 == effective,
                              f"{label}: STATUS.MODE {(status >> 2) & 3}, expected {effective}")
            if step == 3 and section + 1 < len(sequence):
                control = bench.log.at("CTRL", env.cycle + 200)
                control = (control & ~0x6) | (MODES[sequence[section + 1]] << 1)
                await bench.log.write_at("CTRL", control, trigger + 300)
    checker.check(int(dut.state_o.value) == RUNNING, "block left RUNNING")
    checker.done()


@cocotb.test()
async def mode_change_in_flight(dut):
    """A set arriving 50 cycles before the point at which the mode changes."""
    env = FocEnv(dut, seed=22)
    await env.start()
    bench = ModeBench(env)
    await bench.start("CURRENT")
    checker = bench.checker
    done = 0
    for old, new in (("CURRENT", "VOLTAGE"), ("VOLTAGE", "DUTY"), ("DUTY", "CURRENT"),
                     ("CURRENT", "DUTY"), ("DUTY", "VOLTAGE"), ("VOLTAGE", "CURRENT")):
        for _ in range(2):
            await next_trigger(env)
        await env.wait_cycles(1)
        # The next trigger's set arrives 50 cycles before the following point
        index = len(env.adc.triggers)
        bench.delays[index] = PERIOD - 1 - 50
        bench.delays[index + 1] = 200
        trigger = await next_trigger(env)
        point = trigger - 1 + PERIOD
        control = (bench.log.at("CTRL", trigger) & ~0x6) | (MODES[new] << 1)
        await bench.log.write_at("CTRL", control, trigger + 300)
        await env.until(point + 60)
        sets = bench.answered()
        while done < len(sets):
            result, effective = bench.expected(sets[done])
            done += 1
        label = f"{old} to {new} in flight"
        checker.check(effective == MODES[old], f"{label}: model mode {effective}")
        await bench.check_results(result, label)
        events = await env.read_reg("EVENTS")
        checker.check(events & 0x4, f"{label}: LATE not set")
        await env.write_reg("EVENTS", 0xF)

        # The next set runs in the new mode
        await env.until(point + 400)
        sets = bench.answered()
        while done < len(sets):
            result, effective = bench.expected(sets[done])
            done += 1
        checker.check(effective == MODES[new], f"{label}: next set in mode {effective}")
        await bench.check_results(result, f"{label}, next set")
    checker.check(int(dut.state_o.value) == RUNNING, "block left RUNNING")
    checker.done()


@cocotb.test()
async def integrators_cleared_on_trip(dut):
    env = FocEnv(dut, seed=23)
    await env.start()
    bench = ModeBench(env)
    zero = SampleSet(0, 0, 0, 3 << (env.adc_w - 2), 0, 0, 1)
    bench.sample = lambda index, trigger: zero
    await bench.start("CURRENT", IREF=0x0800_0400, KI_D=4000, KI_Q=4000)
    checker = bench.checker
    for _ in range(6):
        await next_trigger(env)
    await software_trip(env)
    tripped = env.cycle
    for driven in bench.answered():
        bench.expected(driven)
    bench.clear_integrators()
    await env.wait_cycles(4)
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await bench.log.write_at("CTRL", bench.log.at("CTRL", 0), env.cycle + 4)
    await wait_state(env, RUNNING, 3 * PERIOD)
    trigger = await next_trigger(env)
    await env.until(trigger + DELAY + 130)
    after = [driven for driven in bench.answered() if driven.cycle > tripped]
    result, _ = bench.expected(after[0])
    await bench.check_results(result, "first update after a trip")
    checker.done()


@cocotb.test()
async def enable_at_points(dut):
    env = FocEnv(dut, seed=24)
    await env.start()
    checker = Checker(env)

    # From reset the valleys are 2 x 16650 cycles apart, starting at the first cycle
    await env.wait_cycles(5)
    await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=1))
    written = env.accesses[-1].cycle
    running = await wait_state(env, RUNNING, 2 * RESET_PERIOD + 10)
    span = 2 * RESET_PERIOD
    expected = env.reset_cycle + span * -(-(written + 2 - env.reset_cycle) // span)
    checker.check(running == expected, f"ENABLE in cycle {written}: RUNNING from {running}, "
                                       f"expected the valley {expected}")

    for double in (1, 0):
        await env.write_reg("CTRL", ctrl(ENABLE=0, MODE="DUTY", DOUBLE=double))
        await wait_state(env, STOPPED, 4 * RESET_PERIOD)
        await env.configure(DEADTIME=20, MIN_PULSE=40, DUTY_A=300, DUTY_B=500, DUTY_C=700)
        valley = await start_running(env, "DUTY", period=PERIOD, double=double)
        for _ in range(3):
            trigger = await next_trigger(env)
        point = trigger - 1
        period = PERIOD if double else 2 * PERIOD
        for offset in (period - 2, period - 1, period // 2):
            await env.write_at("CTRL", ctrl(ENABLE=0, MODE="DUTY", DOUBLE=double),
                               point + offset)
            stopped = await wait_state(env, STOPPED, 3 * PERIOD)
            target = point + period * (1 + (offset + 2 > period))
            checker.check(stopped == target, f"DOUBLE {double}: ENABLE cleared in cycle "
                                             f"{point + offset}, STOPPED from {stopped}, "
                                             f"expected {target}")
            await env.wait_cycles(40)
            off = all_off_from(env, stopped, stopped + 30)
            checker.check(off is not None and off <= stopped + 2,
                          f"gates not off by cycle {stopped + 2} after the stop")

            # ENABLE again starts at a valley
            await env.write_reg("CTRL", ctrl(ENABLE=1, MODE="DUTY", DOUBLE=double))
            written = env.accesses[-1].cycle
            running = await wait_state(env, RUNNING, 3 * 2 * PERIOD)
            span = 2 * PERIOD
            expected = valley + span * -(-(written + 2 - valley) // span)
            checker.check(running == expected, f"ENABLE in cycle {written}: RUNNING from "
                                               f"{running}, expected {expected}")
            for _ in range(2):
                trigger = await next_trigger(env)
            point = trigger - 1

    # A trip cause in the cycle of an ENABLE write wins
    await env.write_reg("CTRL", ctrl(MODE="DUTY"))
    await wait_state(env, STOPPED, 3 * PERIOD)
    await env.write_reg("TRIP_FILTER", 4)
    fall = env.cycle + 10
    task = env.trip_pulse(30, at_cycle=fall, offset_ps=1)
    latency = await wait_state(env, TRIPPED, 60) - fall
    await task
    await env.wait_cycles(8)
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    fall = env.cycle + 10
    task = env.trip_pulse(30, at_cycle=fall, offset_ps=1)
    await env.write_at("CTRL", ctrl(ENABLE=1, MODE="DUTY"), fall + latency - 1)
    await task
    await env.wait_cycles(8)
    control = await env.read_reg("CTRL")
    checker.check(int(dut.state_o.value) == TRIPPED and control & 1 == 0,
                  f"ENABLE written with the trip cause: state {int(dut.state_o.value)}, "
                  f"CTRL {control:#x}")
    checker.done()


@cocotb.test()
async def register_copy(dut):
    """Writes completing in cycles a + 1 and a + 2 of the update's sample set."""
    env = FocEnv(dut, seed=25)
    await env.start()
    bench = ModeBench(env)
    await bench.start("VOLTAGE")
    checker = bench.checker
    done = 0
    cases = [("VREF", 0x0800_F800, 1), ("VREF", 0x0400_0C00, 2), ("PERIOD", 1200, 1),
             ("PERIOD", 1000, 2), ("VREF", 0xF000_0200, 1)]
    for name, value, offset in cases:
        for _ in range(2):
            trigger = await next_trigger(env)
        arrival = trigger + DELAY
        await bench.log.write_at(name, value, arrival + offset)
        await env.until(arrival + 130)
        sets = bench.answered()
        while done < len(sets):
            result, _ = bench.expected(sets[done])
            done += 1
        label = f"{name} written in cycle a + {offset}"
        used = (result.period if name == "PERIOD" else None)
        await bench.check_results(result, label)
        if name == "PERIOD":
            checker.check((used == value) == (offset == 1), f"{label}: model period {used}")
    checker.check(int(dut.state_o.value) == RUNNING, "block left RUNNING")
    checker.done()


@cocotb.test()
async def late_stray_overrun(dut):
    env = FocEnv(dut, seed=26)
    await env.start()
    bench = ModeBench(env)
    await bench.start("VOLTAGE", OC_LIMIT=1 << (env.adc_w - 2))
    checker = bench.checker
    full = 1 << (env.adc_w - 1)
    big = SampleSet(3 * full // 4, 0, -3 * full // 4, full, 0, 0, 1)
    small = SampleSet(10, -5, -5, full, 0, 0, 1)

    # STRAY while RUNNING: counted, no update, checked
    trigger = await next_trigger(env)
    await env.until(trigger + DELAY + 120)
    await env.write_reg("COUNT_UPDATES", 0)
    await env.write_reg("COUNT_DROPPED", 0)
    await env.write_reg("EVENTS", 0xF)
    trigger = await next_trigger(env)
    env.adc.stray(trigger + DELAY + 200, small)
    await env.until(trigger + DELAY + 400)
    updates = await env.read_reg("COUNT_UPDATES")
    dropped = await env.read_reg("COUNT_DROPPED")
    events = await env.read_reg("EVENTS")
    checker.check((updates, dropped, events & 3) == (1, 1, 1),
                  f"stray while RUNNING: updates {updates}, dropped {dropped}, "
                  f"EVENTS {events:#x}")
    trigger = await next_trigger(env)
    env.adc.stray(trigger + DELAY + 200, big)
    await env.wait_cycles(DELAY + 210)
    causes, first = await env.trip_cause()
    checker.check(int(dut.state_o.value) == TRIPPED and first == 1,
                  f"over-current in a stray set: state {int(dut.state_o.value)}, first {first}")

    # Over-current in a stray set while STOPPED is not checked
    await env.write_reg("TRIP_CLEAR", CLEAR_KEY)
    await env.wait_cycles(2)
    env.adc.stray(env.cycle + 5, big)
    await env.wait_cycles(20)
    checker.check(int(dut.state_o.value) == STOPPED, "stray set checked while STOPPED")

    # OVERRUN: a late answer and the next trigger's early one
    bench.points = []
    await bench.log.write_at("CTRL", bench.log.at("CTRL", 0), env.cycle + 4)
    await wait_state(env, RUNNING, 3 * PERIOD)
    bench.points.append(env.cycle)
    for _ in range(2):
        await next_trigger(env)
    await env.write_reg("COUNT_UPDATES", 0)
    await env.write_reg("COUNT_DROPPED", 0)
    await env.write_reg("EVENTS", 0xF)
    index = len(env.adc.triggers)
    bench.delays[index] = PERIOD - 10
    bench.delays[index + 1] = 5
    bench.values[index + 1] = small
    await next_trigger(env)
    await next_trigger(env)
    await next_trigger(env)
    await env.wait_cycles(DELAY + 200)
    updates = await env.read_reg("COUNT_UPDATES")
    dropped = await env.read_reg("COUNT_DROPPED")
    events = await env.read_reg("EVENTS")
    checker.check(dropped == 1 and events & 2 and int(dut.state_o.value) == RUNNING,
                  f"overrun: updates {updates}, dropped {dropped}, EVENTS {events:#x}, state "
                  f"{int(dut.state_o.value)}")
    index = len(env.adc.triggers)
    bench.delays[index] = PERIOD - 10
    bench.delays[index + 1] = 5
    bench.values[index + 1] = big
    await next_trigger(env)
    await next_trigger(env)
    await env.wait_cycles(40)
    causes, first = await env.trip_cause()
    checker.check(int(dut.state_o.value) == TRIPPED and first == 1,
                  f"over-current in an OVERRUN set: state {int(dut.state_o.value)}, "
                  f"first {first}")
    checker.done()


@cocotb.test()
async def late_row(dut):
    """A set complete in the cycle of an update point waits for the next one."""
    env = FocEnv(dut, seed=27)
    await env.start()
    checker = Checker(env)
    env.adc.delay = DELAY
    await start_running(env, "DUTY", period=PERIOD, double=1, DEADTIME=20, MIN_PULSE=40)
    latency = busy_latency(await status_after_sets(env, DELAY, count=1))
    checker.check(latency is not None, "no update completed")
    for lead, value in ((latency, 500), (latency + 1, 600)):
        before, at_point, following, late = await load_case(env, PERIOD, DELAY, lead, value)
        expected = (before, 1) if lead == latency else (value, 0)
        checker.check((at_point, late) == expected and following == value,
                      f"set complete {latency - lead} cycles after the point: CMP_A "
                      f"{before}, {at_point}, {following}, COUNT_LATE {late}")
    checker.done()
