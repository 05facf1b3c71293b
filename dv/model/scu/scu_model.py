# =============================================================================
# scu_model.py : transaction model of the whole supervisor
# =============================================================================

import itertools

from model.scu import regs_model as rm
from model.scu import sample_model as sm
from model.scu.regs_model import (ARMED, HALTED, MASK32, SAFE, STAGE1, STAGE2, ReferenceModel,
                              RegisterModel, Window, WindowTiming)

# System causes outside the sample path
READBACK = 1 << 8
REFCLK_MISS = 1 << 10
SW_TRIP = 1 << 12

# Reference cause outside the watchdog
NOT_READY = 1 << 7

# Edges from a system-side change to the reference side seeing it: two synchronizer flops,
# one decision cycle and up to 60 clk_sys cycles of system pipeline, with margin
LEVEL_EDGES_FIRST = 1
LEVEL_EDGES_LAST = 10

# A crossing path is constrained to one clk_sys period, so a clk_ref edge that comes
# within that window after a level is launched may take it or leave it to the next edge
CROSSING_WINDOW_PS = 3000

# Edges from the clk_ref edge that takes a system level to the edge that acts on it
DECIDE_EDGES = 2

# clk_sys edges from a stage entry to NMI: two synchronizer flops and the edge detector
NMI_EDGES = 3

STAGE_STATES = (STAGE1, STAGE2, HALTED)


class Divergence(AssertionError):
    pass


def taken_edges(launch_ps, edge_after, edge_time):
    """clk_ref edges that can take a system level launched at a clk_sys edge.

    edge_after(time) is the index of the first clk_ref edge after a time and
    edge_time(index) the time of an edge."""
    first = edge_after(launch_ps)
    if edge_time(first) - launch_ps <= CROSSING_WINDOW_PS:
        return {first, first + 1}
    return {first}


def nmi_rise(entry_ps, reset_ps, sys_edge_after):
    """clk_sys edge at which nmi_o rises after a stage entry at a clk_ref edge, a
    reference reset asserted while the system side saw the armed level, or both.

    The stage level raises NMI at the third clk_sys edge after the entry edge (two
    synchronizer flops and the edge detector). The reset clears the synchronized armed
    level at once, and its fall raises NMI at the next clk_sys edge. An entry after the
    reset assertion never happens."""
    edges = []
    if entry_ps is not None and (reset_ps is None or entry_ps < reset_ps):
        edge = entry_ps
        for _ in range(NMI_EDGES):
            edge = sys_edge_after(edge)
        edges.append(edge)
    if reset_ps is not None:
        edges.append(sys_edge_after(reset_ps))
    return min(edges) if edges else None


def entry_outcomes(fault_edges, ready_edges):
    """Entry edges and NOT_READY outcomes for a fault summary rise and a ready fall
    taken at the given clk_ref edges; either may be None when it does not change."""
    never = float("inf")
    entries = set()
    recorded = set()
    for fault in fault_edges or [never]:
        for ready in ready_edges or [never]:
            entries.add(min(fault, ready) + DECIDE_EDGES)
            recorded.add(ready <= fault)
    return sorted(entries), recorded


# -----------------------------------------------------------------------------
# Watchdog with snapshot candidates
# -----------------------------------------------------------------------------

class WatchdogModel(ReferenceModel):
    """Watchdog and challenge-response, with the escalation kept by the owner.

    A window that starts while a system level or the stage entry is still in flight
    keeps every snapshot it could have captured, until a read of SNAPSHOT decides."""

    def bind(self, owner):
        self.owner = owner
        self.previous_window = None
        return self

    def _new_window(self, edge, accepted=False):
        if self.window is not None:
            self.previous_token = self.window.token
            self.previous_accepted = accepted
        self.previous_window = self.window
        self.lfsr = rm.lfsr_next(self.lfsr)
        self.sequence = (self.sequence + 1) & MASK32
        snapshots = self.owner.snapshots_at(edge)
        first = snapshots[0]
        window = Window(edge, self.lfsr, self.sequence, first,
                        rm.token(self.lfsr, self.sequence, first))
        window.candidates = snapshots
        self.window = window
        self.history.append(window)

    def _raise(self, causes, edge):
        self.causes |= causes
        if causes:
            self.owner.reference_trip(edge)

    def resolve_snapshot(self, snapshot):
        window = self.window
        if snapshot not in window.candidates:
            return False
        window.snapshot = snapshot
        window.token = rm.token(window.challenge, window.sequence, snapshot)
        window.candidates = [snapshot]
        return True

    @property
    def decided(self):
        return self.window is None or len(self.window.candidates) == 1


# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------

class ScuModel:
    """Registers, sample path, watchdog and escalation at transaction level.

    Time is counted in clk_sys cycles and clk_ref rising edges. Reference side
    events are exact to the edge. A system-side change reaches the reference side
    within an interval of edges, and every state that depends on it is kept as a
    set of candidates that later reads narrow down."""

    def __init__(self, header, options):
        self.header = header
        self.options = options
        self.regs = RegisterModel(header, options)
        self.sample = sm.SamplePathModel(options.sample_w, bool(options.has_diverse),
                                         bool(options.has_enc1))
        self.other_causes = 0
        self.sys_in_reset = False
        self.nmi = 0
        self.nmi_known = True
        self.err_late = False
        self.err_timeout = False
        self.late_addr = 0
        self.miss_copy = 32
        self.copies_held = False
        self.phase = SAFE
        self.reset_reference(0)

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------

    def reset_reference(self, edge, record_from=None):
        """Reference reset: reference domain, both records and the bridge payload.

        The system side sees the armed level fall, which raises NMI. record_from is
        the first clk_sys cycle that the system record takes again."""
        if self.phase == ARMED and not self.sys_in_reset:
            self.nmi = 1
            self.nmi_known = True
        self.regs.reset_reference()
        self.wdg = WatchdogModel(WindowTiming(0, 0, 16), has_chal_resp=bool(
            self.options.has_chal_resp), fixed_key=self.header["FIXED_KICK_KEY"]).bind(self)
        self.phase = SAFE
        self.entries = []
        self.esc_params = (0, 1, 1)
        self.timer_hold = {0}
        self.recover_pending = False
        self.ref_maybe = 0
        self.ref_maybe_until = 0
        self.sample.reset_record(record_from)
        self.sample.advance(self.sample.cycle)
        self.other_causes = 0
        self.miss_copy = 32 if self.copies_held else self.regs.system_values["REFCLK_MISS"]
        self.last_kick = None
        self.transitions = []
        self.levels_initial = self.levels()

    def reset_system(self, cycle):
        """System reset: registers, sample path, NMI and the system half of the bridge."""
        self.regs.reset_system()
        door = self.sample.door_open
        self.sample.reset_system(cycle, keep_record=True)
        self.sample.conditions = 0
        self.sample.set_door(door, cycle)
        self.err_late = False
        self.err_timeout = False
        self.late_addr = 0
        self.nmi = 0
        self.nmi_known = self.phase != STAGE1
        self.copies_held = True

    # -------------------------------------------------------------------------
    # System levels crossing to the reference side
    # -------------------------------------------------------------------------

    @property
    def record(self):
        return self.sample.causes | self.other_causes

    def crc_good(self):
        return self.regs.system_values["CRC_REF"] == self.regs.system_crc()

    def sys_ready(self):
        if self.sys_in_reset or not self.regs.system_locked or not self.crc_good():
            return False
        ready = self.sample.referenced(0)
        if self.options.has_channel_b:
            ready = ready and self.sample.referenced(1)
        return bool(ready)

    def levels(self):
        return (bool(self.record), self.sys_ready())

    def levels_at(self, edge):
        """Possible (fault, ready) pairs seen by the reference side at edge."""
        value = self.levels_initial
        candidates = set()
        for first, last, levels in self.transitions:
            if last < edge:
                value = levels
                candidates = set()
            elif first <= edge:
                candidates.add(levels)
        candidates.add(value)
        return candidates

    def settled_levels(self):
        return self.transitions[-1][2] if self.transitions else self.levels_initial

    def note_levels(self, first_edge, last_edge, fault_edges=None, ready_edges=None):
        """Record a change of the system levels caused between two clk_ref edge counts.

        fault_edges and ready_edges are the clk_ref edges that can take the rise of
        the fault summary and the fall of the ready level, where their launch is known
        to the clk_sys cycle; the entry and NOT_READY then follow exactly, except
        where an edge falls in the crossing window."""
        levels = self.levels()
        if levels == self.settled_levels():
            return
        old_fault, old_ready = self.settled_levels()
        first = first_edge + LEVEL_EDGES_FIRST
        last = last_edge + LEVEL_EDGES_LAST
        self.transitions.append((first, last, levels))
        fault, ready = levels
        fault_rises = fault and not old_fault
        ready_falls = old_ready and not ready
        exact = (fault_edges or not fault_rises) and (ready_edges or not ready_falls)
        if self.phase == ARMED and not self.entries and (fault or not ready):
            if exact and (fault_rises or ready_falls):
                entries, recorded = entry_outcomes(fault_rises and fault_edges,
                                                   ready_falls and ready_edges)
                self.entries = entries
                self._enter_stage(entries[0], entries[-1])
                if recorded == {True}:
                    self.wdg.causes |= NOT_READY
                elif True in recorded:
                    self._maybe(NOT_READY, entries[-1])
                return
            self.entries = list(range(first, last + 1))
            self._enter_stage(first, last)
            if not ready:
                if fault and not old_fault:
                    self._maybe(NOT_READY, last)
                else:
                    self.wdg.causes |= NOT_READY
        elif self.entries and ready_falls:
            if ready_edges:
                recorded = {ready + DECIDE_EDGES <= entry for ready in ready_edges
                            for entry in self.entries}
                if recorded == {True}:
                    self.wdg.causes |= NOT_READY
                elif True in recorded:
                    self._maybe(NOT_READY, max(self.entries))
            elif max(self.entries) >= first:
                self._maybe(NOT_READY, last)

    def _maybe(self, bits, until):
        self.ref_maybe |= bits
        self.ref_maybe_until = max(self.ref_maybe_until, until)

    def snapshots_at(self, edge):
        states = sorted(self.states_at(edge))
        levels = sorted(self.levels_at(edge))
        causes = [self.wdg.causes]
        if self.ref_maybe:
            causes = [self.wdg.causes & ~self.ref_maybe, self.wdg.causes | self.ref_maybe]
        values = []
        for state, (fault, ready), cause in itertools.product(states, levels, causes):
            word = rm.snapshot_word(cause, state, fault, ready)
            if word not in values:
                values.append(word)
        return values

    # -------------------------------------------------------------------------
    # Escalation
    # -------------------------------------------------------------------------

    def _enter_stage(self, first, last):
        values = self.regs.reference_values
        self.esc_params = (values["PRESCALE"], values["ESC_DELAY"], values["RST_PULSE"])
        self.phase = STAGE1
        self.nmi = 1

    def reference_trip(self, edge):
        """A reference cause decided at edge."""
        if self.phase == ARMED and not self.entries:
            self.entries = [edge]
            self._enter_stage(edge, edge)
        elif self.phase == STAGE1 and any(entry > edge for entry in self.entries):
            # a system trip still in flight cannot enter later than this edge
            self.entries = [entry for entry in self.entries if entry < edge] + [edge]

    def state_for(self, edge, entry):
        """State seen by an access performed at edge, for one entry edge."""
        prescale, delay, pulse = self.esc_params
        seen = edge - 1
        if seen < entry:
            return ARMED
        stage_two = entry + delay * (prescale + 1)
        if seen < stage_two:
            return STAGE1
        if seen < stage_two + pulse * (prescale + 1):
            return STAGE2
        return HALTED

    def states_at(self, edge):
        if self.phase in (SAFE, ARMED):
            return {self.phase}
        return {self.state_for(edge, entry) for entry in self.entries}

    def timers_at(self, edge):
        if self.phase in (SAFE, ARMED):
            return set(self.timer_hold)
        prescale = self.esc_params[0]
        return {rm.escalation_timer(entry, edge, prescale) for entry in self.entries}

    def narrow_state(self, edge, state):
        """Keep the entry edges that give the observed state; False when none does."""
        if self.phase in (SAFE, ARMED):
            return state == self.phase
        kept = [entry for entry in self.entries if self.state_for(edge, entry) == state]
        if not kept:
            return False
        self.entries = kept
        return True

    def narrow_timer(self, edge, timer):
        if self.phase in (SAFE, ARMED):
            if timer not in self.timer_hold:
                return False
            self.timer_hold = {timer}
            return True
        prescale = self.esc_params[0]
        kept = [entry for entry in self.entries
                if rm.escalation_timer(entry, edge, prescale) == timer]
        if not kept:
            return False
        self.entries = kept
        return True

    # -------------------------------------------------------------------------
    # Reference causes
    # -------------------------------------------------------------------------

    def ref_causes_check(self, edge, observed):
        """Compare a REF_CAUSE read performed at edge, settle the maybe bits."""
        self.wdg.advance_to(edge - 1)
        expected = self.wdg.causes
        mask = ~self.ref_maybe & 0x1FF
        if (observed & mask) != (expected & mask):
            return False
        if self.ref_maybe and edge > self.ref_maybe_until:
            self.wdg.causes = (expected & mask) | (observed & self.ref_maybe)
            self.ref_maybe = 0
        return True

    def clear_ref_causes(self, edge, mask):
        """W1C of REF_CAUSE performed at edge; no effect in ARMED."""
        states = self.states_at(edge)
        if states == {ARMED}:
            self.wdg.advance_to(edge)
            return
        if ARMED in states:
            self._maybe(self.wdg.causes & mask, edge)
            self.wdg.advance_to(edge)
            return
        self.wdg.clear_causes(edge, mask)
        self.ref_maybe &= ~mask

    # -------------------------------------------------------------------------
    # Reference bank writes with live effects
    # -------------------------------------------------------------------------

    def arm(self, edge, key_ok, bundle_record_empty):
        """ARM write performed at edge; True when accepted."""
        self.wdg.advance_to(edge)
        levels = self.levels_at(edge)
        accepted = (self.states_at(edge) == {SAFE} and bundle_record_empty and key_ok
                    and self.regs.system_locked and self.crc_good()
                    and levels == {(False, True)}
                    and self.regs.reference_locked
                    and self.regs.reference_values["REF_CRC_REF"] == self.regs.reference_crc()
                    and self.wdg.causes == 0 and not self.ref_maybe)
        if accepted:
            self.phase = ARMED
            self.entries = []
        self.recover_pending = False
        return accepted

    def recover(self, edge, value, bundle_record_empty):
        """RECOVER write performed at edge; True when it completes without PSLVERR."""
        self.wdg.advance_to(edge - 1)
        if value == self.header["RECOVER_KEY1"]:
            self.wdg.advance_to(edge)
            self.recover_pending = True
            return True
        accepted = False
        if value == self.header["RECOVER_KEY2"] and self.recover_pending:
            states = self.states_at(edge)
            if len(states) != 1:
                raise Divergence(f"recovery placed at edge {edge} with the state undecided "
                                 f"({sorted(states)})")
            state = next(iter(states))
            prescale, delay, _pulse = self.esc_params
            ticks = {edge == entry + delay * (prescale + 1) for entry in self.entries}
            if state == STAGE1 and len(ticks) != 1:
                raise Divergence(f"recovery placed at edge {edge} with the stage-two tick "
                                 f"undecided")
            # a recovery at the stage-two tick loses, and the state becomes STAGE2
            at_tick = state == STAGE1 and True in ticks
            accepted = (state in (STAGE1, HALTED) and not at_tick and bundle_record_empty
                        and self.wdg.causes == 0 and not self.ref_maybe)
        self.recover_pending = False
        if accepted:
            # the state is still STAGE1 or HALTED at the performing edge, which ticks
            self.timer_hold = self.timers_at(edge + 1)
            self.phase = SAFE
            self.entries = []
        self.wdg.advance_to(edge)
        return accepted

    def start_watchdog(self, edge):
        values = self.regs.reference_values
        self.wdg.timing = WindowTiming(values["PRESCALE"], values["WDG_OPEN"],
                                       values["WDG_CLOSE"])
        self.wdg.start_watchdog(edge)

    # -------------------------------------------------------------------------
    # Writes
    # -------------------------------------------------------------------------

    def write(self, offset, data, strobe, cycle, edge=None):
        """Apply one APB write and return the predicted PSLVERR.

        System writes take effect at the cycle given, reference writes at the clk_ref
        edge that performs them."""
        regs = self.regs
        reg = regs.by_offset.get(offset)
        reference = offset >= 0x800
        if reference:
            self.wdg.advance_to(edge - 1)
        self.last_kick = None
        locks = (regs.system_lock, regs.reference_lock)
        stored = dict(regs.system_values)
        outcome = regs.write(offset, data, strobe)
        if reg is None or outcome.error:
            if reference:
                self.recover_pending = False
                self.wdg.advance_to(edge)
            return True
        name = reg.name
        error = False
        if name == "CAUSE":
            self.clear_sys_causes(data)
        elif name == "NMI":
            if data & 1:
                self.nmi = 0
                self.nmi_known = True
        elif name == "ERR":
            if data & 1:
                regs.key_error = False
            if data & 2:
                self.err_late = False
            if data & 4:
                self.err_timeout = False
        elif name == "SWTRIP":
            if data & 1:
                self.other_causes |= SW_TRIP
        elif name == "ZONE_CENTER":
            if not self.sample.set_zone_center(data):
                regs.system_values["ZONE_CENTER"] = stored["ZONE_CENTER"]
                error = True
        elif name == "MOTION_CMD":
            error = not self.motion_command(data)
        elif name == "KICK":
            error = self.kick(edge, data)
        elif name == "ARM":
            error = not self.arm(edge, outcome.key_consumed, self.record == 0)
        elif name == "RECOVER":
            error = not self.recover(edge, data, self.record == 0)
        elif name == "REF_CAUSE":
            self.clear_ref_causes(edge, data)
        elif name == "REF_LOCK":
            if regs.reference_lock & 1 and not locks[1] & 1:
                self.start_watchdog(edge)
        elif name == "CHAL_SEED":
            if self.options.has_chal_resp:
                self.wdg.write_seed(edge, regs.reference_values["CHAL_SEED"])
        elif name == "LOCK":
            if regs.system_lock & 4 and not locks[0] & 4:
                self.copies_held = False
        if not self.copies_held:
            self.miss_copy = regs.system_values["REFCLK_MISS"]
        if not reference and (reg.covered or name == "ENC_CTRL"):
            self.apply_sample_config(cycle)
        if reference:
            if name != "RECOVER":
                self.recover_pending = False
            self.wdg.advance_to(edge)
        return error

    def clear_sys_causes(self, mask):
        """W1C of CAUSE at a quiescent point; no effect while the armed level is high."""
        if self.phase == ARMED:
            return
        self.sample.clear_causes(mask & 0xFF)
        self.other_causes &= ~mask

    def motion_command(self, data):
        """MOTION_CMD; False when refused."""
        preset = data & 0x3
        align = data & 0x4
        if preset and self.phase == ARMED:
            return False
        if align and not preset:
            return self.sample.align()
        if preset:
            values = self.regs.system_values
            position_a = values["PRESET_A"] if preset & 1 else None
            position_b = values["PRESET_B"] if preset & 2 else None
            self.sample.preset(position_a, position_b)
        return True

    def kick(self, edge, value):
        """KICK performed at edge; True when refused."""
        if self.wdg.window is None:
            self.last_kick = None
            return True
        self.last_kick = self.wdg.kick(edge, value)
        return self.last_kick.error

    # -------------------------------------------------------------------------
    # Read values
    # -------------------------------------------------------------------------

    def status_word(self, edge_states, refclk_ok=True):
        """STATUS as it reads at a quiescent point (one value per escalation state)."""
        reg = self.header
        words = set()
        motion = self.sample.status_bits()
        base = 0
        if self.sys_ready():
            base |= reg["STATUS_SYS_READY"]
        if refclk_ok:
            base |= reg["STATUS_REFCLK_OK"]
        if self.regs.system_locked:
            base |= reg["STATUS_BANK_LOCKED"]
        if self.crc_good():
            base |= reg["STATUS_CRC_GOOD"]
        if motion["REF_A"]:
            base |= reg["STATUS_REF_A"]
        if motion["REF_B"]:
            base |= reg["STATUS_REF_B"]
        if self.sample.door_open:
            base |= reg["STATUS_DOOR_OPEN"]
        if motion["STANDSTILL"]:
            base |= reg["STATUS_STANDSTILL"]
        base |= reg["STATUS_BRIDGE_IN_STEP"]
        for state in edge_states:
            word = base
            if state == ARMED:
                word |= reg["STATUS_ARMED"]
            if state in STAGE_STATES:
                word |= reg["STATUS_STAGE"]
            words.add(word)
        return words

    def pins_expected(self, state):
        """brake_en_o and chain_en_o for a settled escalation state."""
        if state != ARMED or not self.sys_ready() or self.record:
            return 0, 0
        command = self.regs.system_values["CMD"]
        brake = 3 if command & self.header["CMD_BRAKE"] else 0
        chain = 3 if command & self.header["CMD_CHAIN"] else 0
        return brake, chain

    def esc_status_words(self, edge):
        words = set()
        running = self.wdg.window is not None
        for state in self.states_at(edge):
            for fault, ready in self.levels_at(edge):
                word = state | ((state == ARMED) << 3) | ((state == STAGE2) << 4)
                word |= (int(ready) << 5) | (int(fault) << 6) | (int(running) << 7)
                words.add(word)
        return words

    def err_word(self):
        return (int(self.regs.key_error) | (int(self.err_late) << 1)
                | (int(self.err_timeout) << 2))

    # -------------------------------------------------------------------------
    # Sample path configuration from the register values
    # -------------------------------------------------------------------------

    def apply_sample_config(self, cycle):
        values = self.regs.system_values
        enable = values["ENC_CTRL"]
        for index in (0, 1):
            if index == 1 and not self.options.has_enc1:
                continue
            prefix = f"ENC{index}_"
            gain = values[prefix + "GAIN"]
            config = sm.EncoderConfig(
                enable=bool(enable >> index & 1),
                sin_offset=values[prefix + "SIN_OFS"],
                cos_offset=values[prefix + "COS_OFS"],
                sin_gain=gain & 0xFFFF,
                cos_gain=gain >> 16,
                amp_min=values[prefix + "AMP_MIN"],
                amp_max=values[prefix + "AMP_MAX"],
                invalid_limit=values[prefix + "INV_LIMIT"],
                stale_limit=values[prefix + "STALE_LIMIT"])
            self.sample.configure_encoder(index, config, cycle)
        motion = sm.MotionConfig(
            speed_k=values["SPEED_K"], overspeed=values["OVERSPEED"],
            standstill=values["STANDSTILL"], ratio=values["RATIO"],
            xc_offset=sm.sign_extend(values["XC_OFFSET"], 32), xc_tol=values["XC_TOL"],
            xc_debounce=values["XC_DEBOUNCE"], zone_half=values["ZONE_HALF"])
        self.sample.configure_motion(motion)
