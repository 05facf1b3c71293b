# =============================================================================
# checker_model.py : transaction-level model of the lockstep checker
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF
BLOCK_ID = 0x544B4C53

# -----------------------------------------------------------------------------
# Codes
# -----------------------------------------------------------------------------

# Recovery steps as STATUS.STEP reports them
START = 0
RUN = 1
FLUSH = 2
DRAIN = 3
RESTORE = 4
RESTART = 5
FATAL = 6

STEP_NAMES = {START: "START", RUN: "RUN", FLUSH: "FLUSH", DRAIN: "DRAIN", RESTORE: "RESTORE",
              RESTART: "RESTART", FATAL: "FATAL"}

# Fatal causes, lowest code recorded first
COMPARE = 1
SELFTEST = 2
QUEUE = 3
DEVICE_READ = 4
CHECKPOINT = 5
PERMANENT = 6
TIMEOUT = 7
MISMATCH = 8

FATAL_NAMES = {0: "NONE", COMPARE: "COMPARE", SELFTEST: "SELFTEST", QUEUE: "QUEUE",
               DEVICE_READ: "DEVICE_READ", CHECKPOINT: "CHECKPOINT", PERMANENT: "PERMANENT",
               TIMEOUT: "TIMEOUT", MISMATCH: "MISMATCH"}

# Self-test states
ST_IDLE = 0
ST_RUNNING = 1
ST_PASS = 2
ST_FAIL = 3

# Compared groups
FETCH = 0
DATA = 1
RETIRE = 2
AUX = 3

# CAUSE bits
CAUSE_MISMATCH = 0x0F
CAUSE_ROLLBACK = 1 << 4
CAUSE_CORRECTED = 1 << 5
CAUSE_PARITY = 1 << 6
CAUSE_BUS_ERROR = 1 << 7
CAUSE_FATAL = 1 << 8
CAUSE_FETCH_STRAY = 1 << 9
CAUSE_DATA_STRAY = 1 << 10
CAUSE_STRAY = CAUSE_FETCH_STRAY | CAUSE_DATA_STRAY
CAUSE_EVENTS = 0xFF | CAUSE_STRAY

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------

ID = 0x000
HWCFG0 = 0x004
HWCFG1 = 0x008
HWCFG2 = 0x00C
CTRL = 0x010
LOCK = 0x014
STATUS = 0x018
CAUSE = 0x01C
RETRY = 0x020
BUS_TIMEOUT = 0x024
SELFTEST_REG = 0x028
INJECT = 0x02C
CHECKPOINT_PC = 0x030
MISMATCH_PC = 0x034
MISMATCH_GROUP = 0x038
BUS_ERR_ADDR = 0x03C
COUNT_ROLLBACK = 0x040
COUNT_MISMATCH = 0x044
COUNT_CORRECTED = 0x048
COUNT_INSTR = 0x04C
MEM_BASE = 0x100
MEM_MASK = 0x104
WINDOW_STRIDE = 0x008

REGISTER_NAMES = {
    ID: "ID", HWCFG0: "HWCFG0", HWCFG1: "HWCFG1", HWCFG2: "HWCFG2", CTRL: "CTRL", LOCK: "LOCK",
    STATUS: "STATUS", CAUSE: "CAUSE", RETRY: "RETRY", BUS_TIMEOUT: "BUS_TIMEOUT",
    SELFTEST_REG: "SELFTEST", INJECT: "INJECT", CHECKPOINT_PC: "CHECKPOINT_PC",
    MISMATCH_PC: "MISMATCH_PC", MISMATCH_GROUP: "MISMATCH_GROUP", BUS_ERR_ADDR: "BUS_ERR_ADDR",
    COUNT_ROLLBACK: "COUNT_ROLLBACK", COUNT_MISMATCH: "COUNT_MISMATCH",
    COUNT_CORRECTED: "COUNT_CORRECTED", COUNT_INSTR: "COUNT_INSTR",
}

# Register    access  locked  reset        writable bits
REGISTERS = {
    ID:              ("RO",  False, BLOCK_ID,   0),
    HWCFG0:          ("RO",  False, None,       0),
    HWCFG1:          ("RO",  False, None,       0),
    HWCFG2:          ("RO",  False, None,       0),
    CTRL:            ("RW",  True,  0x00000001, 0x00007F01),
    LOCK:            ("RW",  False, 0x00000000, 0x00000001),
    STATUS:          ("RO",  False, None,       0),
    CAUSE:           ("W1C", False, 0x00000000, CAUSE_EVENTS),
    RETRY:           ("RW",  True,  0x01000003, 0xFFFF00FF),
    BUS_TIMEOUT:     ("RW",  True,  0x00001000, 0x00FFFFFF),
    SELFTEST_REG:    ("RW",  False, 0x00000000, 0x00000001),
    INJECT:          ("RW",  False, 0x00000000, 0x00007F0F),
    CHECKPOINT_PC:   ("RO",  False, None,       0),
    MISMATCH_PC:     ("RO",  False, 0x00000000, 0),
    MISMATCH_GROUP:  ("RO",  False, 0x00000000, 0),
    BUS_ERR_ADDR:    ("RO",  False, 0x00000000, 0),
    COUNT_ROLLBACK:  ("RO",  False, 0x00000000, 0),
    COUNT_MISMATCH:  ("RO",  False, 0x00000000, 0),
    COUNT_CORRECTED: ("RO",  False, 0x00000000, 0),
    COUNT_INSTR:     ("RO",  False, 0x00000000, 0),
}

MEM_BASE_BITS = 0xFFFFFFFD
MEM_MASK_BITS = 0xFFFFFFFC

# Payload widths of the compared groups, valid bit excluded
FETCH_PAYLOAD_W = 32
DATA_PAYLOAD_W = 69
RETIRE_PAYLOAD_W = 73


# -----------------------------------------------------------------------------
# SECDED (39,32)
# -----------------------------------------------------------------------------

def _secded_columns():
    columns = [value for value in range(64) if bin(value).count("1") >= 2]
    return columns[:32]


SECDED_COLUMNS = _secded_columns()
SECDED_COLUMN_BIT = {column: bit for bit, column in enumerate(SECDED_COLUMNS)}
SECDED_CHECK_UNIT = {1 << bit: bit for bit in range(6)}

CODE_CLEAN = "clean"
CODE_CORRECTED = "corrected"
CODE_DOUBLE = "double"


def _parity(value):
    return bin(value).count("1") & 1


def secded_check(data):
    check = 0
    for bit in range(32):
        if (data >> bit) & 1:
            check ^= SECDED_COLUMNS[bit]
    return check


def secded_encode(data):
    """Code word {overall parity, check[5:0], data[31:0]}."""
    data &= MASK32
    low = (secded_check(data) << 32) | data
    return (_parity(low) << 38) | low


def secded_decode(code):
    """Returns (data, CODE_CLEAN / CODE_CORRECTED / CODE_DOUBLE)."""
    data = code & MASK32
    syndrome = secded_check(data) ^ ((code >> 32) & 0x3F)
    overall = _parity(code & ((1 << 39) - 1))
    if not overall and not syndrome:
        return data, CODE_CLEAN
    if not overall:
        return data, CODE_DOUBLE

    # One bit flipped: the overall bit, a check bit or a data bit
    if syndrome == 0 or syndrome in SECDED_CHECK_UNIT:
        return data, CODE_CORRECTED
    if syndrome in SECDED_COLUMN_BIT:
        return data ^ (1 << SECDED_COLUMN_BIT[syndrome]), CODE_CORRECTED

    # An odd number of flips above one lands on an unused column
    return data, CODE_DOUBLE


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

@dataclass
class Config:
    skew: int = 2
    nstate: int = 64
    queue_depth: int = 12
    max_beats: int = 4
    mem_windows: int = 4
    max_outstanding: int = 4
    irq_w: int = 16
    aux_in_w: int = 8
    aux_out_w: int = 8
    boot_addr: int = 0
    state_reset: list = None

    @classmethod
    def from_name(cls, name, **others):
        """Build from 'SKEW-NSTATE-QUEUE_DEPTH', e.g. '2-64-12'."""
        skew, nstate, queue_depth = (int(part) for part in name.split("-"))
        return cls(skew=skew, nstate=nstate, queue_depth=queue_depth, **others)

    @property
    def name(self):
        return f"{self.skew}-{self.nstate}-{self.queue_depth}"

    def reset_state(self):
        if self.state_reset is None:
            return [0] * self.nstate
        return [value & MASK32 for value in self.state_reset]

    def payload_width(self, group):
        return {FETCH: FETCH_PAYLOAD_W, DATA: DATA_PAYLOAD_W, RETIRE: RETIRE_PAYLOAD_W,
                AUX: self.aux_out_w}[group]


@dataclass(frozen=True)
class Budgets:
    fetch_added: int
    memory_read_added: int
    detection: int
    rollback: int
    selftest_cycles: int

    def memory_read_limit(self, posted_ahead):
        return self.memory_read_added + posted_ahead


def budgets(config):
    """Targets of the build, from the datasheet's budget table."""
    return Budgets(
        fetch_added=0,
        memory_read_added=1,
        detection=config.skew + 2,
        rollback=config.nstate + config.max_beats + config.skew + 16,
        selftest_cycles=selftest_cycles(config),
    )


def selftest_cycles(config):
    # The aux group has no valid bit
    return 2 * ((FETCH_PAYLOAD_W + 1) + (DATA_PAYLOAD_W + 1) + (RETIRE_PAYLOAD_W + 1)
                + config.aux_out_w)


# -----------------------------------------------------------------------------
# Protection outcomes
# -----------------------------------------------------------------------------

ROLLBACK = "rollback"
SET_PARITY = "parity"
CORRECTED_LATER = "corrected"
FATAL_OUTCOME = "fatal"

# Store                     outcome of one flipped bit     fatal cause
PROTECTION = {
    "stage":                (ROLLBACK,                     None),
    "queue":                (ROLLBACK,                     None),
    "queue_committed":      (FATAL_OUTCOME,                QUEUE),
    "rbuf":                 (ROLLBACK,                     None),
    "held_fetch":           (SET_PARITY,                   None),
    "staging_data":         (CORRECTED_LATER,              None),
    "staging_index":        (FATAL_OUTCOME,                CHECKPOINT),
    "shadow":               (CORRECTED_LATER,              None),
    "checkpoint_pc":        (CORRECTED_LATER,              None),
}

# Two flipped bits in a code word
PROTECTION_DOUBLE = {
    "shadow":               (FATAL_OUTCOME,                CHECKPOINT),
    "checkpoint_pc":        (FATAL_OUTCOME,                CHECKPOINT),
}


class ModelError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Registers, recovery and counters
# -----------------------------------------------------------------------------

@dataclass
class Inject:
    armed: bool = False
    core: int = 0
    group: int = 0
    bit: int = 0

    @property
    def value(self):
        return int(self.armed) | (self.core << 1) | (self.group << 2) | (self.bit << 8)


class CheckerModel:
    """Registers and recovery of the checker, advanced by events."""

    def __init__(self, config=None):
        self.config = config or Config()
        self.budgets = budgets(self.config)
        self.dport = None
        self.reset()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def reset(self):
        config = self.config
        self.step = START
        self.fatal_cause = 0
        self.ctrl = REGISTERS[CTRL][2]
        self.lock = 0
        self.cause = 0
        self.retry = REGISTERS[RETRY][2]
        self.bus_timeout = REGISTERS[BUS_TIMEOUT][2]
        self.selftest = ST_IDLE
        self.selftest_done = 0
        self.inject = Inject()
        self.checkpoint_pc = config.boot_addr & MASK32
        self.mismatch_pc = 0
        self.mismatch_group = 0
        self.bus_err_addr = 0
        self.count_rollback = 0
        self.count_mismatch = 0
        self.count_corrected = 0
        self.count_instr = 0
        self.retry_count = 0
        self.since_restart = 0
        self.mem_base = [0] * config.mem_windows
        self.mem_mask = [0] * config.mem_windows
        self.shadow = config.reset_state()
        self.dport = DataPortModel(self)

    # -------------------------------------------------------------------------
    # Fields
    # -------------------------------------------------------------------------

    @property
    def rollback_en(self):
        return bool(self.ctrl & 1)

    @property
    def irq_en(self):
        return (self.ctrl >> 8) & 0x7F

    @property
    def retry_limit(self):
        return self.retry & 0xFF

    @property
    def retry_window(self):
        return (self.retry >> 16) & 0xFFFF

    @property
    def fatal(self):
        return self.step == FATAL

    @property
    def irq(self):
        return bool(self.fatal or self.cause & (CAUSE_BUS_ERROR | CAUSE_STRAY)
                    or self.cause & self.irq_en & 0x7F)

    def hwcfg(self, index):
        config = self.config
        if index == 0:
            return (config.skew | (config.nstate << 8) | (config.queue_depth << 16)
                    | (config.max_beats << 24))
        if index == 1:
            return (config.mem_windows | (config.max_outstanding << 8) | (config.irq_w << 16)
                    | (config.aux_in_w << 24))
        return config.aux_out_w

    # -------------------------------------------------------------------------
    # Address decode
    # -------------------------------------------------------------------------

    def window_of(self, addr):
        """(index, 'base' or 'mask') of a window register, None otherwise."""
        if addr < MEM_BASE or addr & 0x3:
            return None
        index, offset = divmod(addr - MEM_BASE, WINDOW_STRIDE)
        if index >= self.config.mem_windows:
            return None
        return index, "base" if offset == 0 else "mask"

    def is_mapped(self, addr):
        return addr in REGISTERS or self.window_of(addr) is not None

    def is_memory(self, addr):
        """The word address lies in an enabled memory window."""
        for base, mask in zip(self.mem_base, self.mem_mask):
            if base & 1 and ((addr ^ base) & mask & 0xFFFFFFFC) == 0:
                return True
        return False

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    def read(self, addr):
        """(value, slverr) of an APB read."""
        window = self.window_of(addr)
        if window is not None:
            index, kind = window
            return (self.mem_base[index] if kind == "base" else self.mem_mask[index]), False
        if addr not in REGISTERS:
            return 0, True
        return self.peek(addr), False

    def peek(self, addr):
        window = self.window_of(addr)
        if window is not None:
            index, kind = window
            return self.mem_base[index] if kind == "base" else self.mem_mask[index]
        values = {
            ID: BLOCK_ID,
            HWCFG0: self.hwcfg(0),
            HWCFG1: self.hwcfg(1),
            HWCFG2: self.hwcfg(2),
            CTRL: self.ctrl,
            LOCK: self.lock,
            STATUS: (self.step | (self.selftest << 4) | (self.lock << 8)
                     | (int(self.inject.armed) << 9)),
            CAUSE: self.cause | (int(self.fatal) << 8) | (self.fatal_cause << 12),
            RETRY: self.retry,
            BUS_TIMEOUT: self.bus_timeout,
            SELFTEST_REG: self.selftest << 1,
            INJECT: self.inject.value,
            CHECKPOINT_PC: self.checkpoint_pc,
            MISMATCH_PC: self.mismatch_pc,
            MISMATCH_GROUP: self.mismatch_group,
            BUS_ERR_ADDR: self.bus_err_addr,
            COUNT_ROLLBACK: self.count_rollback,
            COUNT_MISMATCH: self.count_mismatch,
            COUNT_CORRECTED: self.count_corrected,
            COUNT_INSTR: self.count_instr,
        }
        return values[addr]

    def write_error(self, addr, data, strb=0xF):
        """Reason an APB write completes with PSLVERR, None when it is taken."""
        if strb != 0xF:
            return "partial strobe"
        if not self.is_mapped(addr):
            return "unmapped"
        window = self.window_of(addr)
        if window is not None:
            return "locked" if self.lock else None
        access, locked, _, _ = REGISTERS[addr]
        if access == "RO":
            return "read-only"
        if locked and self.lock:
            return "locked"
        if addr == LOCK and self.lock:
            return "lock set"
        if addr == INJECT:
            group = (data >> 2) & 0x3
            bit = (data >> 8) & 0x7F
            if bit >= self.config.payload_width(group):
                return "bit beyond payload"
        return None

    def write(self, addr, data, strb=0xF, events=0):
        """APB write; events are CAUSE bits raised in the same cycle. Returns slverr."""
        data &= MASK32
        if self.write_error(addr, data, strb) is not None:
            self.raise_events(events)
            return True
        window = self.window_of(addr)
        if window is not None:
            index, kind = window
            if kind == "base":
                self.mem_base[index] = data & MEM_BASE_BITS
            else:
                self.mem_mask[index] = data & MEM_MASK_BITS
            return False
        bits = REGISTERS[addr][3]
        if addr == CTRL:
            self.ctrl = data & bits
        elif addr == LOCK:
            self.lock |= data & bits
        elif addr == CAUSE:
            self.cause &= ~(data & bits)
        elif addr == RETRY:
            self.retry = data & bits
        elif addr == BUS_TIMEOUT:
            self.bus_timeout = data & bits
        elif addr == SELFTEST_REG:
            if data & 1:
                self.start_selftest()
        elif addr == INJECT:
            self.inject = Inject(bool(data & 1), (data >> 1) & 1, (data >> 2) & 3,
                                 (data >> 8) & 0x7F)
        self.raise_events(events)
        return False

    # -------------------------------------------------------------------------
    # Events
    # -------------------------------------------------------------------------

    def raise_events(self, bits):
        self.cause |= bits & CAUSE_EVENTS

    def go_fatal(self, *causes):
        """Enter FATAL; of the causes of one cycle the lowest code is kept."""
        causes = [cause for cause in causes if cause]
        if not causes or self.step == FATAL:
            return
        self.fatal_cause = min(causes)
        self.step = FATAL
        if self.fatal_cause == SELFTEST:
            self.selftest = ST_FAIL

    def restarted(self):
        """The trail core restarted, back to RUN."""
        if self.step == FATAL:
            return
        self.step = RUN
        self.since_restart = 0
        self.dport.restart()

    def instruction_compared(self, next_pc=None, writes=()):
        """Last beat of an instruction compared equal in RUN."""
        if self.step != RUN:
            raise ModelError(f"instruction compared in {STEP_NAMES[self.step]}")
        self.count_instr = (self.count_instr + 1) & MASK32
        self.since_restart += 1
        if next_pc is not None:
            self.checkpoint_pc = next_pc & MASK32
        for index, value in writes:
            self.shadow[index] = value & MASK32

    def flag(self, groups=0, parity=False, fatal_causes=(), device_read_open=False):
        """A flag raised in one cycle. Returns ROLLBACK, FATAL_OUTCOME or None when ignored.

        groups is the mask of differing groups, parity a parity error that rolls
        back, fatal_causes other fatal causes of the same cycle and
        device_read_open a released device read whose last beat is not compared."""
        if self.step == FATAL:
            return None
        if self.step != RUN:
            if parity:
                self.raise_events(CAUSE_PARITY)
            self.go_fatal(*fatal_causes)
            return FATAL_OUTCOME if self.step == FATAL else None

        # Record
        self.raise_events((groups & CAUSE_MISMATCH) | (CAUSE_PARITY if parity else 0))
        self.mismatch_group = groups & 0xF
        self.mismatch_pc = self.checkpoint_pc
        if groups:
            self.count_mismatch = min(self.count_mismatch + 1, MASK32)

        # Retry policy
        causes = list(fatal_causes)
        if device_read_open:
            causes.append(DEVICE_READ)
        if self.since_restart >= self.retry_window:
            self.retry_count = 0
        if not self.rollback_en:
            causes.append(MISMATCH)
        if self.retry_count == self.retry_limit:
            causes.append(PERMANENT)
        if causes:
            self.go_fatal(*causes)
            return FATAL_OUTCOME

        self.retry_count += 1
        self.count_rollback = min(self.count_rollback + 1, MASK32)
        self.raise_events(CAUSE_ROLLBACK)
        self.step = FLUSH
        self.dport.flag()
        return ROLLBACK

    def flushed(self):
        if self.step == FLUSH:
            self.step = DRAIN
            self.dport.flush()

    def drained(self):
        if self.step == DRAIN:
            self.step = RESTORE

    def restore_read(self, status):
        """One restore or checkpoint PC read with its SECDED status."""
        if status == CODE_CORRECTED:
            self.corrected()
        elif status == CODE_DOUBLE:
            self.go_fatal(CHECKPOINT)

    def restored(self):
        if self.step == RESTORE:
            self.step = RESTART

    def rollback_done(self):
        """FLUSH through RESTART with no further event."""
        self.flushed()
        self.drained()
        self.restored()
        self.restarted()

    def start_done(self):
        """Shadow loaded after reset, cores restarted."""
        if self.step == START:
            self.step = RESTART
        self.restarted()

    def corrected(self, count=1):
        self.count_corrected = min(self.count_corrected + count, MASK32)
        self.raise_events(CAUSE_CORRECTED)

    def bus_error(self, addr):
        """System error on a released write."""
        self.bus_err_addr = addr & MASK32
        self.raise_events(CAUSE_BUS_ERROR)

    def stray_response(self, bus):
        """System response on the fetch or data bus with nothing outstanding."""
        self.raise_events(CAUSE_FETCH_STRAY if bus == "fetch" else CAUSE_DATA_STRAY)

    def drain_cycles(self, cycles):
        """DRAIN lasted this many cycles; more than BUS_TIMEOUT is fatal."""
        if self.step == DRAIN and cycles > self.bus_timeout:
            self.go_fatal(TIMEOUT)

    # -------------------------------------------------------------------------
    # Self-test and injection
    # -------------------------------------------------------------------------

    def start_selftest(self):
        if self.selftest == ST_RUNNING:
            return
        self.selftest = ST_RUNNING
        self.selftest_done = 0

    def selftest_run_cycles(self, cycles, missed=False):
        """RUN cycles of the self-test; missed is a forced bit that was not flagged."""
        if self.selftest != ST_RUNNING:
            return
        if missed:
            self.go_fatal(SELFTEST)
            return
        self.selftest_done += cycles
        if self.selftest_done >= self.budgets.selftest_cycles:
            self.selftest = ST_PASS

    def inject_applied(self):
        self.inject.armed = False

    def inject_target(self):
        """(core, group, bit) of the armed flip, None when not armed."""
        if not self.inject.armed:
            return None
        return self.inject.core, self.inject.group, self.inject.bit


# -----------------------------------------------------------------------------
# Data port ordering
# -----------------------------------------------------------------------------

@dataclass
class Request:
    seq: int
    addr: int
    write: bool
    be: int
    wdata: int
    memory: bool
    epoch: int
    compared: bool = False
    retired: bool = False
    committed: bool = False
    issued: bool = False
    dropped: bool = False
    answered: bool = False
    rdata: int = None
    error: bool = False
    history: list = field(default_factory=list)

    @property
    def queued(self):
        """Writes and device reads go through the queue."""
        return self.write or not self.memory

    @property
    def kind(self):
        if self.write:
            return "write"
        return "memory read" if self.memory else "device read"

    @property
    def word(self):
        return self.addr >> 2

    def __str__(self):
        return f"#{self.seq} {self.kind} 0x{self.addr:08x}"


class OrderError(ModelError):
    pass


class DataPortModel:
    """Program-order requests of the lead core and what may be issued when.

    Events come in the order of the cycles they happen in: take (lead request
    accepted at the core port), compared (its trail copy taken and equal),
    retired (the last beat of an instruction with the access flag compared
    equal), issue (first presented on the system bus), system_response and
    core_response. A request is issued only when issue_error() finds no rule
    against it. Presentation stands in for acceptance because the system bus
    holds one request at a time, so both give the same order."""

    def __init__(self, checker):
        self.checker = checker
        self.requests = []
        self.epoch = 0
        self.flagged = False
        self.compare_cursor = 0
        self.retire_cursor = 0
        self.owed_core = deque()
        self.owed_system = deque()
        self.issue_order = []

    # Epoch bookkeeping
    def _epoch_requests(self):
        return [request for request in self.requests if request.epoch == self.epoch]

    def _live(self):
        return [request for request in self.requests if not request.dropped]

    # -------------------------------------------------------------------------
    # Core side
    # -------------------------------------------------------------------------

    def take(self, addr, write, be=0xF, wdata=0):
        if self.flagged:
            raise OrderError(f"request 0x{addr:08x} taken after the flag")
        request = Request(len(self.requests), addr & MASK32, bool(write), be & 0xF,
                          wdata & MASK32 if write else 0, self.checker.is_memory(addr),
                          self.epoch)
        self.requests.append(request)
        self.owed_core.append(request)
        return request

    def compared(self):
        """The next request of the epoch compared equal; returns it."""
        epoch = self._epoch_requests()
        if self.compare_cursor >= len(epoch):
            raise OrderError("trail request with no lead request")
        request = epoch[self.compare_cursor]
        self.compare_cursor += 1
        if not self.flagged:
            request.compared = True
            self._update_commit(request)
        return request

    def retired(self):
        """The next access instruction of the epoch compared its last beat equal."""
        epoch = self._epoch_requests()
        if self.retire_cursor >= len(epoch):
            raise OrderError("access retired with no request")
        request = epoch[self.retire_cursor]
        self.retire_cursor += 1
        if not self.flagged:
            request.retired = True
            self._update_commit(request)
        return request

    def _update_commit(self, request):
        if request.write and request.compared and request.retired:
            request.committed = True

    def device_read_open(self):
        """A released device read waits for its last beat to compare equal."""
        return any(not request.write and not request.memory and request.issued
                   and not request.retired and not request.dropped
                   for request in self._epoch_requests())

    # -------------------------------------------------------------------------
    # Rules
    # -------------------------------------------------------------------------

    def issue_error(self, request):
        """Rule that forbids issuing the request now, None when allowed."""
        if request.dropped:
            return f"{request} was dropped at the flush"
        if request.issued:
            return f"{request} issued twice"
        older = [other for other in self.requests[:request.seq] if not other.dropped]
        if request.write:
            if not request.committed:
                return f"{request} issued before it was committed"
        elif not request.memory:
            if self.flagged or not request.compared:
                return f"{request} released before it compared equal"
        if request.queued:
            waiting = [other for other in older if other.queued and not other.issued]
            if waiting:
                return f"{request} passed the older queue entry {waiting[0]}"
            return None

        # Memory read
        for other in older:
            if other.issued or not other.queued:
                continue
            if not other.write:
                return f"{request} passed the older device read {other}"
            if other.word == request.word:
                return f"{request} passed the older write to its word {other}"
        return None

    def candidates(self, addr, write, be, wdata):
        return [request for request in self._live()
                if not request.issued and request.addr == (addr & MASK32)
                and request.write == bool(write)
                and (not write or (request.be == (be & 0xF)
                                   and request.wdata == (wdata & MASK32)))]

    def issue(self, addr, write, be=0xF, wdata=0):
        """A request accepted on the system bus, matched to the oldest allowed one."""
        found = self.candidates(addr, write, be, wdata)
        if not found:
            kind = "write" if write else "read"
            raise OrderError(f"system {kind} 0x{addr:08x} matches no pending request")
        errors = []
        for request in found:
            error = self.issue_error(request)
            if error is None:
                request.issued = True
                self.issue_order.append(request)
                self.owed_system.append(request)
                return request
            errors.append(error)
        raise OrderError("; ".join(errors))

    # -------------------------------------------------------------------------
    # Responses
    # -------------------------------------------------------------------------

    def system_response(self, rdata=0, error=False):
        """The oldest issued request is answered by the system."""
        if not self.owed_system:
            raise OrderError("system response with no request outstanding")
        request = self.owed_system.popleft()
        request.rdata = 0 if request.write else rdata & MASK32
        request.error = bool(error)
        if request.write and error:
            self.checker.bus_error(request.addr)
        return request

    def core_response(self, rdata, error):
        """A response delivered to the lead core, checked against request order."""
        if not self.owed_core:
            raise OrderError("core response with no request owed")
        request = self.owed_core[0]
        if request.dropped:
            raise OrderError(f"response delivered for {request}, dropped at the flush")
        if request.write:
            if rdata != 0 or error:
                raise OrderError(f"write answer of {request} carries data {rdata:#x}/{error}")
        else:
            if request.rdata is None:
                raise OrderError(f"{request} answered before the system answered it")
            if (rdata & MASK32, bool(error)) != (request.rdata, request.error):
                raise OrderError(f"{request} delivered {rdata:#x}/{error}, "
                                 f"system gave {request.rdata:#x}/{request.error}")
        request.answered = True
        self.owed_core.popleft()
        return request

    def posted_owed(self, request):
        """Write answers still owed to the core ahead of a request."""
        count = 0
        for other in self.owed_core:
            if other is request:
                return count
            if other.write:
                count += 1
        return count

    # -------------------------------------------------------------------------
    # Rollback
    # -------------------------------------------------------------------------

    def flag(self):
        self.flagged = True

    def flush(self):
        """Drop what is not committed and restart the request to retire link."""
        for request in self._epoch_requests():
            if request.issued or request.committed:
                continue
            request.dropped = True
        self.owed_core = deque()
        self.epoch += 1
        self.compare_cursor = 0
        self.retire_cursor = 0

    def restart(self):
        self.flagged = False

    def committed_unissued(self):
        return [request for request in self._live() if request.committed and not request.issued]
