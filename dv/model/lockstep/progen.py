# =============================================================================
# progen.py : random and directed programs for the lockstep model cores
# =============================================================================

import random
from pathlib import Path

from . import core, isa
from .isa import MASK32

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "lockstep"

HANDLER = 0x00008000
SUBROUTINES = 0x0000A000

# -----------------------------------------------------------------------------
# Register roles
# -----------------------------------------------------------------------------

R_HANDLER_A = 6
R_HANDLER_B = 7
R_DEVICE = 8
R_DATA = 9
R_POINTER = 10
R_COUNT = 11
R_TEMP = 12
R_ZERO = 13
R_LINK = 14
FIRST_POOL = 15

# Words of the data window that random accesses use, few enough to meet often
DATA_WORDS = 24


def prelude():
    """Symbols of the platform, put ahead of every program text."""
    names = {
        "CODE_BASE": core.CODE_BASE, "DATA_BASE": core.DATA_BASE,
        "DEVICE_BASE": core.DEVICE_BASE, "HANDLER": HANDLER, "SUBROUTINES": SUBROUTINES,
        "UNMAPPED": 0x50000000,
    }
    for name in dir(core):
        if name.startswith("DEV_"):
            names[name] = getattr(core, name)
    return "".join(f".equ {name}, 0x{value:x}\n" for name, value in sorted(names.items()))


HANDLER_TEXT = """
# trap and interrupt handler
.org HANDLER
handler:
    sw    cause, DEV_LOG(r8)
    lui   r6, 0x80000
    and   r7, cause, r6
    beq   r7, r6, handler_irq
    ret
handler_irq:
    andi  r7, cause, 0x1f
    addi  r6, r13, 1
    sll   r6, r6, r7
    sw    r6, DEV_IRQ_CLR(r8)
    # the device read makes the line low before interrupts are enabled again
    lw    r7, DEV_IRQ_STATE(r8)
    ret
"""

SETUP_TEXT = """
# reset entry
.org CODE_BASE
    lui   r13, 0
    li    tvec, HANDLER
    li    r8, DEVICE_BASE
    li    r9, DATA_BASE
"""


def state_reset(nstate, seed):
    """Nonzero reset values: random registers, aux bits in STATUS, the handler in TVEC."""
    draw = random.Random(seed ^ 0x5EED)
    values = [draw.getrandbits(32) for _ in range(nstate)]
    values[isa.STATUS] = 0x000000A5 | draw.getrandbits(8) << 8
    values[isa.CAUSE] = draw.getrandbits(32)
    values[isa.EPC] = draw.getrandbits(32)
    values[isa.TVAL] = draw.getrandbits(32)
    values[isa.TVEC] = HANDLER
    values[isa.IMASK] = 0
    return values


# Seed of the STATE_RESET values that the top-level test builds are made with
BUILD_RESET_SEED = 0x51A7E


def build_state_reset(nstate):
    """STATE_RESET values of the test builds of the top."""
    return state_reset(nstate, BUILD_RESET_SEED + nstate)


def state_reset_literal(values):
    """STATE_RESET as a Verilog sized hex literal, entry i in bits [32i+31:32i]."""
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & MASK32) << (32 * index)
    return f"{32 * len(values)}'h{packed:0{8 * len(values)}x}"


def assemble(text, nstate):
    """Program of a text that uses the platform symbols."""
    return isa.assemble(prelude() + text, nstate, entry=core.CODE_BASE)


def load_case(name, nstate=64):
    """Directed program from the cases folder, by file name without .s."""
    path = CASES / f"{name}.s"
    program = assemble(path.read_text(), nstate)
    program.meta["name"] = name
    return program


def case_names():
    return sorted(path.stem for path in CASES.glob("*.s"))


# -----------------------------------------------------------------------------
# Random programs
# -----------------------------------------------------------------------------

class Generator:
    """Random program of blocks that always ends: loops count down, branches go forward.

    Feature weights pick the block kinds. Interrupts are raised through the
    device, fenced by a device read and then enabled for exactly one
    instruction boundary, so the architectural run and the cycle model take
    them at the same point.
    """

    KINDS = {
        "alu": 6, "memory": 5, "device": 4, "branch": 3, "loop": 2, "multibeat": 3,
        "trap": 1, "interrupt": 1, "status": 1, "call": 1, "aux": 1, "load_error": 0,
        "store_error": 0, "illegal": 1,
    }

    def __init__(self, seed, nstate=64, irq_width=16, aux_width=8, blocks=40, weights=None,
                 device_reads=0.65):
        self.seed = seed
        self.device_reads = device_reads
        self.draw = random.Random(seed)
        self.nstate = nstate
        self.irq_width = irq_width
        self.aux_width = aux_width
        self.blocks = blocks
        self.weights = dict(self.KINDS)
        self.weights.update(weights or {})
        self.pool = list(range(FIRST_POOL, nstate))
        self.lines = []
        self.subroutines = []
        self.label_count = 0

    def label(self, stem):
        self.label_count += 1
        return f"{stem}_{self.label_count}"

    def emit(self, text):
        self.lines.append("    " + text)

    def reg(self, count=1, consecutive=False):
        if consecutive:
            first = self.draw.randrange(FIRST_POOL, self.nstate - count + 1)
            return [f"r{first + index}" for index in range(count)]
        return [f"r{self.draw.choice(self.pool)}" for _ in range(count)]

    def source(self):
        return f"r{self.draw.choice(self.pool + [R_ZERO])}"

    # Blocks
    def alu(self, count=None):
        for _ in range(count or self.draw.randint(1, 5)):
            form = self.draw.random()
            rd = self.reg()[0]
            if form < 0.45:
                op = self.draw.choice(isa.ALU_R)
                self.emit(f"{op} {rd}, {self.source()}, {self.source()}")
            elif form < 0.85:
                op = self.draw.choice(isa.ALU_I)
                if op in isa.UNSIGNED_IMM:
                    imm = self.draw.randrange(1 << 14)
                elif op in ("slli", "srli", "srai"):
                    imm = self.draw.randrange(32)
                else:
                    imm = self.draw.randrange(-(1 << 13), 1 << 13)
                self.emit(f"{op} {rd}, {self.source()}, {imm}")
            elif form < 0.95:
                self.emit(f"lui {rd}, 0x{self.draw.getrandbits(20):x}")
            else:
                self.emit("nop")

    def memory(self):
        for _ in range(self.draw.randint(1, 5)):
            word = self.draw.randrange(DATA_WORDS)
            kind = self.draw.random()
            rd = self.reg()[0]
            if kind < 0.4:
                op, size = self.draw.choice((("sw", 4), ("sw", 4), ("sh", 2), ("sb", 1)))
                offset = 4 * word + self.draw.randrange(0, 4, size)
                self.emit(f"{op} {self.source()}, {offset}(r{R_DATA})")
            else:
                op, size = self.draw.choice((("lw", 4), ("lw", 4), ("lh", 2), ("lhu", 2),
                                             ("lb", 1), ("lbu", 1)))
                offset = 4 * word + self.draw.randrange(0, 4, size)
                self.emit(f"{op} {rd}, {offset}(r{R_DATA})")
        if self.draw.random() < 0.3:
            start = 4 * self.draw.randrange(DATA_WORDS // 2)
            self.emit(f"addi r{R_POINTER}, r{R_DATA}, {start}")
            for _ in range(self.draw.randint(1, 4)):
                if self.draw.random() < 0.5:
                    self.emit(f"swp {self.source()}, (r{R_POINTER}), 4")
                else:
                    self.emit(f"lwp {self.reg()[0]}, (r{R_POINTER}), 4")

    def device(self):
        for _ in range(self.draw.randint(1, 4)):
            kind = self.draw.random()
            rd = self.reg()[0]
            if kind >= self.device_reads:
                target = self.draw.choice((core.DEV_SCRATCH + 4 * self.draw.randrange(8),
                                           core.DEV_FIFO, core.DEV_COUNTER, core.DEV_LOG,
                                           core.DEV_LFSR))
                op = self.draw.choice(("sw", "sw", "sw", "sb")) if target < core.DEV_COUNTER else "sw"
                offset = target + (self.draw.randrange(4) if op == "sb" else 0)
                self.emit(f"{op} {self.source()}, {offset}(r{R_DEVICE})")
            else:
                target = self.draw.choice((core.DEV_COUNTER, core.DEV_COUNTER, core.DEV_FIFO,
                                           core.DEV_LFSR, core.DEV_LEVEL,
                                           core.DEV_SCRATCH + 4 * self.draw.randrange(8)))
                op = "lw" if self.draw.random() < 0.8 else "lbu"
                self.emit(f"{op} {rd}, {target}(r{R_DEVICE})")

    def branch(self):
        skip = self.label("skip")
        op = self.draw.choice(isa.BRANCHES)
        self.emit(f"{op} {self.source()}, {self.source()}, {skip}")
        self.alu(self.draw.randint(1, 3))
        if self.draw.random() < 0.4:
            self.memory()
        self.lines.append(f"{skip}:")

    def loop(self):
        top = self.label("loop")
        count = self.draw.randint(1, 6)
        self.emit(f"addi r{R_COUNT}, r{R_ZERO}, {count}")
        self.lines.append(f"{top}:")
        for _ in range(self.draw.randint(1, 3)):
            self.draw.choice((self.alu, self.memory, self.alu, self.device, self.multibeat))()
        self.emit(f"addi r{R_COUNT}, r{R_COUNT}, -1")
        self.emit(f"bne r{R_COUNT}, r{R_ZERO}, {top}")

    def multibeat(self):
        choice = self.draw.randrange(3)
        if choice == 0:
            pair = self.reg(2, consecutive=True)
            self.emit(f"mulw {pair[0]}, {self.source()}, {self.source()}")
        elif choice == 1:
            self.emit(f"xchg {self.reg()[0]}, {self.reg()[0]}")
        else:
            triple = self.reg(3, consecutive=True)
            self.emit(f"zero3 {triple[0]}")

    def trap(self):
        self.emit(f"scall {self.draw.randrange(256)}")

    def illegal(self):
        self.emit(".word 0x1c000000")

    def status(self):
        op = self.draw.choice(("ori", "andi", "xori"))
        self.emit(f"{op} status, status, {self.draw.randrange(1 << 14)}")

    def interrupt(self):
        lines = 1 << self.draw.randrange(self.irq_width)
        if self.draw.random() < 0.3:
            lines |= 1 << self.draw.randrange(self.irq_width)
        self.emit(f"li r{R_TEMP}, 0x{lines:x}")
        self.emit(f"sw r{R_TEMP}, DEV_IRQ_SET(r{R_DEVICE})")
        self.emit(f"lw r{R_TEMP}, DEV_IRQ_STATE(r{R_DEVICE})")
        self.emit(f"li imask, 0x{lines:x}")
        self.emit(f"lui r{R_TEMP}, 0x80000")
        self.emit(f"or status, status, r{R_TEMP}")
        self.emit(f"xor status, status, r{R_TEMP}")

    def aux(self):
        value = self.draw.getrandbits(self.aux_width)
        self.emit(f"li r{R_TEMP}, 0x{value:x}")
        self.emit(f"sw r{R_TEMP}, DEV_AUX(r{R_DEVICE})")
        self.emit(f"lw r{R_TEMP}, DEV_AUX(r{R_DEVICE})")
        self.emit(f"rdin {self.reg()[0]}, aux")
        self.emit(f"rdin {self.reg()[0]}, irq")

    def call(self):
        name = self.label("sub")
        body = []
        for _ in range(self.draw.randint(1, 4)):
            op = self.draw.choice(isa.ALU_R)
            body.append(f"    {op} {self.reg()[0]}, {self.source()}, {self.source()}")
        body.append(f"    jr r{R_LINK}")
        self.subroutines.append((name, body))
        if self.draw.random() < 0.5:
            self.emit(f"jal r{R_LINK}, {name}")
        else:
            self.emit(f"li r{R_TEMP}, {name}")
            self.emit(f"jalr r{R_LINK}, r{R_TEMP}, 0")

    def load_error(self):
        self.emit(f"li r{R_TEMP}, UNMAPPED")
        self.emit(f"lw {self.reg()[0]}, 0(r{R_TEMP})")

    def store_error(self):
        self.emit(f"li r{R_TEMP}, UNMAPPED")
        self.emit(f"sw {self.source()}, 4(r{R_TEMP})")

    # Whole program
    def text(self):
        self.lines = [SETUP_TEXT.strip("\n")]
        kinds = [kind for kind, weight in self.weights.items() if weight]
        weights = [self.weights[kind] for kind in kinds]
        for _ in range(self.blocks):
            getattr(self, self.draw.choices(kinds, weights)[0])()
        # Part of the state goes to memory before the end
        for index in range(self.draw.randint(0, 4)):
            self.emit(f"sw {self.reg()[0]}, {4 * (DATA_WORDS + index)}(r{R_DATA})")
        self.emit("halt")
        self.lines.append(HANDLER_TEXT.strip("\n"))
        self.lines.append(".org SUBROUTINES")
        for name, body in self.subroutines:
            self.lines.append(f"{name}:")
            self.lines += body
        return "\n".join(self.lines) + "\n"

    def program(self):
        text = self.text()
        program = assemble(text, self.nstate)
        program.meta.update(seed=self.seed, name=f"random_{self.seed:x}")
        return program


def random_program(seed, nstate=64, blocks=40, irq_width=16, aux_width=8, weights=None,
                   device_reads=0.65):
    """Random program; device_reads is the share of reads among the device accesses."""
    return Generator(seed, nstate, irq_width, aux_width, blocks, weights,
                     device_reads).program()
