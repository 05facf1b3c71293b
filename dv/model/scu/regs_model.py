# =============================================================================
# regs_model.py : register, watchdog and escalation reference model
# =============================================================================

import struct
import zlib
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF

# Escalation states as ESC_STATUS reports them
SAFE = 0
ARMED = 1
STAGE1 = 2
STAGE2 = 3
HALTED = 4

STATE_NAMES = {SAFE: "SAFE", ARMED: "ARMED", STAGE1: "STAGE1", STAGE2: "STAGE2", HALTED: "HALTED"}

WDG_CLOSE_MIN = 16
WDG_CLOSE_MAX = 1 << 20
BRIDGE_TIMEOUT = 255
BRIDGE_PERFORM_EDGE = 3
LATENCY_LIMIT = 48


# -----------------------------------------------------------------------------
# Independent references
# -----------------------------------------------------------------------------

def crc_words(words):
    """zlib CRC-32 over 32-bit words, four bytes little-endian each."""
    return zlib.crc32(b"".join(struct.pack("<I", word & MASK32) for word in words))


def token(challenge, sequence, snapshot):
    """Expected KICK value of a window."""
    return zlib.crc32(struct.pack("<III", challenge & MASK32, sequence & MASK32,
                                  snapshot & MASK32))


def lfsr_next(state):
    """One step of the Galois challenge LFSR."""
    return ((state >> 1) ^ 0x80200003) if state & 1 else (state >> 1)


def snapshot_word(ref_cause, state, sys_fault, sys_ready):
    """Status word captured at a window start."""
    return ((ref_cause & 0xFFFF) | ((state & 0x7) << 16) | (int(bool(sys_fault)) << 19)
            | (int(bool(sys_ready)) << 20))


def field_mask(width):
    return (1 << width) - 1


# -----------------------------------------------------------------------------
# Register descriptions
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Register:
    name: str
    access: str               # RO, RW, WO or W1C
    protected: bool = False
    group: int = None         # lock bit of the bank, None when outside the locks
    covered: bool = False     # part of the configuration CRC
    reset: int = 0
    mask: int = MASK32
    dynamic: bool = False     # value depends on live state
    needs: str = None         # "enc1", "chan_b" or "chal": reads zero without it


ENC_FIELDS = (
    # field              mask                reset
    ("SIN_OFS",          field_mask(24),     0),
    ("COS_OFS",          field_mask(24),     0),
    ("GAIN",             MASK32,             0x80008000),
    ("AMP_MIN",          field_mask(18),     0x04000),
    ("AMP_MAX",          field_mask(18),     0x18000),
    ("INV_LIMIT",        field_mask(16),     4),
    ("STALE_LIMIT",      field_mask(24),     0xFFFFFF),
)

LOCK_ENC, LOCK_MOTION, LOCK_MON, LOCK_CRC = 0, 1, 2, 3
LOCK_WDG, LOCK_REF_MON, LOCK_CHAL, LOCK_REF_CRC = 0, 1, 2, 3


def _system_registers():
    regs = [
        Register("ID", "RO", reset=0x544B5355),
        Register("HWCFG", "RO"),
        Register("KEY", "RW", mask=1, dynamic=True),
        Register("LOCK", "RW", protected=True, mask=0xF),
        Register("ERR", "W1C", mask=0x7, dynamic=True),
        Register("LATE_ADDR", "RO", mask=0xFFF, dynamic=True),
        Register("CMD", "RW", protected=True, mask=0x3),
        Register("SWTRIP", "WO", mask=0x1),
        Register("CAUSE", "W1C", mask=0x3FFF, dynamic=True),
        Register("NMI", "W1C", mask=0x1, dynamic=True),
        Register("STATUS", "RO", dynamic=True),
        Register("PIN_STATUS", "RO", mask=0xFF, dynamic=True),
        Register("CRC_REF", "RW", protected=True, group=LOCK_CRC),
        Register("CRC_VALUE", "RO", dynamic=True),
        Register("CRC_STATUS", "RO", mask=0x3, dynamic=True),
        Register("ZONE_CENTER", "RW", protected=True),
        Register("MOTION_CMD", "WO", protected=True, mask=0x7),
        Register("PRESET_A", "RW", protected=True),
        Register("PRESET_B", "RW", protected=True, needs="chan_b"),
        Register("POS_A", "RO", dynamic=True),
        Register("POS_B", "RO", dynamic=True),
        Register("SPEED_A", "RO", dynamic=True),
        Register("SPEED_B", "RO", dynamic=True),
        Register("XC_DIFF", "RO", dynamic=True),
        Register("ALIGN_ADJ", "RO", dynamic=True),
        Register("ANGLE_A", "RO", dynamic=True),
        Register("ANGLE_B", "RO", dynamic=True),
        Register("ENC_CTRL", "RW", True, LOCK_ENC, True, 0, 0x3),
    ]
    for encoder in (0, 1):
        for name, mask, reset in ENC_FIELDS:
            regs.append(Register(f"ENC{encoder}_{name}", "RW", True, LOCK_ENC, True, reset, mask,
                                 needs="enc1" if encoder else None))
    regs += [
        Register("SPEED_K", "RW", True, LOCK_MOTION, True, 4, 0xF),
        Register("OVERSPEED", "RW", True, LOCK_MOTION, True, MASK32),
        Register("STANDSTILL", "RW", True, LOCK_MOTION, True, 0x10000),
        Register("RATIO", "RW", True, LOCK_MOTION, True, 0x01000000, needs="chan_b"),
        Register("XC_OFFSET", "RW", True, LOCK_MOTION, True, 0, needs="chan_b"),
        Register("XC_TOL", "RW", True, LOCK_MOTION, True, 0, 0xFFFF, needs="chan_b"),
        Register("XC_DEBOUNCE", "RW", True, LOCK_MOTION, True, 4, 0xFFFF, needs="chan_b"),
        Register("ZONE_HALF", "RW", True, LOCK_MOTION, True, 0),
        Register("SETTLE", "RW", True, LOCK_MON, True, 16, 0xFFFF),
        Register("REFCLK_INTERVAL", "RW", True, LOCK_MON, True, 1024, 0xFFFF),
        Register("REFCLK_MIN", "RW", True, LOCK_MON, True, 0, 0xFFFF),
        Register("REFCLK_MAX", "RW", True, LOCK_MON, True, 0xFFFF, 0xFFFF),
        Register("REFCLK_MISS", "RW", True, LOCK_MON, True, 32, 0xFF),
        Register("BACKUP_DELAY", "RW", True, LOCK_MON, True, MASK32),
        Register("BACKUP_PULSE", "RW", True, LOCK_MON, True, 16, 0xFFFF),
    ]
    return regs


def _reference_registers():
    return [
        Register("REF_ID", "RO", reset=0x544B5352),
        Register("REF_LOCK", "RW", protected=True, mask=0xF),
        Register("PRESCALE", "RW", True, LOCK_WDG, True, 0, 0xFF),
        Register("WDG_OPEN", "RW", True, LOCK_WDG, True, 0, field_mask(21)),
        Register("WDG_CLOSE", "RW", True, LOCK_WDG, True, 16, field_mask(21)),
        Register("ESC_DELAY", "RW", True, LOCK_WDG, True, 1, 0xFFFF),
        Register("RST_PULSE", "RW", True, LOCK_WDG, True, 1, 0xFF),
        Register("SYSCLK_INTERVAL", "RW", True, LOCK_REF_MON, True, 64, 0xFFFF),
        Register("SYSCLK_MIN", "RW", True, LOCK_REF_MON, True, 0, field_mask(20)),
        Register("SYSCLK_MAX", "RW", True, LOCK_REF_MON, True, 0xFFFFF, field_mask(20)),
        Register("CHAL_SEED", "RW", True, LOCK_CHAL, True, 1, needs="chal"),
        Register("REF_CRC_REF", "RW", protected=True, group=LOCK_REF_CRC),
        Register("REF_CRC_VALUE", "RO", dynamic=True),
        Register("REF_CRC_STATUS", "RO", mask=0x3, dynamic=True),
        Register("KICK", "WO"),
        Register("ARM", "WO", protected=True),
        Register("RECOVER", "WO"),
        Register("REF_CAUSE", "W1C", mask=0x1FF, dynamic=True),
        Register("ESC_STATUS", "RO", mask=0xFF, dynamic=True),
        Register("WDG_COUNT", "RO", mask=field_mask(21), dynamic=True),
        Register("CHALLENGE", "RO", dynamic=True, needs="chal"),
        Register("SEQUENCE", "RO", dynamic=True, needs="chal"),
        Register("SNAPSHOT", "RO", dynamic=True, needs="chal"),
        Register("ESC_TIMER", "RO", dynamic=True),
    ]


SYSTEM_REGISTERS = _system_registers()
REFERENCE_REGISTERS = _reference_registers()
SYSTEM_CRC_ORDER = [reg.name for reg in SYSTEM_REGISTERS if reg.covered]
REFERENCE_CRC_ORDER = [reg.name for reg in REFERENCE_REGISTERS if reg.covered]


def register_offsets(header):
    """Offsets by register name, taken from the parsed software header."""
    offsets = {}
    for reg in SYSTEM_REGISTERS + REFERENCE_REGISTERS:
        if reg.name.startswith("ENC") and reg.name[3].isdigit():
            encoder = int(reg.name[3])
            offsets[reg.name] = 0x120 + 0x20 * encoder + header["ENC_" + reg.name[5:]]
        else:
            offsets[reg.name] = header[reg.name]
    return offsets


@dataclass(frozen=True)
class BuildOptions:
    sample_w: int = 18
    has_diverse: int = 1
    has_chal_resp: int = 1
    has_enc1: int = 1

    @property
    def has_channel_b(self):
        return bool(self.has_diverse or self.has_enc1)

    @property
    def hwcfg(self):
        return (self.sample_w | (self.has_diverse << 8) | (self.has_chal_resp << 9)
                | (self.has_enc1 << 10))

    @property
    def name(self):
        return f"top_w{self.sample_w}_d{self.has_diverse}_c{self.has_chal_resp}_e{self.has_enc1}"

    def present(self, reg):
        return {None: True, "enc1": bool(self.has_enc1), "chan_b": self.has_channel_b,
                "chal": bool(self.has_chal_resp)}[reg.needs]


# -----------------------------------------------------------------------------
# Register banks
# -----------------------------------------------------------------------------

@dataclass
class Access:
    """Predicted outcome of one APB access."""
    error: bool
    data: int = None          # None when the value depends on live state
    key_consumed: bool = False


class RegisterModel:
    """Static behaviour of both banks: reset values, access types, keys and locks."""

    def __init__(self, header, options=BuildOptions()):
        self.header = header
        self.options = options
        self.offsets = register_offsets(header)
        self.by_offset = {}
        for reg in SYSTEM_REGISTERS + REFERENCE_REGISTERS:
            self.by_offset[self.offsets[reg.name]] = reg
        self.reset_system()
        self.reset_reference()
        self.unlock_pending = False
        self.key_error = False

    # Resets
    def reset_system(self):
        self.system_values = {reg.name: self._reset_value(reg) for reg in SYSTEM_REGISTERS}
        self.system_lock = 0
        self.unlock_pending = False
        self.key_error = False

    def reset_reference(self):
        self.reference_values = {reg.name: self._reset_value(reg) for reg in REFERENCE_REGISTERS}
        self.reference_lock = 0

    def mask_of(self, reg):
        if reg.name == "ENC_CTRL" and not self.options.has_enc1:
            return 0x1
        return reg.mask

    def _reset_value(self, reg):
        if reg.name == "HWCFG":
            return self.options.hwcfg
        if not self.options.present(reg):
            return 0
        return reg.reset & reg.mask

    # Helpers
    def is_reference(self, offset):
        return offset >= 0x800

    def values_of(self, offset):
        return self.reference_values if self.is_reference(offset) else self.system_values

    def lock_of(self, offset):
        return self.reference_lock if self.is_reference(offset) else self.system_lock

    def value(self, name):
        if name in self.system_values:
            return self.system_values[name]
        return self.reference_values[name]

    def system_crc_words(self):
        return [self.system_values[name] for name in SYSTEM_CRC_ORDER]

    def reference_crc_words(self):
        return [self.reference_values[name] for name in REFERENCE_CRC_ORDER]

    def system_crc(self):
        return crc_words(self.system_crc_words())

    def reference_crc(self):
        return crc_words(self.reference_crc_words())

    @property
    def system_locked(self):
        return self.system_lock == 0xF

    @property
    def reference_locked(self):
        return self.reference_lock == 0xF

    # Reads
    def read(self, offset):
        reg = self.by_offset.get(offset)
        if reg is None:
            return Access(error=True, data=0)
        if reg.access == "WO":
            return Access(error=False, data=0)
        if not self.options.present(reg):
            return Access(error=False, data=0)
        if reg.name == "KEY":
            return Access(error=False, data=int(self.unlock_pending))
        if reg.name == "ERR":
            return Access(error=False, data=None)
        if reg.name == "LOCK":
            return Access(error=False, data=self.system_lock)
        if reg.name == "REF_LOCK":
            return Access(error=False, data=self.reference_lock)
        if reg.dynamic:
            return Access(error=False, data=None)
        return Access(error=False, data=self.values_of(offset)[reg.name])

    # Writes
    def write(self, offset, data, strobe=0xF):
        """Apply a write and return its predicted outcome (static registers only)."""
        data &= MASK32
        reg = self.by_offset.get(offset)
        if reg is None:
            return Access(error=True)

        # key handling comes first because a refused protected write still consumes it
        consumed = False
        if reg.protected:
            consumed = self.unlock_pending
            self.unlock_pending = False
            if not consumed:
                self.key_error = True
                return Access(error=True)
        if strobe != 0xF:
            return Access(error=True, key_consumed=consumed)
        if reg.access == "RO":
            return Access(error=True, key_consumed=consumed)
        if reg.group is not None and (self.lock_of(offset) >> reg.group) & 1:
            return Access(error=True, key_consumed=consumed)

        if reg.name == "KEY":
            self.unlock_pending = data == self.header["UNLOCK_KEY"]
            return Access(error=False)
        if reg.name == "LOCK":
            self.system_lock |= data & 0xF
            return Access(error=False, key_consumed=consumed)
        if reg.name == "REF_LOCK":
            self.reference_lock |= data & 0xF
            return Access(error=False, key_consumed=consumed)
        if reg.name in ("ERR", "CAUSE", "NMI", "REF_CAUSE", "SWTRIP", "KICK", "ARM", "RECOVER",
                        "MOTION_CMD"):
            # live registers are predicted by the tests that use them
            return Access(error=False, key_consumed=consumed)
        if not self.options.present(reg):
            return Access(error=False, key_consumed=consumed)
        if not self._value_allowed(reg.name, data & reg.mask):
            return Access(error=True, key_consumed=consumed)
        self.values_of(offset)[reg.name] = data & self.mask_of(reg)
        return Access(error=False, key_consumed=consumed)

    def _value_allowed(self, name, value):
        values = self.reference_values
        if name == "WDG_CLOSE":
            return WDG_CLOSE_MIN <= value <= WDG_CLOSE_MAX and values["WDG_OPEN"] <= value
        if name == "WDG_OPEN":
            return value <= values["WDG_CLOSE"]
        if name in ("ESC_DELAY", "RST_PULSE", "CHAL_SEED"):
            return value != 0
        return True


# -----------------------------------------------------------------------------
# Watchdog window timing
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class WindowTiming:
    """Edges of one window, counted from its start edge e0."""
    prescale: int
    open_tick: int
    close_tick: int

    @property
    def cycles_per_tick(self):
        return self.prescale + 1

    def tick(self, offset):
        """Tick count seen by a kick performed at e0 + offset (offset >= 1)."""
        return (offset - 1) // self.cycles_per_tick

    def first_open_offset(self):
        return self.open_tick * self.cycles_per_tick + 1

    def last_close_offset(self):
        return (self.close_tick + 1) * self.cycles_per_tick

    def late_offset(self):
        return self.last_close_offset() + 1

    def classify(self, offset):
        if offset >= self.late_offset():
            return "late"
        if self.tick(offset) < self.open_tick:
            return "early"
        return "window"


# -----------------------------------------------------------------------------
# Reference domain: watchdog, challenge-response and escalation
# -----------------------------------------------------------------------------

WDG_EARLY = 1 << 0
WDG_LATE = 1 << 1
TOKEN_WRONG = 1 << 2
TOKEN_REPEAT = 1 << 3
TOKEN_ORDER = 1 << 4
NOT_READY = 1 << 7


@dataclass
class KickResult:
    edge: int
    outcome: str              # early, window or late
    token_class: str          # valid, wrong, repeated or out_of_order
    causes: int
    accepted: bool
    error: bool
    new_window: bool


@dataclass
class Window:
    start: int
    challenge: int
    sequence: int
    snapshot: int
    token: int


@dataclass
class ReferenceModel:
    """Reference domain at the granularity of clk_ref rising edges."""
    timing: WindowTiming
    has_chal_resp: bool = True
    fixed_key: int = 0x4B49434B
    lfsr: int = 1
    sequence: int = 0
    state: int = SAFE
    causes: int = 0
    sys_fault: bool = False
    sys_ready: bool = False
    window: Window = None
    previous_token: int = None
    previous_accepted: bool = False
    stage1_edge: int = None
    history: list = field(default_factory=list)

    # Window starts
    def start_watchdog(self, edge):
        """The edge that sets the WDG lock bit starts the first window."""
        self._new_window(edge)

    def load_seed(self, seed):
        self.lfsr = seed

    def force_sequence(self, value):
        """Sequence counter deposited by the testbench inside a window.

        The current window keeps the token computed at its start, and the next window
        start counts on from value, through 0xFFFFFFFF to 0."""
        self.sequence = value & MASK32

    def _new_window(self, edge, accepted=False):
        if self.window is not None:
            self.previous_token = self.window.token
            self.previous_accepted = accepted
        self.lfsr = lfsr_next(self.lfsr)
        self.sequence = (self.sequence + 1) & MASK32
        snapshot = snapshot_word(self.causes, self.state, self.sys_fault, self.sys_ready)
        self.window = Window(edge, self.lfsr, self.sequence, snapshot,
                             token(self.lfsr, self.sequence, snapshot))
        self.history.append(self.window)

    def expected_token(self):
        if not self.has_chal_resp:
            return self.fixed_key
        return self.window.token

    # Time
    def advance_to(self, edge):
        """Apply every late timeout up to and including edge without a kick."""
        while self.window is not None:
            late_edge = self.window.start + self.timing.late_offset()
            if late_edge > edge:
                break
            self._new_window(late_edge, accepted=False)
            self._raise(WDG_LATE, late_edge)

    def write_seed(self, edge, seed):
        """CHAL_SEED write performed at edge; a window starting there takes next of the old L."""
        self.advance_to(edge)
        self.lfsr = seed

    def clear_causes(self, edge, mask):
        """W1C of REF_CAUSE performed at edge; a condition present at that edge keeps its bit."""
        self.advance_to(edge - 1)
        self.causes &= ~mask
        self.advance_to(edge)

    def _raise(self, causes, edge):
        self.causes |= causes
        if causes and self.state == ARMED:
            self.state = STAGE1
            self.stage1_edge = edge

    def late_edge(self):
        return self.window.start + self.timing.late_offset()

    # Kicks
    def classify_token(self, value):
        if value == self.expected_token():
            return "valid"
        if self.has_chal_resp and self.previous_token is not None and value == self.previous_token:
            return "repeated" if self.previous_accepted else "out_of_order"
        return "wrong"

    def kick(self, edge, value):
        """A KICK write performed at edge."""
        self.advance_to(edge - 1)
        offset = edge - self.window.start
        outcome = self.timing.classify(offset)
        token_class = self.classify_token(value & MASK32)
        causes = {"valid": 0, "wrong": TOKEN_WRONG, "repeated": TOKEN_REPEAT,
                  "out_of_order": TOKEN_ORDER}[token_class]
        if outcome == "early":
            causes |= WDG_EARLY
        elif outcome == "late":
            causes |= WDG_LATE
        accepted = outcome == "window" and token_class == "valid"
        new_window = outcome != "window" or accepted

        # snapshot of the next window sees the state just before this edge
        if new_window:
            self._new_window(edge, accepted=accepted)
        self._raise(causes, edge)
        return KickResult(edge, outcome, token_class, causes, accepted, not accepted, new_window)


def stage_two_offset(prescale, esc_delay):
    """Reference cycles from stage-one entry to stage two."""
    return esc_delay * (prescale + 1)


def reset_pulse_cycles(prescale, rst_pulse):
    return rst_pulse * (prescale + 1)


def escalation_timer(entry, edge, prescale):
    """ESC_TIMER as read by an access performed at edge, stage one entered at entry.

    The access sees the state just before its edge, so a tick at that edge is not counted."""
    return min(max(edge - 1 - entry, 0) // (prescale + 1), MASK32)


# -----------------------------------------------------------------------------
# Backup reset timer
# -----------------------------------------------------------------------------

# Missing-edge synchronizer and timer start, in clk_sys cycles past REFCLK_MISS
BACKUP_START_SLACK = 10


def backup_request_window(refclk_miss, backup_delay):
    """Earliest and latest clk_sys cycle after the last reference edge for the backup pulse."""
    earliest = refclk_miss + backup_delay
    return earliest, earliest + BACKUP_START_SLACK


def challenge_sequence(seed, count):
    """Challenges of the next count windows after a seed load."""
    values = []
    state = seed
    for _ in range(count):
        state = lfsr_next(state)
        values.append(state)
    return values
