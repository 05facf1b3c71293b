# =============================================================================
# core.py : system, golden executor and cycle model of a lockstep core
# =============================================================================

import random
from collections import Counter, deque
from dataclasses import dataclass, field

from . import isa
from .isa import MASK32, STATUS

# -----------------------------------------------------------------------------
# Platform map
# -----------------------------------------------------------------------------

CODE_BASE = 0x00000000
CODE_SIZE = 0x00010000
DATA_BASE = 0x00020000
DATA_SIZE = 0x00001000
DEVICE_BASE = 0x40000000
DEVICE_SIZE = 0x00000100

# Device registers, offsets from DEVICE_BASE
DEV_SCRATCH = 0x00      # eight words, plain read and write
DEV_COUNTER = 0x20      # a read returns the count and increments it
DEV_FIFO = 0x24         # a write pushes, a read pops (zero when empty)
DEV_LFSR = 0x28         # a read steps the LFSR and returns it, a write seeds it
DEV_LEVEL = 0x2C        # FIFO level
DEV_IRQ_SET = 0x30      # a write sets irq_i lines
DEV_IRQ_CLR = 0x34      # a write clears irq_i lines
DEV_IRQ_STATE = 0x38    # irq_i lines driven by the device
DEV_AUX = 0x3C          # aux_i lines
DEV_LOG = 0x40          # write-only sink
DEV_LAST = 0x44

LFSR_RESET = 0xACE1


def window(base, size):
    """(base, mask) of an aligned power-of-two window in checker terms."""
    assert size & (size - 1) == 0 and base % size == 0
    return base, ~(size - 1) & MASK32 & ~3


DEFAULT_WINDOWS = (window(CODE_BASE, CODE_SIZE), window(DATA_BASE, DATA_SIZE))


def merge(old, data, be):
    mask = 0
    for lane in range(4):
        if be >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask | data & mask) & MASK32


class Device:
    """Device registers with read side effects, and the irq_i and aux_i lines they drive."""

    def __init__(self):
        self.scratch = [0] * 8
        self.counter = 0
        self.fifo = deque()
        self.lfsr = LFSR_RESET
        self.irq = 0
        self.aux = 0
        self.log = []

    def read(self, offset):
        """(data, error) of a read, with its side effect applied."""
        if offset < DEV_COUNTER:
            return self.scratch[offset // 4], False
        if offset == DEV_COUNTER:
            value = self.counter
            self.counter = (self.counter + 1) & MASK32
            return value, False
        if offset == DEV_FIFO:
            return (self.fifo.popleft() if self.fifo else 0), False
        if offset == DEV_LFSR:
            bit = (self.lfsr ^ self.lfsr >> 2 ^ self.lfsr >> 3 ^ self.lfsr >> 5) & 1
            self.lfsr = (self.lfsr >> 1 | bit << 31) & MASK32
            return self.lfsr, False
        if offset == DEV_LEVEL:
            return len(self.fifo), False
        if offset == DEV_IRQ_STATE:
            return self.irq, False
        if offset == DEV_AUX:
            return self.aux, False
        return 0, True

    def write(self, offset, data, be):
        """Error flag of a write, with its effect applied."""
        if offset < DEV_COUNTER:
            self.scratch[offset // 4] = merge(self.scratch[offset // 4], data, be)
        elif offset == DEV_COUNTER:
            self.counter = merge(self.counter, data, be)
        elif offset == DEV_FIFO:
            self.fifo.append(merge(0, data, be))
        elif offset == DEV_LFSR:
            self.lfsr = merge(self.lfsr, data, be) or LFSR_RESET
        elif offset == DEV_IRQ_SET:
            self.irq |= merge(0, data, be)
        elif offset == DEV_IRQ_CLR:
            self.irq &= ~merge(0, data, be) & MASK32
        elif offset == DEV_AUX:
            self.aux = merge(self.aux, data, be)
        elif offset == DEV_LOG:
            self.log.append(merge(0, data, be))
        else:
            return True
        return False


class System:
    """Memory inside the windows, device registers outside them, errors elsewhere."""

    def __init__(self, image=None, windows=DEFAULT_WINDOWS, memory_regions=None):
        self.windows = list(windows)
        # Memory exists where a window is, unless regions are given
        self.regions = list(memory_regions) if memory_regions else [
            (base, (~mask & MASK32) + 4) for base, mask in self.windows]
        self.memory = {}
        for addr, word in (image or {}).items():
            self.memory[addr & ~3] = word & MASK32
        self.device = Device()

    def is_memory(self, addr):
        """Checker classification: word address inside an enabled window."""
        return any(((addr ^ base) & mask) == 0 for base, mask in self.windows)

    def has_memory(self, addr):
        return any(base <= addr < base + size for base, size in self.regions)

    def fetch(self, addr):
        addr &= ~3 & MASK32
        if self.has_memory(addr):
            return self.memory.get(addr, 0), False
        return 0, True

    def read(self, addr, be=0xF):
        """(data, error) of a data read, with any device side effect."""
        addr &= ~3 & MASK32
        if self.has_memory(addr):
            return self.memory.get(addr, 0), False
        if DEVICE_BASE <= addr < DEVICE_BASE + DEVICE_SIZE:
            return self.device.read(addr - DEVICE_BASE)
        return 0, True

    def write(self, addr, data, be):
        addr &= ~3 & MASK32
        if self.has_memory(addr):
            self.memory[addr] = merge(self.memory.get(addr, 0), data, be)
            return False
        if DEVICE_BASE <= addr < DEVICE_BASE + DEVICE_SIZE:
            return self.device.write(addr - DEVICE_BASE, data, be)
        return True

    @property
    def irq(self):
        return self.device.irq

    @property
    def aux(self):
        return self.device.aux


# -----------------------------------------------------------------------------
# Golden executor
# -----------------------------------------------------------------------------

@dataclass
class Retired:
    """One instruction as the retire stream reports it."""

    pc: int
    beats: list
    next_pc: int
    access: bool
    text: str = ""

    def stream(self):
        """Beats as (we, index, data, last, next_pc, access) tuples."""
        rows = []
        for number, beat in enumerate(self.beats):
            last = number == len(self.beats) - 1
            we = beat is not None
            rows.append((int(we), beat[0] if we else 0, beat[1] if we else 0, int(last),
                         self.next_pc if last else 0, int(self.access) if last else 0))
        return rows


def bus_event(write, addr, be, data):
    return ("write" if write else "read", addr & MASK32, be, data & MASK32)


class Executor:
    """Architectural run of a program, one instruction per step.

    Interrupts are taken at an instruction boundary when STATUS.IE is set and a
    line of irq_i (device lines and static lines) is set in IMASK. Device writes
    take effect at once, so a program has to make a device read between raising
    a line and enabling it for the cycle model to agree.
    """

    def __init__(self, program, nstate=64, state_reset=None, boot_pc=None, irq_width=16,
                 aux_width=8, system=None, windows=DEFAULT_WINDOWS, static_irq=0, max_beats=4):
        self.nstate = nstate
        self.irq_width = irq_width
        self.aux_width = aux_width
        self.max_beats = max_beats
        self.static_irq = static_irq
        self.state = list(state_reset) if state_reset else [0] * nstate
        assert len(self.state) == nstate
        self.pc = program.entry if boot_pc is None else boot_pc
        self.system = system or System(program.image, windows)
        self.halted = False
        self.retired = []
        self.events = []

    def irq_lines(self):
        return (self.system.irq | self.static_irq) & ((1 << self.irq_width) - 1)

    def aux_lines(self):
        return self.system.aux & ((1 << self.aux_width) - 1)

    def step(self):
        state = self.state
        pending = isa.pending_lines(state, self.irq_lines(), self.irq_width)
        if state[STATUS] & isa.STATUS_IE and pending:
            outcome = isa.interrupt_outcome(state, self.pc, pending)
        else:
            word, error = self.system.fetch(self.pc)
            outcome = isa.execute(state, self.pc, word, self.nstate, self.irq_lines(),
                                  self.aux_lines(), error)
        beats = outcome.beats
        access = outcome.access
        if access:
            if access.write:
                self.system.write(access.addr, access.wdata, access.be)
                self.events.append(bus_event(True, access.addr, access.be, access.wdata))
                beats = access.beats()
            else:
                data, error = self.system.read(access.addr, access.be)
                if not self.system.is_memory(access.addr):
                    self.events.append(bus_event(False, access.addr, access.be, data))
                beats = access.beats(data, error)
        assert 1 <= len(beats) <= self.max_beats, f"{len(beats)} beats at 0x{self.pc:08x}"
        for beat in beats:
            if beat is not None:
                state[beat[0]] = beat[1] & MASK32
        record = Retired(self.pc, beats, outcome.next_pc, access is not None, outcome.text)
        self.retired.append(record)
        self.pc = outcome.next_pc
        self.halted = outcome.halt
        return record

    def run(self, limit=200000):
        for _ in range(limit):
            if self.halted:
                return self
            self.step()
        raise RuntimeError(f"program did not halt within {limit} instructions")


# -----------------------------------------------------------------------------
# Cycle model
# -----------------------------------------------------------------------------

@dataclass
class CoreIn:
    """Inputs of a core in one cycle, as the checker drives them."""

    fetch_req_ready: int = 0
    fetch_rsp_valid: int = 0
    fetch_rsp_data: int = 0
    fetch_rsp_error: int = 0
    data_req_ready: int = 0
    data_rsp_valid: int = 0
    data_rsp_rdata: int = 0
    data_rsp_error: int = 0
    irq: int = 0
    aux_in: int = 0
    flush: int = 0
    restore_valid: int = 0
    restore_index: int = 0
    restore_data: int = 0
    restart: int = 0
    restart_pc: int = 0


@dataclass
class CoreOut:
    """Outputs of a core in one cycle. Field names follow the checker's core ports."""

    fetch_req_valid: int = 0
    fetch_req_addr: int = 0
    data_req_valid: int = 0
    data_req_addr: int = 0
    data_req_write: int = 0
    data_req_be: int = 0
    data_req_wdata: int = 0
    retire_valid: int = 0
    retire_we: int = 0
    retire_index: int = 0
    retire_data: int = 0
    retire_last: int = 0
    retire_next_pc: int = 0
    retire_access: int = 0
    aux_out: int = 0


FETCH_FIELDS = ("fetch_req_valid", "fetch_req_addr")
DATA_FIELDS = ("data_req_valid", "data_req_addr", "data_req_write", "data_req_be",
               "data_req_wdata")
RETIRE_FIELDS = ("retire_valid", "retire_we", "retire_index", "retire_data", "retire_last",
                 "retire_next_pc", "retire_access")


@dataclass
class Timing:
    """Microarchitectural timing of a core pair, drawn from one seed.

    fetch_depth    fetches in flight or buffered at most
    rob_beats      beats waiting to retire at most (at least a trap's worth)
    data_depth     data requests taken and awaiting their answers at most
    fetch_gap      chance in 256 of leaving a fetch slot idle
    issue_gap      chance in 256 of an issue bubble, repeated
    """

    seed: int = 1
    fetch_depth: int = 3
    rob_beats: int = 6
    data_depth: int = 2
    fetch_gap: int = 24
    issue_gap: int = 32

    @classmethod
    def fast(cls, seed=1):
        """No bubbles and the deepest queues, for throughput measurements."""
        return cls(seed=seed, fetch_depth=6, rob_beats=8, data_depth=4, fetch_gap=0,
                   issue_gap=0)

    @classmethod
    def from_seed(cls, seed):
        draw = random.Random(seed)
        return cls(seed=seed or 1,
                   fetch_depth=draw.choice((1, 2, 3, 4, 6)),
                   rob_beats=draw.choice((4, 5, 6, 8)),
                   data_depth=draw.choice((1, 2, 4)),
                   fetch_gap=draw.choice((0, 8, 32, 96)),
                   issue_gap=draw.choice((0, 16, 48, 128)))


class RobEntry:
    __slots__ = ("outcome", "beats", "ready", "access", "sent", "answered_at")

    def __init__(self, outcome, beats, ready):
        self.outcome = outcome
        self.beats = beats
        self.ready = ready
        self.access = outcome.access is not None
        self.sent = 0
        self.answered_at = None


class CoreModel:
    """Cycle model of one core, following the core contract of the checker.

    Outputs are registered: outputs() gives this cycle's values, and clock(inputs)
    takes the inputs sampled at the clock edge and moves to the next cycle.

    The pipeline is fetch (a queue of fetch_depth requests and buffered words),
    issue (in order, executes on a speculative copy of the state) and a reorder
    queue of beats that retires one beat per cycle. A load stops issue until its
    answer. A store does not, so younger instructions, and one younger data
    request, can be presented before it retires. The timing draws come from a
    generator that restarts from the timing seed at reset and flush, so the lead
    and the trail core stay in step after a rollback.
    """

    def __init__(self, nstate=64, state_reset=None, timing=None, irq_width=16, aux_in_width=8,
                 aux_out_width=8, max_beats=4, noise_seed=None, name="core"):
        assert max_beats >= isa.ISA_MAX_BEATS, "the model needs four beats for a trap"
        self.nstate = nstate
        self.state_reset = list(state_reset) if state_reset else [0] * nstate
        assert len(self.state_reset) == nstate
        self.timing = timing or Timing()
        self.irq_mask = (1 << irq_width) - 1
        self.irq_width = irq_width
        self.aux_in_mask = (1 << aux_in_width) - 1
        self.aux_out_mask = (1 << aux_out_width) - 1
        self.max_beats = max_beats
        self.name = name
        self.errors = []
        self.tolerate_stray = False
        self.stats = Counter()
        self.cycle = 0
        self.out = CoreOut()

        # Datapath registers are not reset, so their idle values differ per instance
        noise = random.Random(noise_seed)
        self.out.fetch_req_addr = noise.getrandbits(32)
        self.out.data_req_addr = noise.getrandbits(32)
        self.out.data_req_wdata = noise.getrandbits(32)
        self.out.data_req_be = noise.getrandbits(4)
        self.out.data_req_write = noise.getrandbits(1)
        self.out.retire_data = noise.getrandbits(32)
        self.out.retire_next_pc = noise.getrandbits(32)
        self.out.retire_index = noise.getrandbits(6) % nstate
        self.reset()

    # -------------------------------------------------------------------------
    # Reset, flush, restore, restart
    # -------------------------------------------------------------------------

    def reset(self):
        self.arch = list(self.state_reset)
        self.retired_count = 0
        self.flush()

    def flush(self):
        self.tolerate_stray = False
        self.running = False
        self.halted = False
        self.spec = list(self.arch)
        self.rng = self.timing.seed & MASK32 or 1
        self.epoch = 0
        self.fetch_pc = 0
        self.issue_pc = 0
        self.fetch_pending = None
        self.fetch_outstanding = deque()
        self.fetch_buffer = deque()
        self.data_pending = None
        self.data_outstanding = deque()
        self.rob = deque()
        self.rob_beats = 0
        self.load_wait = False
        self.issue_delay = 0
        out = self.out
        out.fetch_req_valid = 0
        out.data_req_valid = 0
        out.retire_valid = 0
        self.update_aux()

    def restart(self, pc):
        self.flush()
        self.running = True
        self.fetch_pc = pc & ~3 & MASK32
        self.issue_pc = self.fetch_pc

    def update_aux(self):
        self.out.aux_out = self.arch[STATUS] & self.aux_out_mask

    # -------------------------------------------------------------------------
    # Timing draws
    # -------------------------------------------------------------------------

    def draw(self):
        """Next byte of the timing generator (xorshift32)."""
        value = self.rng
        value ^= (value << 13) & MASK32
        value ^= value >> 17
        value ^= (value << 5) & MASK32
        self.rng = value
        return value & 0xFF

    # -------------------------------------------------------------------------
    # One clock edge
    # -------------------------------------------------------------------------

    def outputs(self):
        return self.out

    def clock(self, inp):
        """Advance one cycle with the inputs sampled at the clock edge."""
        self.cycle += 1
        # A response in the flush cycle itself was owed and is dropped here
        if inp.flush:
            self.flush()
            self.apply_restore(inp)
            if inp.restart:
                self.restart(inp.restart_pc)
            return
        self.apply_restore(inp)
        if not self.running:
            self.check_stray(inp)
            if inp.restart:
                self.restart(inp.restart_pc)
            return
        if inp.restart:
            self.errors.append(f"cycle {self.cycle}: restart while running")

        self.take_fetch(inp)
        self.take_data(inp)
        self.retire()
        self.issue(inp)
        self.request_fetch()
        self.update_aux()

    def apply_restore(self, inp):
        if inp.restore_valid:
            index = inp.restore_index
            if index >= self.nstate:
                self.errors.append(f"cycle {self.cycle}: restore of entry {index}")
                return
            self.arch[index] = inp.restore_data & MASK32
            self.spec[index] = inp.restore_data & MASK32
            self.update_aux()

    def check_stray(self, inp):
        # A response with nothing owed to the core means the checker failed to
        # absorb it after a flush
        if self.tolerate_stray:
            return
        if inp.fetch_rsp_valid:
            self.errors.append(f"cycle {self.cycle}: fetch response to an idle core")
        if inp.data_rsp_valid:
            self.errors.append(f"cycle {self.cycle}: data response to an idle core")

    # Fetch handshake and responses
    def take_fetch(self, inp):
        out = self.out
        if out.fetch_req_valid and inp.fetch_req_ready:
            self.fetch_outstanding.append(self.fetch_pending)
            self.fetch_pending = None
            out.fetch_req_valid = 0
        if inp.fetch_rsp_valid:
            if not self.fetch_outstanding:
                if not self.tolerate_stray:
                    self.errors.append(f"cycle {self.cycle}: fetch response with none owed")
                return
            addr, epoch = self.fetch_outstanding.popleft()
            if epoch == self.epoch and not self.halted:
                self.fetch_buffer.append((addr, inp.fetch_rsp_data & MASK32,
                                          bool(inp.fetch_rsp_error)))

    # Data handshake and responses
    def take_data(self, inp):
        out = self.out
        if out.data_req_valid and inp.data_req_ready:
            self.data_outstanding.append(self.data_pending)
            self.data_pending = None
            out.data_req_valid = 0
        if inp.data_rsp_valid:
            if not self.data_outstanding:
                if not self.tolerate_stray:
                    self.errors.append(f"cycle {self.cycle}: data response with none owed")
                return
            entry = self.data_outstanding.popleft()
            access = entry.outcome.access
            if access.write:
                beats = access.beats()
            else:
                beats = access.beats(inp.data_rsp_rdata & MASK32, bool(inp.data_rsp_error))
                for beat in beats:
                    if beat is not None:
                        self.spec[beat[0]] = beat[1]
                self.load_wait = False
            self.rob_beats += len(beats) - len(entry.beats)
            entry.beats = beats
            entry.ready = True
            entry.answered_at = self.cycle

    # Retire: choose the beat presented in the next cycle
    def retire(self):
        out = self.out
        if not self.rob or not self.rob[0].ready:
            out.retire_valid = 0
            return
        entry = self.rob[0]
        beat = entry.beats[entry.sent]
        entry.sent += 1
        last = entry.sent == len(entry.beats)
        out.retire_valid = 1
        out.retire_we = int(beat is not None)
        out.retire_index = beat[0] if beat is not None else 0
        out.retire_data = beat[1] if beat is not None else 0
        out.retire_last = int(last)
        out.retire_next_pc = entry.outcome.next_pc if last else 0
        out.retire_access = int(entry.access) if last else 0
        if beat is not None:
            self.arch[beat[0]] = beat[1]
        self.rob_beats -= 1
        if last:
            self.rob.popleft()
            self.retired_count += 1
            # The last beat shows in the cycle after this edge
            if entry.answered_at is not None:
                self.stats[f"retired_{self.cycle + 1 - entry.answered_at}_after_answer"] += 1
            if entry.answered_at is not None and self.cycle + 1 - entry.answered_at > 2:
                self.errors.append(f"cycle {self.cycle}: instruction at "
                                   f"0x{entry.outcome.pc:08x} retired "
                                   f"{self.cycle + 1 - entry.answered_at} cycles after its answer")

    def data_port_free(self, outcome):
        """A data request may go out once every older beat can retire before its answer.

        Older stores that have been taken and await their answers may stay
        ahead. Answers come in order, one per cycle, and each store's single
        beat retires in the cycle after its answer, so the new instruction is
        at the head of the queue by the time its own answer arrives.
        """
        if self.data_pending is not None:
            return False
        if len(self.data_outstanding) >= self.timing.data_depth:
            return False
        if len(self.rob) != len(self.data_outstanding):
            return False
        return all(entry.outcome.access.write and len(entry.beats) == 1 and not entry.ready
                   for entry in self.rob)

    # Issue: at most one instruction or interrupt entry per cycle
    def issue(self, inp):
        if self.halted or self.load_wait:
            return
        if self.issue_delay:
            self.issue_delay -= 1
            return
        pending = isa.pending_lines(self.spec, inp.irq & self.irq_mask, self.irq_width)
        interrupt = bool(self.spec[STATUS] & isa.STATUS_IE and pending)
        if interrupt:
            outcome = isa.interrupt_outcome(self.spec, self.issue_pc, pending)
        else:
            if not self.fetch_buffer:
                return
            pc, word, error = self.fetch_buffer[0]
            if pc != self.issue_pc:
                self.errors.append(f"cycle {self.cycle}: buffered fetch 0x{pc:08x}, "
                                   f"issue expects 0x{self.issue_pc:08x}")
            outcome = isa.execute(self.spec, pc, word, self.nstate, inp.irq & self.irq_mask,
                                  inp.aux_in & self.aux_in_mask, error)
            if outcome.access and not self.data_port_free(outcome):
                return

        # A load's beats are known only at its answer, two at most
        needed = 2 if outcome.access else len(outcome.beats)
        if self.rob_beats + needed > self.timing.rob_beats:
            return
        if not interrupt:
            self.fetch_buffer.popleft()

        access = outcome.access
        if access:
            if self.rob:
                self.stats["request_ahead_of_retire"] += 1
            if self.data_outstanding:
                self.stats["request_behind_store"] += 1
            if self.out.retire_valid:
                self.stats["request_with_older_beat"] += 1
            beats = access.beats() if access.write else [None]
            entry = RobEntry(outcome, beats, False)
            out = self.out
            out.data_req_valid = 1
            out.data_req_addr = access.addr
            out.data_req_write = int(access.write)
            out.data_req_be = access.be
            out.data_req_wdata = access.wdata if access.write else 0
            self.data_pending = entry
            if access.write:
                for beat in beats:
                    if beat is not None:
                        self.spec[beat[0]] = beat[1]
            else:
                self.load_wait = True
        else:
            entry = RobEntry(outcome, outcome.beats, True)
            for beat in outcome.beats:
                if beat is not None:
                    self.spec[beat[0]] = beat[1]
        if len(entry.beats) > self.max_beats:
            self.errors.append(f"cycle {self.cycle}: {len(entry.beats)} beats")
        self.rob.append(entry)
        self.rob_beats += len(entry.beats)

        if outcome.next_pc != (outcome.pc + 4) & MASK32 or outcome.trap:
            self.epoch += 1
            self.fetch_buffer.clear()
            self.fetch_pc = outcome.next_pc
        self.issue_pc = outcome.next_pc
        if outcome.halt:
            self.halted = True
            self.fetch_buffer.clear()
        if self.timing.issue_gap:
            while self.issue_delay < 3 and self.draw() < self.timing.issue_gap:
                self.issue_delay += 1

    # Fetch: present the next request when the queue has room
    def request_fetch(self):
        if self.fetch_pending is not None or self.halted:
            return
        if len(self.fetch_outstanding) + len(self.fetch_buffer) >= self.timing.fetch_depth:
            return
        if self.timing.fetch_gap and self.draw() < self.timing.fetch_gap:
            return
        self.fetch_pending = (self.fetch_pc, self.epoch)
        self.out.fetch_req_valid = 1
        self.out.fetch_req_addr = self.fetch_pc
        self.fetch_pc = (self.fetch_pc + 4) & MASK32

    # -------------------------------------------------------------------------
    # Views
    # -------------------------------------------------------------------------

    @property
    def idle(self):
        """Halted with nothing left to retire or answer."""
        return (self.halted and not self.rob and self.data_pending is None
                and not self.data_outstanding and not self.out.retire_valid)

    def group_valid(self, group):
        out = self.out
        return (out.fetch_req_valid, out.data_req_valid, out.retire_valid, 1)[group]


# -----------------------------------------------------------------------------
# Compared payloads, numbered as the checker numbers them
# -----------------------------------------------------------------------------

GROUP_FETCH = 0
GROUP_DATA = 1
GROUP_RETIRE = 2
GROUP_AUX = 3
GROUP_NAMES = ("FETCH", "DATA", "RETIRE", "AUX")
PAYLOAD_BITS = (32, 69, 73, None)


def payload(out, group):
    """Payload of a group as one integer, bit 0 first as INJECT numbers it."""
    if group == GROUP_FETCH:
        return out.fetch_req_addr
    if group == GROUP_DATA:
        return (out.data_req_addr | out.data_req_wdata << 32 | out.data_req_be << 64
                | out.data_req_write << 68)
    if group == GROUP_RETIRE:
        return (out.retire_data | out.retire_next_pc << 32 | out.retire_index << 64
                | out.retire_we << 70 | out.retire_last << 71 | out.retire_access << 72)
    return out.aux_out


def set_payload(out, group, value):
    if group == GROUP_FETCH:
        out.fetch_req_addr = value & MASK32
    elif group == GROUP_DATA:
        out.data_req_addr = value & MASK32
        out.data_req_wdata = value >> 32 & MASK32
        out.data_req_be = value >> 64 & 0xF
        out.data_req_write = value >> 68 & 1
    elif group == GROUP_RETIRE:
        out.retire_data = value & MASK32
        out.retire_next_pc = value >> 32 & MASK32
        out.retire_index = value >> 64 & 0x3F
        out.retire_we = value >> 70 & 1
        out.retire_last = value >> 71 & 1
        out.retire_access = value >> 72 & 1
    else:
        out.aux_out = value


def payload_bits(group, aux_out_width=8):
    return PAYLOAD_BITS[group] if group != GROUP_AUX else aux_out_width


# -----------------------------------------------------------------------------
# Core alone on the system
# -----------------------------------------------------------------------------

class BusPort:
    """System side of one bus: random ready, in-order answers after random delays."""

    def __init__(self, rng, ready_chance=0.7, delay=(1, 4)):
        self.rng = rng
        self.ready_chance = ready_chance
        self.delay = delay
        self.ready = 0
        self.pending = deque()      # (due cycle, data, error)
        self.last_due = 0

    def next_ready(self):
        self.ready = int(self.rng.random() < self.ready_chance)

    def accept(self, cycle, data, error):
        due = max(cycle + self.rng.randint(*self.delay), self.last_due + 1)
        self.last_due = due
        self.pending.append((due, data, error))

    def answer(self, cycle):
        if self.pending and self.pending[0][0] <= cycle:
            return self.pending.popleft()
        return None


@dataclass
class AloneResult:
    events: list
    retired: list
    state: list
    cycles: int
    errors: list = field(default_factory=list)
    inputs: list = None
    outputs: list = None
    stats: dict = None


def run_alone(program, nstate=64, state_reset=None, timing=None, seed=1, irq_width=16,
              aux_width=8, windows=DEFAULT_WINDOWS, static_irq=0, max_cycles=400000,
              ready_chance=0.7, delay=(1, 4), boot_pc=None, flush_at=(), record=False):
    """Cycle model connected straight to the system, with random ready and delays.

    Returns the bus events (writes and device reads), the retire stream as
    (we, index, data, last, next_pc, access) rows, the final state and the
    cycle count. Device writes take effect when the system takes them.

    flush_at lists cycles at which the core is flushed, restored from the state
    after its last complete instruction and restarted at that instruction's
    next PC, as the checker does. Stores and device accesses after the
    checkpoint are not undone, so a program run with flushes must have none.
    With record set, the inputs and outputs of every cycle are kept.
    """
    rng = random.Random(seed)
    system = System(program.image, windows)
    core = CoreModel(nstate, state_reset, timing, irq_width, aux_width, 8,
                     noise_seed=seed)
    fetch = BusPort(rng, ready_chance, delay)
    data = BusPort(rng, ready_chance, delay)
    events, retired, inputs, outputs = [], [], [], []
    start = program.entry if boot_pc is None else boot_pc
    shadow, checkpoint_pc, staged = list(core.arch), start, []
    recovery = deque([CoreIn(restart=1, restart_pc=start)])
    flush_at = set(flush_at)
    cycle = 0
    while cycle < max_cycles:
        cycle += 1
        out = core.outputs()
        if record:
            outputs.append(CoreOut(**vars(out)))
        if out.retire_valid:
            row = (out.retire_we, out.retire_index, out.retire_data, out.retire_last,
                   out.retire_next_pc, out.retire_access)
            retired.append(row)
            if out.retire_we:
                staged.append((out.retire_index, out.retire_data))
            if out.retire_last:
                for index, value in staged:
                    shadow[index] = value
                staged, checkpoint_pc = [], out.retire_next_pc
        if core.idle and not fetch.pending and not recovery:
            break

        if cycle in flush_at:
            # Owed answers are absorbed, as the checker does after a flush
            fetch.pending.clear()
            data.pending.clear()
            staged = []
            recovery = deque([CoreIn(flush=1)]
                             + [CoreIn(restore_valid=1, restore_index=index,
                                       restore_data=value) for index, value in enumerate(shadow)]
                             + [CoreIn(restart=1, restart_pc=checkpoint_pc)])
        if recovery:
            inp = recovery.popleft()
            inp.irq, inp.aux_in = system.irq | static_irq, system.aux
            if record:
                inputs.append(CoreIn(**vars(inp)))
            core.clock(inp)
            continue

        fetch.next_ready()
        data.next_ready()
        inp = CoreIn(irq=(system.irq | static_irq), aux_in=system.aux)
        inp.fetch_req_ready = fetch.ready
        inp.data_req_ready = data.ready
        answer = fetch.answer(cycle)
        if answer:
            inp.fetch_rsp_valid, inp.fetch_rsp_data, inp.fetch_rsp_error = 1, answer[1], answer[2]
        answer = data.answer(cycle)
        if answer:
            inp.data_rsp_valid, inp.data_rsp_rdata, inp.data_rsp_error = 1, answer[1], answer[2]
        if out.fetch_req_valid and fetch.ready:
            word, error = system.fetch(out.fetch_req_addr)
            fetch.accept(cycle, word, int(error))
        if out.data_req_valid and data.ready:
            addr, be = out.data_req_addr, out.data_req_be
            if out.data_req_write:
                error = system.write(addr, out.data_req_wdata, be)
                events.append(bus_event(True, addr, be, out.data_req_wdata))
                data.accept(cycle, 0, 0)
            else:
                word, error = system.read(addr, be)
                if not system.is_memory(addr):
                    events.append(bus_event(False, addr, be, word))
                data.accept(cycle, word, int(error))
        if record:
            inputs.append(CoreIn(**vars(inp)))
        core.clock(inp)
    else:
        raise RuntimeError(f"core did not halt within {max_cycles} cycles")
    return AloneResult(events, retired, list(core.arch), cycle, list(core.errors),
                       inputs if record else None, outputs if record else None,
                       dict(core.stats))
