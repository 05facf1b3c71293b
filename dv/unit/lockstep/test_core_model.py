# =============================================================================
# test_core_model.py : golden executor against the cycle model of a core
# =============================================================================

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.lockstep import core, isa, progen  # noqa: E402
from model.lockstep.core import CoreIn, CoreModel, Executor, Timing  # noqa: E402

SEEDS = [0x1A2B, 0x3C4D, 0x5E6F, 0x7081, 0x92A3, 0xB4C5, 0xD6E7, 0xF809, 0x1357, 0x2468,
         0x9BDF, 0xACE0]

# No stores or device accesses, so a replay after a flush meets the same system
REPLAY_WEIGHTS = {"memory": 0, "device": 0, "interrupt": 0, "aux": 0, "load_error": 0,
                  "store_error": 0}


def stream(executor):
    return [row for record in executor.retired for row in record.stream()]


def reference(program, nstate, reset):
    return Executor(program, nstate, reset).run()


def check_against(expected, result, label):
    assert not result.errors, f"{label}: {result.errors[:5]}"
    got = result.retired
    want = stream(expected)
    for number, (row_got, row_want) in enumerate(zip(got, want)):
        assert row_got == row_want, f"{label}: beat {number}: {row_got} against {row_want}"
    assert len(got) == len(want), f"{label}: {len(got)} beats against {len(want)}"
    assert result.events == expected.events, f"{label}: bus events differ"
    assert result.state == expected.state, f"{label}: final state differs"


# -----------------------------------------------------------------------------
# Instruction set
# -----------------------------------------------------------------------------

def test_encode_decode_round_trip():
    draw = random.Random(7)
    for name, (_, fmt) in isa.OPCODES.items():
        for _ in range(50):
            fields = dict(rd=draw.randrange(64), rs1=draw.randrange(64), rs2=draw.randrange(64))
            if fmt in ("i", "load", "loadp", "store", "storep", "b", "jr"):
                fields["imm"] = (draw.randrange(1 << 14) if name in isa.UNSIGNED_IMM
                                 else draw.randrange(-(1 << 13), 1 << 13))
            elif fmt == "u":
                fields["imm"] = draw.randrange(1 << 20)
            elif fmt == "jal":
                fields["imm"] = draw.randrange(-(1 << 19), 1 << 19)
            elif fmt == "j":
                fields["imm"] = draw.randrange(-(1 << 25), 1 << 25)
            elif fmt == "scall":
                fields["imm"] = draw.randrange(256)
            elif fmt == "rdin":
                fields["imm"] = draw.randrange(2)
            instr = isa.decode(isa.encode(isa.Instr(name, **fields)))
            assert isa.encode(instr) == isa.encode(isa.Instr(name, **fields)), name
            assert instr.name == name


def test_assembler_text():
    program = progen.assemble("""
        .org CODE_BASE
    top: li    r20, 0x12345678
         lw    r21, -8(r9)
         swp   r21, (r10), 4
         beq   r20, r21, top
         jal   r14, far
         halt
    .org 0x400
    far: jr    r14
    """, 32)
    words = [isa.decode(program.image[addr]) for addr in sorted(program.image)]
    assert [word.name for word in words] == ["lui", "ori", "lw", "swp", "beq", "jal", "halt", "jr"]
    assert words[2].imm == -8 and words[2].rs1 == 9
    assert words[4].imm == -4
    assert words[5].imm == (0x400 - 0x14) // 4
    with pytest.raises(isa.AsmError):
        progen.assemble("add r40, r1, r2\n", 32)


def test_trap_writes_four_state_entries():
    state = [0] * 64
    state[isa.STATUS] = isa.STATUS_IE | 0x5A
    state[isa.TVEC] = 0x8000
    outcome = isa.execute(state, 0x100, isa.encode(isa.Instr("scall", imm=9)), 64)
    assert [beat[0] for beat in outcome.beats] == [isa.EPC, isa.CAUSE, isa.TVAL, isa.STATUS]
    assert outcome.beats[0][1] == 0x104
    assert outcome.beats[1][1] == isa.CAUSE_SCALL | 9
    assert outcome.beats[3][1] == isa.STATUS_PIE | 0x5A
    assert outcome.next_pc == 0x8000


# -----------------------------------------------------------------------------
# Executor against the cycle model
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("nstate", [32, 64])
@pytest.mark.parametrize("seed", SEEDS)
def test_random_program(seed, nstate):
    program = progen.random_program(seed, nstate)
    reset = progen.state_reset(nstate, seed)
    expected = reference(program, nstate, reset)
    for timing_seed in (seed, seed + 1, seed + 2):
        result = core.run_alone(program, nstate, reset, Timing.from_seed(timing_seed),
                                seed=timing_seed)
        check_against(expected, result, f"timing seed {timing_seed}")
    result = core.run_alone(program, nstate, reset, Timing.fast(seed), seed=seed,
                            ready_chance=1.0, delay=(1, 1))
    check_against(expected, result, "fast timing")


@pytest.mark.parametrize("seed", SEEDS[:4])
def test_random_program_with_bus_errors(seed):
    weights = {"load_error": 2, "store_error": 2}
    program = progen.random_program(seed, 64, weights=weights)
    reset = progen.state_reset(64, seed)
    expected = reference(program, 64, reset)
    assert any(record.beats[0] and record.beats[0][0] == isa.CAUSE
               and record.beats[0][1] == isa.CAUSE_LOAD_ERROR for record in expected.retired)
    result = core.run_alone(program, 64, reset, Timing.from_seed(seed), seed=seed)
    check_against(expected, result, "bus errors")


@pytest.mark.parametrize("name", progen.case_names())
@pytest.mark.parametrize("nstate", [32, 64])
def test_directed_case(name, nstate):
    program = progen.load_case(name, nstate)
    reset = progen.state_reset(nstate, nstate)
    expected = reference(program, nstate, reset)
    for timing_seed in (3, 4):
        result = core.run_alone(program, nstate, reset, Timing.from_seed(timing_seed),
                                seed=timing_seed)
        check_against(expected, result, f"{name} timing seed {timing_seed}")


def test_random_programs_cover_the_contract():
    """The pipelined timing shows up: requests ahead of older beats, both retire delays."""
    stats = {}
    for seed in SEEDS[:6]:
        program = progen.random_program(seed, 64)
        for timing_seed in range(4):
            result = core.run_alone(program, 64, progen.state_reset(64, seed),
                                    Timing.from_seed(timing_seed), seed=timing_seed)
            for key, value in result.stats.items():
                stats[key] = stats.get(key, 0) + value
    for key in ("request_ahead_of_retire", "request_with_older_beat", "retired_1_after_answer",
                "retired_2_after_answer"):
        assert stats.get(key), f"never seen: {key}"
    assert not any(key.startswith("retired_") and int(key.split("_")[1]) > 2 for key in stats)


def test_executor_sees_every_feature():
    seen = set()
    for seed in SEEDS:
        executor = reference(progen.random_program(seed, 64), 64, progen.state_reset(64, seed))
        seen |= {record.text.split()[0] for record in executor.retired}
        seen |= {"multi" for record in executor.retired if len(record.beats) > 1}
        seen |= {"trap4" for record in executor.retired if len(record.beats) == 4}
        seen |= {event[0] for event in executor.events}
    for name in ("irq", "scall", "illegal", "lwp", "swp", "mulw", "xchg", "zero3", "ret",
                 "rdin", "multi", "trap4", "write", "read"):
        assert name in seen, name


# -----------------------------------------------------------------------------
# Flush, restore and restart
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("seed", SEEDS[:6])
def test_flush_and_replay(seed):
    program = progen.random_program(seed, 64, weights=REPLAY_WEIGHTS)
    reset = progen.state_reset(64, seed)
    expected = reference(program, 64, reset)
    plain = core.run_alone(program, 64, reset, Timing.from_seed(seed), seed=seed)
    draw = random.Random(seed)
    flushes = sorted(draw.sample(range(5, plain.cycles), 5))
    result = core.run_alone(program, 64, reset, Timing.from_seed(seed), seed=seed,
                            flush_at=flushes)
    assert not result.errors, result.errors[:5]
    assert result.state == expected.state
    assert result.cycles > plain.cycles


def test_reset_holds_state_and_waits():
    reset = progen.state_reset(32, 5)
    model = CoreModel(32, reset, Timing.from_seed(5), noise_seed=1)
    for _ in range(20):
        model.clock(CoreIn())
        out = model.outputs()
        assert not (out.fetch_req_valid or out.data_req_valid or out.retire_valid)
        assert out.aux_out == reset[isa.STATUS] & 0xFF
    assert model.arch == reset
    model.clock(CoreIn(restore_valid=1, restore_index=isa.STATUS, restore_data=0x3C))
    assert model.outputs().aux_out == 0x3C
    model.clock(CoreIn(restart=1, restart_pc=0x40))
    model.clock(CoreIn())
    assert model.outputs().fetch_req_valid and model.outputs().fetch_req_addr == 0x40


# -----------------------------------------------------------------------------
# Two instances
# -----------------------------------------------------------------------------

def compare_outputs(lead, trail, cycle):
    assert lead.aux_out == trail.aux_out, f"cycle {cycle}: aux"
    for fields in (core.FETCH_FIELDS, core.DATA_FIELDS, core.RETIRE_FIELDS):
        valid = fields[0]
        assert getattr(lead, valid) == getattr(trail, valid), f"cycle {cycle}: {valid}"
        if getattr(lead, valid):
            for name in fields[1:]:
                assert getattr(lead, name) == getattr(trail, name), f"cycle {cycle}: {name}"


@pytest.mark.parametrize("seed", SEEDS[:4])
def test_two_instances_stay_identical(seed):
    """A second instance fed the same inputs later gives the same outputs, idle payloads aside."""
    program = progen.random_program(seed, 64, weights=REPLAY_WEIGHTS)
    reset = progen.state_reset(64, seed)
    timing = Timing.from_seed(seed)
    plain = core.run_alone(program, 64, reset, timing, seed=seed)
    flushes = sorted(random.Random(seed).sample(range(5, plain.cycles), 3))
    lead = core.run_alone(program, 64, reset, timing, seed=seed, flush_at=flushes, record=True)
    trail = CoreModel(64, reset, timing, noise_seed=seed + 99)
    idle_differs = False
    for cycle, (inputs, lead_out) in enumerate(zip(lead.inputs, lead.outputs)):
        trail_out = trail.outputs()
        compare_outputs(lead_out, trail_out, cycle)
        idle_differs |= lead_out.retire_data != trail_out.retire_data
        trail.clock(inputs)
    assert not trail.errors
    assert trail.arch == lead.state
    assert idle_differs, "idle payloads never differed, the noise seed had no effect"


def test_state_reset_literal():
    values = progen.build_state_reset(64)
    literal = progen.state_reset_literal(values)
    width, digits = literal.split("'h")
    assert width == "2048" and len(digits) == 512
    packed = int(digits, 16)
    assert all(packed >> (32 * index) & 0xFFFFFFFF == value for index, value in enumerate(values))
    assert values[isa.STATUS] & 0xFF and not values[isa.STATUS] & isa.STATUS_IE
