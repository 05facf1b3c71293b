# =============================================================================
# ls_check_script.py : scripted core for directed lockstep checks
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

from model.lockstep.core import CoreOut

MASK32 = 0xFFFFFFFF
LOAD = "load"
SCRIPT_BASE = 0x00001000


@dataclass
class Op:
    """One instruction of a script.

    access is None or (addr, write, be, wdata). beats lists the state writes
    as (index, value) or (index, LOAD) for the loaded word, or None for a
    beat that writes nothing. gap holds the data request back for that many
    cycles once it could be presented."""

    access: tuple = None
    beats: list = field(default_factory=lambda: [None])
    gap: int = 0


def write(addr, data, be=0xF, gap=0, beats=None):
    return Op((addr & MASK32, True, be, data & MASK32), beats or [None], gap)


def read(addr, index, gap=0, be=0xF):
    return Op((addr & MASK32, False, be, 0), [(index, LOAD)], gap)


def alu(index, value, beats=1):
    """An instruction without access writing one entry, padded to beats."""
    return Op(None, [(index, value & MASK32)] + [None] * (beats - 1))


def trap(values):
    """A multi-beat instruction, one entry per (index, value)."""
    return Op(None, list(values))


def pad(count, index=24, base=0x700):
    """ALU filler that writes entries index to index + 3 with values from base up."""
    return [alu(index + number % 4, base + number) for number in range(count)]


def script_pc(number):
    return (SCRIPT_BASE + 4 * number) & MASK32


class ScriptCore:
    """Core that runs a fixed instruction list and follows the core contract.

    It has the interface of the model core (outputs() and clock(inputs)), so
    the same port driver serves both. The instruction at position n has the PC
    SCRIPT_BASE + 4n, so a restart PC names the position to resume from.
    Fetched words are ignored. Several data requests may await answers at
    once, reads included, and each instruction retires in the cycle after its
    answer."""

    def __init__(self, ops, nstate=64, state_reset=None, aux_out_width=8, fetch_depth=4,
                 data_depth=4, rob_depth=8, name="core"):
        self.ops = list(ops)
        self.nstate = nstate
        self.state_reset = list(state_reset) if state_reset else [0] * nstate
        self.aux_mask = (1 << aux_out_width) - 1
        self.fetch_depth = fetch_depth
        self.data_depth = data_depth
        self.rob_depth = rob_depth
        self.name = name
        self.errors = []
        self.cycle = 0
        self.out = CoreOut()
        self.reset()

    # -------------------------------------------------------------------------
    # Reset, flush, restart
    # -------------------------------------------------------------------------

    def reset(self):
        self.arch = list(self.state_reset)
        self.retired_count = 0
        self.restarts = []
        self.flush()

    def flush(self):
        self.running = False
        self.fetch_next = 0
        self.fetch_pending = None
        self.fetch_outstanding = deque()
        self.fetched = set()
        self.issue_next = 0
        self.data_pending = None
        self.data_outstanding = deque()
        self.gap_left = None
        self.rob = deque()
        self.beat = 0
        out = self.out
        out.fetch_req_valid = 0
        out.data_req_valid = 0
        out.retire_valid = 0
        self.zero_payloads()
        self.update_aux()

    def zero_payloads(self):
        out = self.out
        out.fetch_req_addr = 0
        out.data_req_addr = out.data_req_write = out.data_req_be = out.data_req_wdata = 0
        out.retire_we = out.retire_index = out.retire_data = 0
        out.retire_last = out.retire_next_pc = out.retire_access = 0

    def restart(self, pc):
        self.flush()
        position = (pc - SCRIPT_BASE) // 4
        if pc & 3 or not 0 <= position <= len(self.ops):
            self.errors.append(f"cycle {self.cycle}: restart at 0x{pc:08x} outside the script")
            position = len(self.ops)
        self.running = True
        self.fetch_next = self.issue_next = self.retire_next = position
        self.restarts.append((self.cycle, position))

    def update_aux(self):
        self.out.aux_out = self.arch[1] & self.aux_mask

    @property
    def done(self):
        return self.running and self.retire_next >= len(self.ops) and not self.rob

    @property
    def idle(self):
        return self.done and not self.data_outstanding and not self.fetch_outstanding

    def group_valid(self, group):
        out = self.out
        return (out.fetch_req_valid, out.data_req_valid, out.retire_valid, 1)[group]

    # -------------------------------------------------------------------------
    # One clock edge
    # -------------------------------------------------------------------------

    def outputs(self):
        return self.out

    def clock(self, inp):
        self.cycle += 1
        if inp.flush:
            self.flush()
            self.restore(inp)
            return
        self.restore(inp)
        if not self.running:
            if inp.fetch_rsp_valid or inp.data_rsp_valid:
                self.errors.append(f"cycle {self.cycle}: response to an idle core")
            if inp.restart:
                self.restart(inp.restart_pc)
            return
        if inp.restart:
            self.errors.append(f"cycle {self.cycle}: restart while running")
        self.take_fetch(inp)
        self.take_data(inp)
        self.retire()
        self.issue()
        self.request_fetch()
        self.update_aux()

    def restore(self, inp):
        if inp.restore_valid:
            if inp.restore_index >= self.nstate:
                self.errors.append(f"cycle {self.cycle}: restore of entry {inp.restore_index}")
                return
            self.arch[inp.restore_index] = inp.restore_data & MASK32
            self.update_aux()

    def take_fetch(self, inp):
        out = self.out
        if out.fetch_req_valid and inp.fetch_req_ready:
            self.fetch_outstanding.append(self.fetch_pending)
            self.fetch_pending = None
            out.fetch_req_valid = 0
            out.fetch_req_addr = 0
        if inp.fetch_rsp_valid:
            if not self.fetch_outstanding:
                self.errors.append(f"cycle {self.cycle}: fetch response with none owed")
                return
            self.fetched.add(self.fetch_outstanding.popleft())

    def take_data(self, inp):
        out = self.out
        if out.data_req_valid and inp.data_req_ready:
            self.data_outstanding.append(self.data_pending)
            self.data_pending = None
            out.data_req_valid = 0
            out.data_req_addr = out.data_req_write = out.data_req_be = out.data_req_wdata = 0
        if inp.data_rsp_valid:
            if not self.data_outstanding:
                self.errors.append(f"cycle {self.cycle}: data response with none owed")
                return
            entry = self.data_outstanding.popleft()
            entry["answer"] = (inp.data_rsp_rdata & MASK32, int(inp.data_rsp_error))

    def retire(self):
        out = self.out
        out.retire_valid = 0
        out.retire_we = out.retire_index = out.retire_data = 0
        out.retire_last = out.retire_next_pc = out.retire_access = 0
        if not self.rob:
            return
        entry = self.rob[0]
        op = self.ops[entry["position"]]
        if op.access is not None and "answer" not in entry:
            return
        beat = op.beats[self.beat]
        self.beat += 1
        last = self.beat == len(op.beats)
        out.retire_valid = 1
        if beat is not None:
            index, value = beat
            if value == LOAD:
                value = entry["answer"][0]
            out.retire_we = 1
            out.retire_index = index
            out.retire_data = value & MASK32
            self.arch[index] = value & MASK32
        if last:
            out.retire_last = 1
            out.retire_next_pc = script_pc(entry["position"] + 1)
            out.retire_access = int(op.access is not None)
            self.rob.popleft()
            self.beat = 0
            self.retire_next = entry["position"] + 1
            self.retired_count += 1

    def issue(self):
        """Move the next fetched instruction into the reorder queue."""
        if self.data_pending is not None or self.issue_next >= len(self.ops):
            return
        if self.issue_next not in self.fetched or len(self.rob) >= self.rob_depth:
            return
        op = self.ops[self.issue_next]
        entry = {"position": self.issue_next}
        if op.access is not None:
            if len(self.data_outstanding) >= self.data_depth:
                return
            if self.gap_left is None:
                self.gap_left = op.gap
            if self.gap_left:
                self.gap_left -= 1
                return
            self.gap_left = None
            addr, is_write, be, wdata = op.access
            out = self.out
            out.data_req_valid = 1
            out.data_req_addr = addr
            out.data_req_write = int(is_write)
            out.data_req_be = be
            out.data_req_wdata = wdata if is_write else 0
            self.data_pending = entry
        self.fetched.discard(self.issue_next)
        self.rob.append(entry)
        self.issue_next += 1

    def request_fetch(self):
        if self.fetch_pending is not None or self.fetch_next >= len(self.ops):
            return
        waiting = len(self.fetch_outstanding) + len(self.fetched)
        if waiting >= self.fetch_depth:
            return
        self.fetch_pending = self.fetch_next
        self.out.fetch_req_valid = 1
        self.out.fetch_req_addr = script_pc(self.fetch_next)
        self.fetch_next += 1


# -----------------------------------------------------------------------------
# Fault-free reference
# -----------------------------------------------------------------------------

@dataclass
class ScriptResult:
    events: list
    state: list
    loads: list


def run_script(ops, system, nstate=64, state_reset=None):
    """Architectural run of a script on a system model.

    Returns the system writes and device reads in order, the final state and
    the loaded words."""
    state = list(state_reset) if state_reset else [0] * nstate
    events, loads = [], []
    for op in ops:
        answer = None
        if op.access is not None:
            addr, is_write, be, wdata = op.access
            if is_write:
                system.write(addr, wdata, be)
                events.append(("write", addr, be, wdata))
            else:
                answer, _error = system.read(addr, be)
                loads.append(answer)
                if not system.is_memory(addr):
                    events.append(("read", addr, be, answer))
        for beat in op.beats:
            if beat is not None:
                index, value = beat
                state[index] = (answer if value == LOAD else value) & MASK32
    return ScriptResult(events, state, loads)
