# =============================================================================
# isa.py : instruction set of the lockstep model cores
# =============================================================================

import re
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF

# -----------------------------------------------------------------------------
# State entries and codes
# -----------------------------------------------------------------------------

STATUS = 0
CAUSE = 1
EPC = 2
TVAL = 3
TVEC = 4
IMASK = 5
FIRST_GPR = 6

CONTROL_NAMES = {"status": STATUS, "cause": CAUSE, "epc": EPC, "tval": TVAL, "tvec": TVEC,
                 "imask": IMASK}

STATUS_IE = 1 << 31
STATUS_PIE = 1 << 30

CAUSE_ILLEGAL = 0x01
CAUSE_FETCH_ERROR = 0x02
CAUSE_LOAD_ERROR = 0x03
CAUSE_SCALL = 0x100
CAUSE_IRQ = 0x80000000

# A trap writes EPC, CAUSE, TVAL and STATUS, one beat each
TRAP_BEATS = 4
ISA_MAX_BEATS = TRAP_BEATS

RDIN_IRQ = 0
RDIN_AUX = 1

# -----------------------------------------------------------------------------
# Opcodes
# -----------------------------------------------------------------------------

# name: (opcode, format)
OPCODES = {
    "nop":   (0x01, "none"),
    "halt":  (0x02, "none"),
    "ret":   (0x03, "none"),
    "scall": (0x04, "scall"),
    "rdin":  (0x05, "rdin"),
    "add":   (0x08, "r"),
    "sub":   (0x09, "r"),
    "and":   (0x0A, "r"),
    "or":    (0x0B, "r"),
    "xor":   (0x0C, "r"),
    "sll":   (0x0D, "r"),
    "srl":   (0x0E, "r"),
    "sra":   (0x0F, "r"),
    "slt":   (0x10, "r"),
    "sltu":  (0x11, "r"),
    "mul":   (0x12, "r"),
    "mulw":  (0x13, "r"),
    "xchg":  (0x14, "r2"),
    "addi":  (0x18, "i"),
    "andi":  (0x19, "i"),
    "ori":   (0x1A, "i"),
    "xori":  (0x1B, "i"),
    "slli":  (0x1C, "i"),
    "srli":  (0x1D, "i"),
    "srai":  (0x1E, "i"),
    "slti":  (0x1F, "i"),
    "lui":   (0x20, "u"),
    "zero3": (0x21, "z"),
    "lw":    (0x28, "load"),
    "lh":    (0x29, "load"),
    "lhu":   (0x2A, "load"),
    "lb":    (0x2B, "load"),
    "lbu":   (0x2C, "load"),
    "lwp":   (0x2D, "loadp"),
    "sw":    (0x30, "store"),
    "sh":    (0x31, "store"),
    "sb":    (0x32, "store"),
    "swp":   (0x33, "storep"),
    "jr":    (0x36, "jr"),
    "j":     (0x37, "j"),
    "beq":   (0x38, "b"),
    "bne":   (0x39, "b"),
    "blt":   (0x3A, "b"),
    "bge":   (0x3B, "b"),
    "bltu":  (0x3C, "b"),
    "bgeu":  (0x3D, "b"),
    "jal":   (0x3E, "jal"),
    "jalr":  (0x3F, "i"),
}

BY_CODE = {code: (name, fmt) for name, (code, fmt) in OPCODES.items()}

ALU_R = ("add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt", "sltu", "mul")
ALU_I = ("addi", "andi", "ori", "xori", "slli", "srli", "srai", "slti")
LOADS = ("lw", "lh", "lhu", "lb", "lbu", "lwp")
STORES = ("sw", "sh", "sb", "swp")
BRANCHES = ("beq", "bne", "blt", "bge", "bltu", "bgeu")

# ANDI, ORI and XORI take their immediate zero-extended
UNSIGNED_IMM = ("andi", "ori", "xori")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def s32(value):
    return signed(value, 32)


# -----------------------------------------------------------------------------
# Encoding
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Instr:
    name: str
    rd: int = 0
    rs1: int = 0
    rs2: int = 0
    imm: int = 0

    def text(self):
        fmt = OPCODES[self.name][1] if self.name in OPCODES else "illegal"
        regs = f"r{self.rd}", f"r{self.rs1}", f"r{self.rs2}"
        if fmt == "none":
            return self.name
        if fmt == "r":
            return f"{self.name} {regs[0]}, {regs[1]}, {regs[2]}"
        if fmt == "r2":
            return f"{self.name} {regs[0]}, {regs[1]}"
        if fmt in ("i",):
            return f"{self.name} {regs[0]}, {regs[1]}, {self.imm}"
        if fmt == "u":
            return f"{self.name} {regs[0]}, 0x{self.imm:x}"
        if fmt == "z":
            return f"{self.name} {regs[0]}"
        if fmt == "load":
            return f"{self.name} {regs[0]}, {self.imm}({regs[1]})"
        if fmt == "loadp":
            return f"{self.name} {regs[0]}, ({regs[1]}), {self.imm}"
        if fmt == "store":
            return f"{self.name} {regs[2]}, {self.imm}({regs[1]})"
        if fmt == "storep":
            return f"{self.name} {regs[2]}, ({regs[1]}), {self.imm}"
        if fmt == "b":
            return f"{self.name} {regs[1]}, {regs[2]}, .{self.imm * 4:+d}"
        if fmt in ("jal",):
            return f"{self.name} {regs[0]}, .{self.imm * 4:+d}"
        if fmt == "j":
            return f"{self.name} .{self.imm * 4:+d}"
        if fmt == "jr":
            return f"{self.name} {regs[1]}, {self.imm}"
        if fmt == "scall":
            return f"{self.name} {self.imm}"
        if fmt == "rdin":
            return f"{self.name} {regs[0]}, {self.imm}"
        return f"illegal 0x{self.imm:08x}"


def encode(instr):
    """32-bit word of an instruction."""
    code, fmt = OPCODES[instr.name]
    word = code << 26
    if fmt == "r":
        word |= instr.rd << 20 | instr.rs1 << 14 | instr.rs2 << 8
    elif fmt == "r2":
        word |= instr.rd << 20 | instr.rs1 << 14
    elif fmt in ("i", "load", "loadp"):
        word |= instr.rd << 20 | instr.rs1 << 14 | (instr.imm & 0x3FFF)
    elif fmt in ("store", "storep"):
        word |= instr.rs2 << 20 | instr.rs1 << 14 | (instr.imm & 0x3FFF)
    elif fmt == "b":
        word |= instr.rs1 << 20 | instr.rs2 << 14 | (instr.imm & 0x3FFF)
    elif fmt in ("u", "jal"):
        word |= instr.rd << 20 | (instr.imm & 0xFFFFF)
    elif fmt == "z":
        word |= instr.rd << 20
    elif fmt == "j":
        word |= instr.imm & 0x3FFFFFF
    elif fmt == "jr":
        word |= instr.rs1 << 14 | (instr.imm & 0x3FFF)
    elif fmt == "scall":
        word |= instr.imm & 0xFF
    elif fmt == "rdin":
        word |= instr.rd << 20 | (instr.imm & 1)
    return word


def decode(word):
    """Instr of a word; an unknown opcode gives name 'illegal' with the word in imm."""
    word &= MASK32
    entry = BY_CODE.get(word >> 26)
    if entry is None:
        return Instr("illegal", imm=word)
    name, fmt = entry
    hi = (word >> 20) & 0x3F
    mid = (word >> 14) & 0x3F
    low = (word >> 8) & 0x3F
    if fmt == "none":
        return Instr(name)
    if fmt == "r":
        return Instr(name, rd=hi, rs1=mid, rs2=low)
    if fmt == "r2":
        return Instr(name, rd=hi, rs1=mid)
    if fmt in ("i", "load", "loadp"):
        imm = word & 0x3FFF if name in UNSIGNED_IMM else signed(word, 14)
        return Instr(name, rd=hi, rs1=mid, imm=imm)
    if fmt in ("store", "storep"):
        return Instr(name, rs2=hi, rs1=mid, imm=signed(word, 14))
    if fmt == "b":
        return Instr(name, rs1=hi, rs2=mid, imm=signed(word, 14))
    if fmt == "u":
        return Instr(name, rd=hi, imm=word & 0xFFFFF)
    if fmt == "jal":
        return Instr(name, rd=hi, imm=signed(word, 20))
    if fmt == "z":
        return Instr(name, rd=hi)
    if fmt == "j":
        return Instr(name, imm=signed(word, 26))
    if fmt == "jr":
        return Instr(name, rs1=mid, imm=signed(word, 14))
    if fmt == "scall":
        return Instr(name, imm=word & 0xFF)
    if fmt == "rdin":
        return Instr(name, rd=hi, imm=word & 1)
    return Instr("illegal", imm=word)


def registers_used(instr):
    """State entries that an instruction names, including the pairs and triples it writes."""
    fmt = OPCODES[instr.name][1] if instr.name in OPCODES else "none"
    used = []
    if fmt in ("r", "r2", "i", "u", "z", "load", "loadp", "jal", "rdin"):
        used.append(instr.rd)
    if fmt in ("r", "r2", "i", "load", "loadp", "store", "storep", "b", "jr"):
        used.append(instr.rs1)
    if fmt in ("r", "store", "storep", "b"):
        used.append(instr.rs2)
    if instr.name == "mulw":
        used.append(instr.rd + 1)
    if instr.name == "zero3":
        used += [instr.rd + 1, instr.rd + 2]
    return used


# -----------------------------------------------------------------------------
# Semantics
# -----------------------------------------------------------------------------

@dataclass
class Access:
    """Data request of one instruction and what its answer writes."""

    write: bool
    addr: int
    be: int
    wdata: int
    kind: str = "w"
    shift: int = 0
    rd: int = 0
    post: tuple = None

    def beats(self, rdata=0, error=False):
        """State writes of the instruction once the answer is in, None for a beat without one."""
        if self.write:
            return [self.post] if self.post else [None]
        if error:
            return [(CAUSE, CAUSE_LOAD_ERROR), (TVAL, self.addr | self.shift)]
        value = (rdata >> (8 * self.shift)) & MASK32
        if self.kind == "b":
            value = signed(value, 8) & MASK32
        elif self.kind == "bu":
            value &= 0xFF
        elif self.kind == "h":
            value = signed(value, 16) & MASK32
        elif self.kind == "hu":
            value &= 0xFFFF
        beats = [(self.rd, value)]
        if self.post:
            beats.append(self.post)
        return beats


@dataclass
class Outcome:
    """Effect of one instruction at execution: state writes, next PC and data request."""

    pc: int
    beats: list = field(default_factory=list)
    next_pc: int = 0
    access: Access = None
    halt: bool = False
    trap: bool = False
    text: str = ""


def trap_outcome(state, pc, epc, cause, tval, text="trap"):
    """Trap or interrupt entry: EPC, CAUSE, TVAL, STATUS, then the vector."""
    status = state[STATUS]
    new_status = status & ~(STATUS_IE | STATUS_PIE) & MASK32
    if status & STATUS_IE:
        new_status |= STATUS_PIE
    beats = [(EPC, epc & MASK32), (CAUSE, cause), (TVAL, tval & MASK32), (STATUS, new_status)]
    return Outcome(pc, beats, state[TVEC] & ~3 & MASK32, trap=True, text=text)


def pending_lines(state, irq, irq_width):
    return irq & state[IMASK] & ((1 << irq_width) - 1)


def interrupt_outcome(state, pc, pending):
    line = (pending & -pending).bit_length() - 1
    return trap_outcome(state, pc, pc, CAUSE_IRQ | line, pending, text=f"irq {line}")


def alu(name, a, b):
    shift = b & 31
    if name in ("add", "addi"):
        return (a + b) & MASK32
    if name == "sub":
        return (a - b) & MASK32
    if name in ("and", "andi"):
        return a & b
    if name in ("or", "ori"):
        return a | b
    if name in ("xor", "xori"):
        return a ^ b
    if name in ("sll", "slli"):
        return (a << shift) & MASK32
    if name in ("srl", "srli"):
        return a >> shift
    if name in ("sra", "srai"):
        return (s32(a) >> shift) & MASK32
    if name in ("slt", "slti"):
        return int(s32(a) < s32(b))
    if name == "sltu":
        return int(a < b)
    if name == "mul":
        return (a * b) & MASK32
    raise ValueError(name)


def branch_taken(name, a, b):
    if name == "beq":
        return a == b
    if name == "bne":
        return a != b
    if name == "blt":
        return s32(a) < s32(b)
    if name == "bge":
        return s32(a) >= s32(b)
    if name == "bltu":
        return a < b
    return a >= b


def execute(state, pc, word, nstate, irq=0, aux=0, fetch_error=False):
    """Outcome of the instruction at pc; loads leave their beats to Access.beats."""
    if fetch_error:
        return trap_outcome(state, pc, pc + 4, CAUSE_FETCH_ERROR, pc, text="fetch error")
    instr = decode(word)
    name = instr.name
    illegal = name == "illegal" or any(index >= nstate for index in registers_used(instr))
    if illegal:
        return trap_outcome(state, pc, pc + 4, CAUSE_ILLEGAL, word, text=f"illegal 0x{word:08x}")

    text = instr.text()
    seq = (pc + 4) & MASK32
    a = state[instr.rs1]
    b = state[instr.rs2]
    out = Outcome(pc, next_pc=seq, text=text)

    if name == "nop":
        out.beats = [None]
    elif name == "halt":
        out.beats = [None]
        out.next_pc = pc
        out.halt = True
    elif name == "ret":
        status = state[STATUS] & ~STATUS_IE & MASK32
        if state[STATUS] & STATUS_PIE:
            status |= STATUS_IE
        out.beats = [(STATUS, status | STATUS_PIE)]
        out.next_pc = state[EPC] & ~3 & MASK32
    elif name == "scall":
        return trap_outcome(state, pc, seq, CAUSE_SCALL | instr.imm, pc, text=text)
    elif name == "rdin":
        out.beats = [(instr.rd, (aux if instr.imm == RDIN_AUX else irq) & MASK32)]
    elif name in ALU_R:
        out.beats = [(instr.rd, alu(name, a, b))]
    elif name == "mulw":
        product = a * b
        out.beats = [(instr.rd, product & MASK32), (instr.rd + 1, product >> 32)]
    elif name == "xchg":
        out.beats = [(instr.rd, a), (instr.rs1, state[instr.rd])]
    elif name in ALU_I:
        out.beats = [(instr.rd, alu(name, a, instr.imm & MASK32))]
    elif name == "lui":
        out.beats = [(instr.rd, (instr.imm << 12) & MASK32)]
    elif name == "zero3":
        out.beats = [(instr.rd, 0), (instr.rd + 1, 0), (instr.rd + 2, 0)]
    elif name in LOADS:
        addr = a if name == "lwp" else (a + instr.imm) & MASK32
        kind = {"lw": "w", "lwp": "w", "lh": "h", "lhu": "hu", "lb": "b", "lbu": "bu"}[name]
        size = {"w": 4, "h": 2, "hu": 2, "b": 1, "bu": 1}[kind]
        addr &= ~(size - 1) & MASK32
        shift = addr & 3
        post = (instr.rs1, (a + instr.imm) & MASK32) if name == "lwp" else None
        out.access = Access(False, addr & ~3 & MASK32, ((1 << size) - 1) << shift, 0, kind,
                            shift, instr.rd, post)
    elif name in STORES:
        addr = a if name == "swp" else (a + instr.imm) & MASK32
        size = {"sw": 4, "swp": 4, "sh": 2, "sb": 1}[name]
        addr &= ~(size - 1) & MASK32
        shift = addr & 3
        data = (state[instr.rs2] & ((1 << (8 * size)) - 1)) << (8 * shift)
        post = (instr.rs1, (a + instr.imm) & MASK32) if name == "swp" else None
        out.access = Access(True, addr & ~3 & MASK32, ((1 << size) - 1) << shift,
                            data & MASK32, "w", shift, 0, post)
    elif name in BRANCHES:
        out.beats = [None]
        if branch_taken(name, a, b):
            out.next_pc = (pc + 4 * instr.imm) & MASK32
    elif name == "jal":
        out.beats = [(instr.rd, seq)]
        out.next_pc = (pc + 4 * instr.imm) & MASK32
    elif name == "jalr":
        out.beats = [(instr.rd, seq)]
        out.next_pc = (a + instr.imm) & ~3 & MASK32
    elif name == "j":
        out.beats = [None]
        out.next_pc = (pc + 4 * instr.imm) & MASK32
    elif name == "jr":
        out.beats = [None]
        out.next_pc = (a + instr.imm) & ~3 & MASK32
    return out


# -----------------------------------------------------------------------------
# Assembler
# -----------------------------------------------------------------------------

class AsmError(Exception):
    pass


@dataclass
class Program:
    """Assembled image: word address to word, with its symbols and source text."""

    image: dict
    symbols: dict
    entry: int = 0
    source: str = ""
    meta: dict = field(default_factory=dict)


MEMORY_OPERAND = re.compile(r"^(.*)\((\w+)\)$")


def parse_register(text, nstate):
    text = text.strip().lower()
    if text in CONTROL_NAMES:
        index = CONTROL_NAMES[text]
    elif re.fullmatch(r"r\d+", text):
        index = int(text[1:])
    else:
        raise AsmError(f"not a register: {text}")
    if index >= nstate:
        raise AsmError(f"register {text} beyond NSTATE = {nstate}")
    return index


def evaluate(text, symbols, final):
    """Integer of a literal, a symbol, symbol+offset, %hi(x) or %lo(x)."""
    text = text.strip()
    for prefix, part in (("%hi(", "hi"), ("%lo(", "lo")):
        if text.startswith(prefix) and text.endswith(")"):
            value = evaluate(text[len(prefix):-1], symbols, final) & MASK32
            return value >> 12 if part == "hi" else value & 0xFFF
    match = re.fullmatch(r"([A-Za-z_.][\w.]*)\s*([+-]\s*\w+)?", text)
    if match and not re.fullmatch(r"[+-]?(0x[0-9a-fA-F_]+|\d+)", text):
        name = match.group(1)
        if name not in symbols:
            if final:
                raise AsmError(f"undefined symbol {name}")
            return 0
        value = symbols[name]
        if match.group(2):
            value += int(match.group(2).replace(" ", ""), 0)
        return value
    try:
        return int(text.replace("_", ""), 0)
    except ValueError as error:
        raise AsmError(f"bad value {text}") from error


def split_operands(text):
    text = text.strip()
    if not text:
        return []
    return [item.strip() for item in text.split(",")]


def expand(mnemonic, operands, pc, symbols, nstate, final):
    """Instrs of one source line."""
    reg = lambda text: parse_register(text, nstate)  # noqa: E731
    value = lambda text: evaluate(text, symbols, final)  # noqa: E731

    def offset(target, bits):
        delta = value(target) - pc
        if delta % 4:
            raise AsmError(f"target {target} not word aligned")
        words = delta // 4
        if final and not -(1 << (bits - 1)) <= words < (1 << (bits - 1)):
            raise AsmError(f"target {target} out of reach")
        return words

    def imm14(text, unsigned=False):
        number = value(text)
        low, high = (0, 1 << 14) if unsigned else (-(1 << 13), 1 << 13)
        if final and not low <= number < high:
            raise AsmError(f"immediate {text} out of range")
        return number

    if mnemonic == "li":
        number = value(operands[1]) & MASK32
        rd = reg(operands[0])
        return [Instr("lui", rd=rd, imm=number >> 12), Instr("ori", rd=rd, rs1=rd, imm=number & 0xFFF)]
    if mnemonic == "mv":
        return [Instr("addi", rd=reg(operands[0]), rs1=reg(operands[1]))]
    if mnemonic not in OPCODES:
        raise AsmError(f"unknown mnemonic {mnemonic}")

    fmt = OPCODES[mnemonic][1]
    ops = operands
    if fmt == "none":
        return [Instr(mnemonic)]
    if fmt == "r":
        return [Instr(mnemonic, rd=reg(ops[0]), rs1=reg(ops[1]), rs2=reg(ops[2]))]
    if fmt == "r2":
        return [Instr(mnemonic, rd=reg(ops[0]), rs1=reg(ops[1]))]
    if fmt == "i":
        return [Instr(mnemonic, rd=reg(ops[0]), rs1=reg(ops[1]),
                      imm=imm14(ops[2], mnemonic in UNSIGNED_IMM))]
    if fmt == "u":
        return [Instr(mnemonic, rd=reg(ops[0]), imm=value(ops[1]) & 0xFFFFF)]
    if fmt == "z":
        return [Instr(mnemonic, rd=reg(ops[0]))]
    if fmt in ("load", "store"):
        match = MEMORY_OPERAND.match(ops[1])
        if not match:
            raise AsmError(f"expected offset(base): {ops[1]}")
        base = reg(match.group(2))
        disp = imm14(match.group(1) or "0")
        if fmt == "load":
            return [Instr(mnemonic, rd=reg(ops[0]), rs1=base, imm=disp)]
        return [Instr(mnemonic, rs2=reg(ops[0]), rs1=base, imm=disp)]
    if fmt in ("loadp", "storep"):
        base = reg(ops[1].strip("() "))
        disp = imm14(ops[2])
        if fmt == "loadp":
            return [Instr(mnemonic, rd=reg(ops[0]), rs1=base, imm=disp)]
        return [Instr(mnemonic, rs2=reg(ops[0]), rs1=base, imm=disp)]
    if fmt == "b":
        return [Instr(mnemonic, rs1=reg(ops[0]), rs2=reg(ops[1]), imm=offset(ops[2], 14))]
    if fmt == "jal":
        return [Instr(mnemonic, rd=reg(ops[0]), imm=offset(ops[1], 20))]
    if fmt == "j":
        return [Instr(mnemonic, imm=offset(ops[0], 26))]
    if fmt == "jr":
        return [Instr(mnemonic, rs1=reg(ops[0]), imm=imm14(ops[1]) if len(ops) > 1 else 0)]
    if fmt == "scall":
        return [Instr(mnemonic, imm=value(ops[0]) & 0xFF)]
    if fmt == "rdin":
        sel = ops[1].strip().lower()
        return [Instr(mnemonic, rd=reg(ops[0]),
                      imm={"irq": RDIN_IRQ, "aux": RDIN_AUX}.get(sel, None) if sel in ("irq", "aux")
                      else value(sel) & 1)]
    raise AsmError(f"no format for {mnemonic}")


def assemble(text, nstate=64, entry=0):
    """Program of an assembler text. Two passes, the first for labels."""
    symbols = {}
    for final in (False, True):
        image = {}
        pc = entry
        for number, raw in enumerate(text.splitlines(), 1):
            line = raw.split("#")[0].split(";")[0].strip()
            try:
                while True:
                    match = re.match(r"^([A-Za-z_.][\w.]*)\s*:\s*", line)
                    if not match:
                        break
                    if not final:
                        if match.group(1) in symbols:
                            raise AsmError(f"label {match.group(1)} defined twice")
                        symbols[match.group(1)] = pc
                    line = line[match.end():]
                if not line:
                    continue
                parts = line.split(None, 1)
                mnemonic = parts[0].lower()
                operands = split_operands(parts[1] if len(parts) > 1 else "")
                if mnemonic == ".org":
                    pc = evaluate(operands[0], symbols, True)
                elif mnemonic == ".equ":
                    symbols[operands[0]] = evaluate(operands[1], symbols, True)
                elif mnemonic == ".word":
                    for operand in operands:
                        image[pc] = evaluate(operand, symbols, final) & MASK32
                        pc += 4
                elif mnemonic == ".space":
                    pc += 4 * evaluate(operands[0], symbols, True)
                elif mnemonic == ".align":
                    step = evaluate(operands[0], symbols, True)
                    pc = (pc + step - 1) // step * step
                else:
                    for instr in expand(mnemonic, operands, pc, symbols, nstate, final):
                        if pc in image and final:
                            raise AsmError(f"address 0x{pc:08x} written twice")
                        image[pc] = encode(instr)
                        pc += 4
            except (AsmError, IndexError) as error:
                raise AsmError(f"line {number}: {raw.strip()}: {error}") from error
    return Program(image, symbols, entry, text)


def disassemble(program):
    """One line per word, for logs."""
    return "\n".join(f"{addr:08x}: {word:08x}  {decode(word).text()}"
                     for addr, word in sorted(program.image.items()))
