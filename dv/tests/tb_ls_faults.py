# =============================================================================
# tb_ls_faults.py : fault campaign of the lockstep top with the fault-free oracle
# =============================================================================

import os
import random
from collections import Counter

import cocotb

from ls_env import (FATAL, GROUP_AUX, GROUP_DATA, GROUP_FETCH, GROUP_NAMES, GROUP_RETIRE,
                    LEAD, REG, TRAIL, BusConfig, LockstepEnv)
from model.lockstep import core, progen

CAMPAIGN_SEEDS = [int(seed, 0) for seed in os.environ.get(
    "TKS_LS_FAULT_SEEDS", ",".join(hex(0xF1 + number) for number in range(16))).split(",")]
LONG_SEEDS = [int(seed, 0) for seed in os.environ.get(
    "TKS_LS_LONG_SEEDS", "0x10A,0x10B,0x10C,0x10D,0x10E,0x10F").split(",")]
# Runs per group and core in the flip and INJECT tests
REPEATS = 2
BLOCKS = 16
# Without device reads no flag can be fatal DEVICE_READ
NO_DEVICE_READS = {"device": 0, "interrupt": 0, "aux": 0, "load_error": 0}
GROUPS = (GROUP_FETCH, GROUP_DATA, GROUP_RETIRE, GROUP_AUX)
CORES = (LEAD, TRAIL)


def nstate_of(dut):
    return 1 << len(dut.lead_retire_index_i)


def small_program(dut, seed, blocks=BLOCKS):
    # Fewer device blocks than the fault-free runs, so most flags find no device
    # read in flight and roll back
    return progen.random_program(seed, nstate_of(dut), blocks=blocks, irq_width=len(dut.irq_i),
                                 aux_width=len(dut.aux_i), weights={"device": 2})


def buses(seed):
    draw = random.Random(seed)
    return (BusConfig(draw.choice((1.0, 0.7, 0.4, 0.25)), (1, draw.choice((1, 3, 6, 12)))),
            BusConfig(draw.choice((1.0, 0.7, 0.4, 0.25)), (1, draw.choice((1, 3, 6, 12)))))


async def started(dut, program, seed, **options):
    """Environment started and run up to the first RUN step."""
    fetch_bus, data_bus = buses(seed)
    options.setdefault("fetch_bus", fetch_bus)
    options.setdefault("data_bus", data_bus)
    start = {key: options.pop(key) for key in ("ctrl", "retry") if key in options}
    env = LockstepEnv(dut, program, seed=seed, **options)
    await env.start(**start)
    await env.run(until=lambda env: env.step == "RUN")
    return env


def instruction_count(env):
    return len(env.reference().retired)


def label(core_number, group):
    return f"{('lead', 'trail')[core_number]} {GROUP_NAMES[group]}"


async def expect_recovery(env, name, rollbacks=1, device_read=True):
    """Run to the end and check the oracle; a fatal DEVICE_READ passes when a released
    device read was waiting for its compare at the flag (device_read set)."""
    result = await env.run()
    result.outcome = "recovered"
    if result.fatal:
        cause = await env.fatal_cause()
        names = {code: text for text, code in FATAL.items()}
        flag = next(cycle for cycle, step in reversed(result.steps) if step == "FATAL") - 1
        if device_read and cause == FATAL["DEVICE_READ"] and env.device_read_in_flight(flag):
            env.check_prefix(result)
            result.outcome = "device_read"
            env.dut._log.info("%s: fatal DEVICE_READ with a released device read in flight "
                              "at the flag, cycle %d", name, flag)
            return result
        raise AssertionError(f"{name}: fatal {names.get(cause, cause)} at cycle "
                             f"{flag + 1}, steps {env.steps[-6:]}")
    env.check_oracle(result)
    assert result.rollbacks >= rollbacks, \
        f"{name}: {result.rollbacks} rollbacks, at least {rollbacks} expected"
    env.dut._log.info("%s: recovered, %d rollbacks, %d cycles", name, result.rollbacks,
                      result.cycles)
    return result


async def expect_fatal(env, name, cause, rollbacks=None):
    result = await env.run()
    assert result.fatal, f"{name}: fatal_o stayed low"
    env.check_prefix(result)
    got = await env.fatal_cause()
    assert got == FATAL[cause], f"{name}: fatal cause {got}, {cause} ({FATAL[cause]}) expected"
    if rollbacks is not None:
        counted = await env.read("COUNT_ROLLBACK")
        assert counted == rollbacks, f"{name}: COUNT_ROLLBACK {counted}, {rollbacks} expected"
        assert result.rollbacks == rollbacks, \
            f"{name}: {result.rollbacks} rollbacks at the core ports, {rollbacks} expected"
    env.dut._log.info("%s: fatal %s after %d rollbacks", name, cause, result.rollbacks)
    return result


# -----------------------------------------------------------------------------
# Transient flips in every group of both cores
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_testbench_flips(dut):
    """One flip per group and core at a random cycle, each rolled back and contained."""
    runs = [(c, g) for c in CORES for g in GROUPS] * REPEATS
    for number, (core_number, group) in enumerate(runs):
        seed = 0x7B00 + number
        draw = random.Random(seed)
        env = await started(dut, small_program(dut, seed), seed)
        bit = env.random_bit(group, draw, valid_too=draw.random() < 0.2)
        span = max(instruction_count(env) // 2, 10)
        flip = env.flip(core_number, group, bit, cycle=env.cycle + draw.randrange(1, span))
        await expect_recovery(env, f"{label(core_number, group)} bit {bit}")
        assert flip.applied, f"{label(core_number, group)}: the flip was never applied"


@cocotb.test()
async def test_inject_register(dut):
    """INJECT flips of every group of both cores, each rolled back and contained."""
    runs = [(c, g) for c in CORES for g in GROUPS] * REPEATS
    for number, (core_number, group) in enumerate(runs):
        seed = 0x1E00 + number
        draw = random.Random(seed)
        env = await started(dut, small_program(dut, seed), seed)
        bit = env.random_bit(group, draw)
        await env.run_cycles(draw.randrange(1, 40))
        await env.arm_inject(core_number, group, bit)
        await expect_recovery(env, f"INJECT {label(core_number, group)} bit {bit}")
        status = await env.read("STATUS")
        assert not status >> 9 & 1, "INJECT still armed after the run"


@cocotb.test()
async def test_random_campaign(dut):
    """Random mix of testbench and INJECT flips, several per run."""
    outcomes = Counter()
    for seed in CAMPAIGN_SEEDS:
        draw = random.Random(seed)
        # Up to four faults in a row stay below the retry limit
        env = await started(dut, small_program(dut, seed, blocks=30), seed, retry=0x01000008)
        span = max(instruction_count(env), 20)
        for _ in range(draw.randint(1, 3)):
            cycle = env.cycle + draw.randrange(1, span)
            if draw.random() < 0.25:
                # A spurious valid from an idle port; a lead fetch would go straight
                # to the system bus, so that one is left out
                core_number, group = draw.choice(((LEAD, GROUP_DATA), (TRAIL, GROUP_DATA),
                                                  (LEAD, GROUP_RETIRE), (TRAIL, GROUP_RETIRE),
                                                  (TRAIL, GROUP_FETCH)))
                bit = core.payload_bits(group)
                env.flip(core_number, group, bit, cycle=cycle, anytime=True,
                         when=lambda env, out, group=group, core_number=core_number:
                         not env.models[core_number].group_valid(group))
                continue
            group = draw.choice(GROUPS)
            env.flip(draw.choice(CORES), group, env.random_bit(group, draw), cycle=cycle)
        if draw.random() < 0.5:
            await env.run_cycles(draw.randrange(1, span // 2))
            group = draw.choice(GROUPS)
            await env.arm_inject(draw.choice(CORES), group, env.random_bit(group, draw))
        result = await expect_recovery(env, f"campaign seed 0x{seed:x}")
        outcomes[result.outcome] += 1
    check_outcomes(dut, outcomes)


def check_outcomes(dut, outcomes):
    """Most runs of a campaign must end in recovery, not in a fatal DEVICE_READ stop."""
    dut._log.info("outcomes: %s", dict(outcomes))
    assert outcomes["recovered"] * 2 >= sum(outcomes.values()), \
        f"too few runs recovered: {dict(outcomes)}"


@cocotb.test()
async def test_long_campaign(dut):
    """Long programs with many faults, by the testbench and by INJECT, under heavy bus load."""
    outcomes = Counter()
    for seed in LONG_SEEDS:
        draw = random.Random(seed)
        program = progen.random_program(seed, nstate_of(dut), blocks=90, irq_width=len(dut.irq_i),
                                        aux_width=len(dut.aux_i), weights={"aux": 0},
                                        device_reads=0.15)
        heavy = BusConfig(draw.choice((0.5, 0.3)), (1, draw.choice((4, 10))))
        env = await started(dut, program, seed, retry=0x00100010, fetch_bus=heavy,
                            data_bus=BusConfig(draw.choice((0.6, 0.3)), (1, 8)))
        span = max(3 * instruction_count(env), 100)
        faults = draw.randint(6, 10)
        for cycle in sorted(draw.sample(range(env.cycle + 10, env.cycle + span), faults)):
            group = draw.choice(GROUPS)
            core_number = draw.choice(CORES)
            if draw.random() < 0.3:
                await env.run(until=lambda env, cycle=cycle: env.cycle >= cycle or env.halted)
                if env.halted or env.fatal_seen:
                    break
                await env.arm_inject(core_number, group, env.random_bit(group, draw))
            else:
                env.flip(core_number, group, env.random_bit(group, draw), cycle=cycle)
        result = await expect_recovery(env, f"long campaign seed 0x{seed:x}")
        outcomes[result.outcome] += 1
    check_outcomes(dut, outcomes)


# -----------------------------------------------------------------------------
# Review cases
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_requests_in_flag_cycle(dut):
    """A store and a device read presented in the flag cycle and in the cycle after.

    A trail aux flip is swept over consecutive cycles of a loop of dense stores
    and a sparse device read. The flag cycle is the cycle before the FLUSH step.
    """
    program = progen.load_case("flag_sweep", nstate_of(dut))
    seen = set()
    recovered = 0
    # One seed for every offset, so that the runs agree up to the flag
    seed = 0x1100
    for offset in range(20):
        env = await started(dut, program, seed, timing=core.Timing.fast(seed),
                            fetch_bus=BusConfig(1.0, (1, 2)), data_bus=BusConfig(0.9, (1, 3)))
        presented = {}

        def record(env, number, out, presented=presented):
            if number == LEAD and out.data_req_valid:
                device = not env.system.is_memory(out.data_req_addr)
                kind = "store" if out.data_req_write else ("device read" if device else "read")
                presented[env.cycle + 1] = kind
        env.hooks.append(record)
        env.flip(TRAIL, GROUP_AUX, 0, cycle=env.cycle + 40 + offset, anytime=True)
        result = await expect_recovery(env, f"flag sweep offset {offset}")
        if result.outcome != "recovered":
            continue
        recovered += 1
        flush = next(cycle for cycle, step in result.steps if step == "FLUSH")
        dut._log.debug("offset %d: flush at %d, requests around it %s", offset, flush,
                      [(cycle - flush, presented[cycle]) for cycle in sorted(presented)
                       if abs(cycle - flush) < 6])
        for relative, name in ((-1, "flag cycle"), (0, "cycle after")):
            kind = presented.get(flush + relative)
            if kind in ("store", "device read"):
                seen.add((kind, name))
    dut._log.info("flag sweep: %d of 20 recovered, covered %s", recovered, sorted(seen))
    wanted = {(kind, name) for kind in ("store", "device read")
              for name in ("flag cycle", "cycle after")}
    assert wanted <= seen, f"flag sweep never covered {sorted(wanted - seen)}"


def nth_multibeat_last(index):
    """Predicate on retire beats: the last beat of the index-th instruction of two beats or more."""
    count = {"beats": 0, "multi": 0}

    def predicate(env, out):
        if not out.retire_last:
            count["beats"] += 1
            return False
        beats = count["beats"] + 1
        count["beats"] = 0
        if beats < 2:
            return False
        count["multi"] += 1
        return count["multi"] == index + 1
    return predicate


@cocotb.test()
async def test_last_beat_of_multibeat(dut):
    """A flip on the last beat of each multi-beat instruction and trap entry, either core."""
    nstate = nstate_of(dut)
    program = progen.load_case("multibeat", nstate)
    reference = core.Executor(program, nstate, progen.build_state_reset(nstate)).run()
    multi = [record for record in reference.retired if len(record.beats) > 1]
    assert any(len(record.beats) == 4 for record in multi), "no trap entry in the case"
    for index, record in enumerate(multi):
        for core_number in CORES:
            seed = 0x2200 + 2 * index + core_number
            draw = random.Random(seed)
            env = LockstepEnv(dut, program, seed=seed)
            bit = draw.choice((draw.randrange(32), 32 + draw.randrange(32), 70, 72))
            flip = env.flip(core_number, GROUP_RETIRE, bit, when=nth_multibeat_last(index))
            await env.start()
            await expect_recovery(env, f"last beat of {record.text} ({len(record.beats)} beats), "
                                       f"{('lead', 'trail')[core_number]} bit {bit}")
            assert flip.applied, f"{record.text}: the flip was never applied"


@cocotb.test()
async def test_first_beat_after_reset(dut):
    """A fault on the first retire beat after reset, with nonzero STATE_RESET values."""
    program = progen.load_case("first_beat", nstate_of(dut))
    assert any(progen.build_state_reset(nstate_of(dut))), "STATE_RESET is all zeros"
    for core_number in CORES:
        for bit in (0, 17, 64):
            env = LockstepEnv(dut, program, seed=0x3300 + bit + core_number)
            flip = env.flip(core_number, GROUP_RETIRE, bit)
            await env.start()
            await expect_recovery(env, f"first beat, {('lead', 'trail')[core_number]} bit {bit}")
            assert flip.applied and len(flip.applied) == 1
    for core_number in CORES:
        env = LockstepEnv(dut, program, seed=0x3380 + core_number)
        await env.start(program_windows=False)
        await env.arm_inject(core_number, GROUP_RETIRE, 3)
        first = await env.run(until=lambda env: env.step == "RUN")
        assert first.rollbacks == 0, "the INJECT write came too late for the first beat"
        await expect_recovery(env, f"first beat by INJECT, {('lead', 'trail')[core_number]}")


# -----------------------------------------------------------------------------
# Fatal outcomes
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_permanent_fault(dut):
    """A fault that comes back after every rollback is fatal PERMANENT after RETRY_LIMIT rollbacks."""
    program = progen.load_case("long_loop", nstate_of(dut))
    cases = [(3, None, TRAIL, GROUP_AUX, 0), (1, 0x01000001, LEAD, GROUP_RETIRE, 5),
             (5, 0x01000005, TRAIL, GROUP_DATA, 33)]
    for number, (limit, retry, core_number, group, bit) in enumerate(cases):
        env = await started(dut, program, 0x4400 + number, retry=retry)
        env.flip(core_number, group, bit, cycle=env.cycle + 30, permanent=True,
                 anytime=group == GROUP_AUX)
        await expect_fatal(env, f"permanent {label(core_number, group)} bit {bit}, limit {limit}",
                           "PERMANENT", rollbacks=limit)


@cocotb.test()
async def test_rollback_disabled(dut):
    """With CTRL.ROLLBACK_EN clear the first flag is fatal MISMATCH."""
    program = progen.load_case("long_loop", nstate_of(dut))
    for number, (core_number, group) in enumerate(((LEAD, GROUP_DATA), (TRAIL, GROUP_RETIRE))):
        env = await started(dut, program, 0x5500 + number, ctrl=0)
        draw = random.Random(number)
        env.flip(core_number, group, env.random_bit(group, draw), cycle=env.cycle + 50)
        await expect_fatal(env, f"rollback disabled, {label(core_number, group)}", "MISMATCH",
                           rollbacks=0)


@cocotb.test()
async def test_device_read_in_flight(dut):
    """A flag while a released device read awaits its answer is fatal DEVICE_READ."""
    program = progen.load_case("device_read", nstate_of(dut))
    counter = core.DEVICE_BASE + core.DEV_COUNTER
    for number, core_number in enumerate(CORES):
        slow = BusConfig(0.8, (1, 3), slow={counter: 40})
        env = await started(dut, program, 0x6600 + number, data_bus=slow)
        reads = sum(event[0] == "read" for event in env.events)
        await env.run(until=lambda env: sum(event[0] == "read" for event in env.events) > reads
                      and env.cycle > env.event_cycles[-1])
        assert env.events[-1][1] == counter, "the released read is not the counter"
        env.flip(core_number, GROUP_AUX, 1, cycle=env.cycle + 2, anytime=True)
        await expect_fatal(env, f"device read in flight, {('lead', 'trail')[core_number]} aux",
                           "DEVICE_READ", rollbacks=0)


# -----------------------------------------------------------------------------
# A second fault during recovery
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_second_fault_in_recovery(dut):
    """A second fault in FLUSH, DRAIN, RESTORE and RESTART of a rollback, still contained."""
    skew_cycles = 12
    for number, step in enumerate(("FLUSH", "DRAIN", "RESTORE", "RESTART", "RESTART")):
        seed = 0x7700 + number
        draw = random.Random(seed)
        program = progen.random_program(seed, nstate_of(dut), blocks=BLOCKS,
                                        weights=NO_DEVICE_READS)
        env = await started(dut, program, seed)
        first = env.cycle + draw.randrange(10, 40)
        env.flip(LEAD, GROUP_RETIRE, draw.randrange(32), cycle=first)
        rollbacks = 1
        if step == "FLUSH":
            # The one-cycle step is covered by a fault held from the first flip on
            second = env.flip(TRAIL, GROUP_AUX, 2, cycle=first, permanent=True, anytime=True,
                              until=first + skew_cycles)
        elif step in ("DRAIN", "RESTORE"):
            second = env.flip(number % 2, GROUP_AUX, 3, anytime=True,
                              when=lambda env, out, step=step: env.step == step)
        else:
            core_number = LEAD if number == 3 else TRAIL
            restarts = env.restarts
            second = env.flip(core_number, GROUP_FETCH, draw.randrange(2, 16),
                              when=lambda env, out: env.restarts > restarts)
            rollbacks = 2
        result = await expect_recovery(env, f"second fault in {step}", rollbacks)
        assert second.applied, f"{step}: the second fault was never applied"
        during = [cycle for cycle in second.applied
                  if step_at(result.steps, cycle) == step or step == "RESTART"]
        assert during, f"{step}: the second fault missed the step, applied at {second.applied}, " \
                       f"steps {result.steps[-8:]}"


@cocotb.test()
async def test_inject_armed_in_recovery(dut):
    """INJECT armed during RESTORE stays armed and flips the first matching beat after restart."""
    for number, (core_number, group) in enumerate(((LEAD, GROUP_RETIRE), (TRAIL, GROUP_FETCH),
                                                    (LEAD, GROUP_DATA), (TRAIL, GROUP_AUX))):
        seed = 0x7800 + number
        draw = random.Random(seed)
        program = progen.random_program(seed, nstate_of(dut), blocks=BLOCKS,
                                        weights=NO_DEVICE_READS)
        env = await started(dut, program, seed)
        env.flip(TRAIL, GROUP_RETIRE, draw.randrange(32), cycle=env.cycle + draw.randrange(5, 30))
        await env.run(until=lambda env: env.step == "RESTORE")
        await env.arm_inject(core_number, group, env.random_bit(group, draw))
        assert env.step == "RESTORE", f"RESTORE ended before INJECT was written ({env.step})"
        await expect_recovery(env, f"INJECT {label(core_number, group)} armed in RESTORE", 2)
        status = await env.read("STATUS")
        assert not status >> 9 & 1, "INJECT still armed after the run"


def step_at(steps, cycle):
    """Step in force in a cycle, from the (cycle, step) changes; a change seen at the sample
    of cycle c holds from cycle c on."""
    current = None
    for start, step in steps:
        if start > cycle:
            break
        current = step
    return current
