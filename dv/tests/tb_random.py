# =============================================================================
# tb_random.py : constrained-random top-level test against the block model
# =============================================================================

import collections
import json
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import encoder_stim as stim  # noqa: E402
from model.scu import regs_model as rm  # noqa: E402
from model.scu import sample_model as sm  # noqa: E402
from model.scu.regs_model import ARMED, MASK32, SAFE, STAGE1, STAGE2  # noqa: E402
from model.scu.scu_model import (READBACK, REFCLK_MISS, Divergence, ScuModel,  # noqa: E402
                                 taken_edges)
from safety_apb import LevelMonitor, now_ps, resolve  # noqa: E402
from scu_seq import Scu  # noqa: E402
from tb_env import REF_PERIOD_PS, REG, SYS_PERIOD_PS  # noqa: E402

STEPS = int(os.environ.get("TKS_RANDOM_STEPS", "600"))
HISTORY = 30
LATENCY_LIMIT = rm.LATENCY_LIMIT
DRAIN_CYCLES = 64
WATCHDOG_HORIZON = 700
UNMAPPED = (0x06C, 0x0FC, 0x104, 0x11C, 0x15C, 0x1FC, 0x220, 0x2FC, 0x31C, 0x7FC, 0x838,
            0x83C, 0x868, 0xFFC)
MOTION_REGISTERS = ("POS_A", "POS_B", "SPEED_A", "SPEED_B", "XC_DIFF", "ALIGN_ADJ", "ANGLE_A",
                    "ANGLE_B")

# Event kinds the run must produce at least once
EVENTS = (
    "apb_read", "apb_read_reference", "apb_covered_write", "apb_uncovered_write",
    "apb_wrong_key", "apb_no_key", "apb_partial_strobe", "apb_unmapped", "apb_misaligned",
    "apb_read_only_write", "apb_locked_write", "apb_value_refused", "apb_err_clear",
    "apb_first_cycle_after_power_on", "apb_first_cycle_after_sys_reset",
    "apb_first_cycle_after_ref_reset", "apb_during_sys_reset", "apb_during_ref_reset",
    "kick_valid", "kick_wrong", "kick_repeated", "kick_out_of_order", "kick_early",
    "kick_late_edge", "watchdog_late_timeout",
    "encoder_burst", "encoder_gap", "amplitude_fault", "stale_gap", "door_toggle",
    "door_zone_fault", "zone_center_write", "zone_center_refused", "preset", "align_accepted",
    "align_refused", "sw_trip", "arm_accepted", "arm_refused", "recover_accepted",
    "recover_refused", "stage_two", "halted", "sys_reset_mid_traffic",
    "ref_reset_mid_traffic", "ref_clock_stop", "ref_clock_stop_missing",
    "trip_latency_checked", "quiescent_check", "register_sweep", "readback_fault",
    "bridge_access_across_stop", "bridge_access_across_short_stop", "position_overflow",
    "overspeed_burst", "overspeed_fault", "encoder_slip", "disagreement", "weak_sample_run",
)


def hexa(value):
    return f"0x{value:08x}" if isinstance(value, int) else str(value)


# -----------------------------------------------------------------------------
# Encoder streams
# -----------------------------------------------------------------------------

class EncoderDriver:
    """Presents queued samples with gaps on both encoders and logs each handshake."""

    def __init__(self, dut, width):
        self.dut = dut
        self.width = width
        self.mask = (1 << width) - 1
        self.ports = [(dut.enc0_valid_i, dut.enc0_sin_i, dut.enc0_cos_i, dut.enc0_ready_o),
                      (dut.enc1_valid_i, dut.enc1_sin_i, dut.enc1_cos_i, dut.enc1_ready_o)]
        self.queues = [[], []]
        self.accepted = [[], []]
        self.consumed = [0, 0]
        self.running = False

    def load(self, index, sin, cos, gaps):
        self.queues[index] = list(zip((int(v) & self.mask for v in sin),
                                      (int(v) & self.mask for v in cos),
                                      (int(g) for g in gaps)))
        self.accepted[index] = []
        self.consumed[index] = 0

    def take(self, index, last_cycle=None):
        """Accepted samples not yet given to the model, up to a handshake cycle."""
        items = self.accepted[index][self.consumed[index]:]
        if last_cycle is not None:
            items = [item for item in items if item[0] <= last_cycle]
        self.consumed[index] += len(items)
        return items

    async def run(self, cycle_of):
        """Play both queues until empty, handshake edges as clk_sys cycle numbers."""
        positions = [0, 0]
        idle = [queue[0][2] if queue else 0 for queue in self.queues]
        presenting = [False, False]
        ready = [False, False]
        self.running = True
        while True:
            await RisingEdge(self.dut.clk_sys_i)
            cycle = cycle_of(now_ps())
            busy = False
            for index in (0, 1):
                valid, sin_pin, cos_pin, _ready = self.ports[index]
                queue = self.queues[index]
                if presenting[index] and ready[index]:
                    sin, cos, _gap = queue[positions[index]]
                    self.accepted[index].append((cycle, sin, cos))
                    positions[index] += 1
                    presenting[index] = False
                    if positions[index] < len(queue):
                        idle[index] = queue[positions[index]][2]
                if positions[index] < len(queue):
                    busy = True
                    if idle[index]:
                        idle[index] -= 1
                        valid.value = 0
                    elif not presenting[index]:
                        sin, cos, _gap = queue[positions[index]]
                        sin_pin.value = sin
                        cos_pin.value = cos
                        valid.value = 1
                        presenting[index] = True
                else:
                    valid.value = 0
            if not busy:
                break
            await ReadOnly()
            ready = [bool(resolve(port[3])) for port in self.ports]
        self.running = False


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------

class RandomBench:

    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.scu = Scu(dut)
        self.options = self.scu.options
        self.model = ScuModel(REG, self.options)
        self.scu.regs = self.model.regs
        self.offsets = self.model.regs.offsets
        self.names = {offset: name for name, offset in self.offsets.items()}
        self.width = self.options.sample_w
        self.encoders = EncoderDriver(dut, self.width)
        self.events = collections.Counter()
        self.history = collections.deque(maxlen=HISTORY)
        self.step = 0
        self.read_names = set()
        self.angle = 0
        self.door = 0
        self.pin_events = []
        self.energize_open = None
        self.energize_intervals = []
        self.stale_limit = 0xFFFFFF
        self.fast_step = 4000
        self.latency_limit = LATENCY_LIMIT
        self.overflow_direction = 0
        self.edge_zero = 0
        self.ref_stopped = False
        self.reset_cut = None

    # -------------------------------------------------------------------------
    # Time
    # -------------------------------------------------------------------------

    def cycle_of(self, time_ps):
        return round((time_ps - self.edge_zero) / SYS_PERIOD_PS)

    def time_of(self, cycle):
        return self.edge_zero + cycle * SYS_PERIOD_PS

    @property
    def cycle(self):
        return self.cycle_of(now_ps())

    @property
    def edges(self):
        return self.scu.ref_edges

    def edge_now(self):
        return self.edges.count

    def edge_after(self, time_ps):
        """Index of the first clk_ref edge after a time, ahead of the count at the period."""
        edges = self.edges
        if not edges.times or time_ps < edges.times[-1]:
            return edges.index_at(time_ps) + 1
        return edges.count + (time_ps - edges.times[-1]) // REF_PERIOD_PS + 1

    def edge_time(self, index):
        edges = self.edges
        if index <= edges.count:
            return edges.time_of(index)
        return edges.times[-1] + (index - edges.count) * REF_PERIOD_PS

    def taken(self, cycle):
        """clk_ref edges that can take a system level launched at a clk_sys edge."""
        return taken_edges(self.time_of(cycle), self.edge_after, self.edge_time)

    def sample_marks(self):
        return len(self.model.sample.launches), len(self.model.sample.losses)

    def note_sample_levels(self, first_edge, last_edge, marks):
        """Level change of the sample path, with the exact launch of the fault summary
        and of the ready fall where the sample model gives them."""
        sample = self.model.sample
        launches = sample.launches[marks[0]:]
        losses = sample.losses[marks[1]:]
        fault_edges = self.taken(min(cycle for cycle, _bits in launches)) if launches else None
        ready_edges = self.taken(min(losses) + sm.READY_DELAY) if losses else None
        self.model.note_levels(first_edge, last_edge, fault_edges, ready_edges)

    # -------------------------------------------------------------------------
    # Reporting
    # -------------------------------------------------------------------------

    def note(self, text):
        self.history.append(f"step {self.step} cycle {self.cycle} edge {self.edge_now()}: "
                            f"{text}")

    def count(self, event, number=1):
        self.events[event] += number

    def fail(self, what, expected, observed):
        lines = [f"DIVERGENCE seed {self.seed} step {self.step}: {what}",
                 f"  expected {expected}", f"  observed {observed}", "  last operations:"]
        lines += [f"    {line}" for line in self.history]
        raise Divergence("\n".join(lines))

    def expect(self, condition, what, expected, observed):
        if not condition:
            self.fail(what, expected, observed)

    def write_events(self):
        record = {"seed": self.seed, "build": self.options.name,
                  "events": {name: self.events.get(name, 0) for name in
                             sorted(set(EVENTS) | set(self.events))}}
        Path("random_events.json").write_text(json.dumps(record, indent=2) + "\n")

    # -------------------------------------------------------------------------
    # Start
    # -------------------------------------------------------------------------

    async def power_on(self):
        await self.scu.power_on()
        self.scu.quiet_apb_master()
        self.edge_zero = now_ps()
        self.apb = self.scu.apb
        self.pins = LevelMonitor([self.dut.brake_en_o, self.dut.chain_en_o],
                                 lambda: resolve(self.dut.brake_en_o) != 0
                                 or resolve(self.dut.chain_en_o) != 0)
        self.model.sys_in_reset = False
        self.model.reset_reference(self.edge_now())
        self.model.apply_sample_config(self.cycle)

        # first access after both resets
        await self.first_access("apb_first_cycle_after_power_on")

        # SYSCLK_MISS may be left from the system domain's reset, and nothing else
        await self.read("CAUSE")
        result = await self.apb.read(self.offset("REF_CAUSE"))
        allowed = REG["REF_CAUSE_SYSCLK_MISS"]
        self.expect(not result.error and not result.data & ~allowed, "REF_CAUSE after power-on",
                    f"0 or {hexa(allowed)}", hexa(result.data))
        self.model.wdg.causes = result.data
        await self.write("REF_CAUSE", MASK32)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    def offset(self, name):
        return self.offsets[name]

    async def read(self, name_or_offset, check=True):
        offset = self.offset(name_or_offset) if isinstance(name_or_offset, str) \
            else name_or_offset
        name = self.names.get(offset, f"0x{offset:03x}")
        if name == "PIN_STATUS":
            # the readback fields follow the pins through a two-flop synchronizer
            await ClockCycles(self.dut.clk_sys_i, 6)
        result = await self.apb.read(offset)
        self.count("apb_read")
        if offset >= 0x800:
            self.count("apb_read_reference")
        if offset in self.names:
            self.read_names.add(name)
        if check:
            self.check_read(offset, name, result)
        return result

    def check_read(self, offset, name, result):
        """Compare a read with the model; dynamic values only at quiescent points."""
        model = self.model
        reg = model.regs.by_offset.get(offset)
        if reg is None:
            self.expect(result.error and result.data == 0, f"read {name}",
                        "PSLVERR, 0", f"PSLVERR {int(result.error)}, {hexa(result.data)}")
            return
        self.expect(not result.error, f"read {name}", "no PSLVERR", "PSLVERR")
        edge = result.perform_edge
        if edge is not None:
            model.wdg.advance_to(edge - 1)
        expected = self.expected_read(name, reg, edge, result.data)
        if isinstance(expected, set):
            self.expect(result.data in expected, f"read {name}",
                        " or ".join(hexa(v) for v in sorted(expected)), hexa(result.data))
        else:
            self.expect(result.data == expected, f"read {name}", hexa(expected),
                        hexa(result.data))

    def expected_read(self, name, reg, edge, observed):
        model = self.model
        if not self.options.present(reg) or reg.access == "WO":
            return 0
        static = model.regs.read(self.offset(name))
        if static.data is not None:
            return static.data
        sample = model.sample.registers()
        if name in sample:
            return sample[name]
        if name == "ERR":
            return model.err_word()
        if name == "LATE_ADDR":
            return model.late_addr
        if name == "CAUSE":
            model.sample.settle()
            return model.record
        if name == "NMI":
            return model.nmi if model.nmi_known else {0, 1}
        if name == "STATUS":
            return model.status_word(model.states_at(self.edge_now() + 1),
                                     refclk_ok=not self.ref_stopped)
        if name == "PIN_STATUS":
            words = set()
            for state in model.states_at(self.edge_now() + 1):
                brake, chain = model.pins_expected(state)
                words.add(brake | chain << 2 | brake << 4 | chain << 6)
            return words
        if name == "CRC_VALUE":
            return model.regs.system_crc()
        if name == "CRC_STATUS":
            return 0x3 if model.crc_good() else 0x2
        if name == "REF_CRC_VALUE":
            return model.regs.reference_crc()
        if name == "REF_CRC_STATUS":
            good = model.regs.reference_values["REF_CRC_REF"] == model.regs.reference_crc()
            return 0x3 if good else 0x2
        if name == "REF_CAUSE":
            if not model.ref_causes_check(edge, observed):
                return model.wdg.causes
            return observed
        if name == "ESC_STATUS":
            words = model.esc_status_words(edge)
            if observed in words:
                model.narrow_state(edge, observed & 0x7)
            return words
        if name == "ESC_TIMER":
            timers = model.timers_at(edge)
            if observed in timers:
                model.narrow_timer(edge, observed)
            return timers
        return self.expected_window(name, edge, observed)

    def expected_window(self, name, edge, observed):
        wdg = self.model.wdg
        window = wdg.window
        if window is None:
            return 0
        if name == "WDG_COUNT":
            # the count a kick performed at the next edge would see
            return wdg.timing.tick(edge - window.start) if edge > window.start else 0
        values = set()
        windows = [window]
        if edge <= window.start + 1 and wdg.previous_window is not None:
            windows.append(wdg.previous_window)
        for candidate in windows:
            if name == "CHALLENGE":
                values.add(candidate.challenge)
            elif name == "SEQUENCE":
                values.add(candidate.sequence)
            else:
                values.update(getattr(candidate, "candidates", [candidate.snapshot]))
        if name == "SNAPSHOT" and len(windows) == 1 and observed in values:
            wdg.resolve_snapshot(observed)
        return values

    async def write(self, name_or_offset, data, strobe=0xF, check=True, unlock=False,
                    edge=None):
        """Write with the model's prediction of PSLVERR and of every side effect."""
        if unlock:
            await self.write("KEY", REG["UNLOCK_KEY"])
        offset = self.offset(name_or_offset) if isinstance(name_or_offset, str) \
            else name_or_offset
        name = self.names.get(offset, f"0x{offset:03x}")
        data &= MASK32
        model = self.model
        start_edge = self.edge_now()
        if offset < 0x800:
            expected = model.write(offset, data, strobe, self.cycle + 2)
            result = await self.apb.access(offset, True, data, strobe)
        elif edge is not None:
            result = await self.apb.access_at_ref_edge(edge, offset, True, data)
            expected = model.write(offset, data, strobe, self.cycle, result.perform_edge)
        else:
            result = await self.apb.access(offset, True, data, strobe)
            expected = model.write(offset, data, strobe, self.cycle, result.perform_edge)
        model.note_levels(start_edge, self.edge_now())
        self.note(f"write {name} = {hexa(data)} strobe {strobe:x}: PSLVERR {int(result.error)}")
        if check:
            self.expect(result.error == expected, f"write {name} = {hexa(data)} strobe "
                        f"{strobe:x}", f"PSLVERR {int(expected)}", f"PSLVERR {int(result.error)}")
        return result

    async def first_access(self, event, refusal_allowed=True):
        """An access whose setup phase is the first cycle after a reset.

        A reference access may be refused at once while the bridge is out of step or the
        reference clock is still judged missing, and otherwise never."""
        choice = self.rng.randrange(4)
        if choice == 0:
            name = self.rng.choice(["ID", "HWCFG", "KEY", "LOCK", "CMD"])
            await self.read(name)
        elif choice == 1:
            await self.write("KEY", REG["UNLOCK_KEY"])
        elif choice == 2:
            await self.write("CMD", self.rng.randrange(4), unlock=False)
        else:
            result = await self.apb.read(self.offset("REF_ID"))
            if not result.error:
                self.expect(result.data == 0x544B5352, "first REF_ID read", hexa(0x544B5352),
                            hexa(result.data))
            else:
                self.expect(refusal_allowed and result.wait_cycles == 0,
                            "first REF_ID read", "answered" if not refusal_allowed else
                            "answered or refused at once",
                            f"refused after {result.wait_cycles} wait cycles")
        self.count(event)

    async def wait_in_step(self, limit=200, refusal_allowed=True):
        """Read REF_ID until the bridge answers; refusals are allowed after a reset."""
        for _ in range(limit):
            result = await self.apb.read(self.offset("REF_ID"))
            self.expect(not result.error or refusal_allowed, "REF_ID after a system reset "
                        "with no reference access in flight", "answered", "refused")
            if not result.error:
                self.expect(result.data == 0x544B5352, "REF_ID after a reset", hexa(0x544B5352),
                            hexa(result.data))
                return
        self.fail("bridge after a reset", "in step within 200 reads", "refusing")

    # -------------------------------------------------------------------------
    # Settling and checks
    # -------------------------------------------------------------------------

    async def settle(self):
        """Wait until every system change in flight has reached the reference side."""
        model = self.model
        target = self.edge_now()
        if model.transitions:
            target = max(target, model.transitions[-1][1] + 1)
        if model.entries:
            target = max(target, max(model.entries) + 1)
        if target > self.edge_now():
            await self.edges.wait_for(target + 1)
        await ClockCycles(self.dut.clk_sys_i, 12)
        await self.keep_encoders()

    async def decide_state(self):
        """Narrow the stage entry until the escalation state is one value now and soon."""
        for _ in range(8):
            edge = self.edge_now() + 6
            if len(self.model.states_at(edge)) == 1 and \
                    len(self.model.states_at(edge + 12)) == 1:
                return
            await self.read("ESC_STATUS")
            await self.read("ESC_TIMER")
        states = self.model.states_at(self.edge_now() + 6)
        if len(states) != 1:
            await self.edges.wait_for(self.edge_now() + 8)

    async def check_all(self, label):
        """Every dynamic register and the pins, at a quiescent point."""
        await self.settle()
        await self.decide_state()
        self.note(f"check {label}")
        for name in ("CAUSE", "STATUS", "REF_CAUSE", "ESC_STATUS", "ESC_TIMER", "PIN_STATUS",
                     "NMI", "ERR", "KEY", "LOCK", "REF_LOCK", "CRC_STATUS", "REF_CRC_STATUS",
                     "LATE_ADDR") + MOTION_REGISTERS:
            await self.read(name)
        if self.options.has_chal_resp and self.model.wdg.window is not None:
            for name in ("CHALLENGE", "SEQUENCE", "SNAPSHOT"):
                await self.read(name)
        await self.check_pins(label)
        self.count("quiescent_check")

    async def check_pins(self, label):
        model = self.model
        await RisingEdge(self.dut.clk_sys_i)
        await ReadOnly()
        edge = self.edge_now() + 1
        states = model.states_at(edge)
        brake = resolve(self.dut.brake_en_o)
        chain = resolve(self.dut.chain_en_o)
        request = resolve(self.dut.sys_rst_req_o)
        nmi = resolve(self.dut.nmi_o)
        await Timer(1, unit="ps")
        if len(states) != 1 or len(model.states_at(edge + 1)) != 1 \
                or model.states_at(edge + 1) != states:
            self.note(f"pins at {label} not checked, state changing")
            self.count("pin_check_skipped")
            return
        state = next(iter(states))
        expected = model.pins_expected(state)
        self.expect((brake, chain) == expected, f"pins at {label} (state "
                    f"{rm.STATE_NAMES[state]})", f"brake {expected[0]} chain {expected[1]}",
                    f"brake {brake} chain {chain}")
        self.expect(request == int(state == STAGE2), f"sys_rst_req_o at {label}",
                    int(state == STAGE2), request)
        if model.nmi_known:
            self.expect(nmi == model.nmi, f"nmi_o at {label}", model.nmi, nmi)
        self.check_pin_history(label)

    def check_pin_history(self, label):
        """Each tripping event dropped the pins within the latency limit."""
        for event_time, what, limit, earliest in self.pin_events:
            falls = [time for time, level in self.pins.changes if not level and
                     time > earliest - SYS_PERIOD_PS]
            self.expect(falls and falls[0] <= event_time + limit * SYS_PERIOD_PS,
                        f"pins after {what}", f"low within {limit} clk_sys cycles",
                        f"fall {((falls[0] - event_time) / SYS_PERIOD_PS):.1f} cycles later"
                        if falls else "no fall")
            self.count("trip_latency_checked")
        self.pin_events = []

        # pins never rise while the model keeps them low
        intervals = list(self.energize_intervals)
        if self.energize_open is not None:
            intervals.append((self.energize_open, now_ps()))
        for time, level in self.pins.changes:
            if level and not any(start <= time <= end for start, end in intervals):
                self.fail(f"pins at {label}", "no rise outside an armed and commanded period",
                          f"rise at {time} ps")
        self.pins.changes = []
        self.energize_intervals = []

    def trip_event(self, time_ps, what, pins_were_high, limit=None, earliest=None):
        """A tripping event whose pin fall is checked against the latency limit.

        earliest is the first event that may also have tripped, when it is in doubt."""
        if pins_were_high:
            self.pin_events.append((time_ps, what, limit or self.latency_limit,
                                    time_ps if earliest is None else earliest))
        self.close_energize()

    def pins_high_expected(self):
        model = self.model
        states = model.states_at(self.edge_now() + 1)
        return states == {ARMED} and model.pins_expected(ARMED) != (0, 0)

    # -------------------------------------------------------------------------
    # Watchdog
    # -------------------------------------------------------------------------

    async def decide_window(self):
        """Read SNAPSHOT while the current window has more than one candidate."""
        for _ in range(3):
            if self.model.wdg.decided:
                return
            await self.read("SNAPSHOT")
            await self.edges.wait_for(self.edge_now() + 2)
        self.expect(self.model.wdg.decided, "SNAPSHOT of the window", "one candidate",
                    "still undecided")

    async def kick_at(self, edge, value, label):
        model = self.model
        self.sync_stale()
        pins_high = self.pins_high_expected()
        self.note(f"kick {label} {hexa(value)} at edge {edge}")
        if self.edges.count > edge - 3:
            edge = self.edges.count + 4
        result = await self.apb.access_at_ref_edge(edge, self.offset("KICK"), True, value)
        # a stale condition due before the kick can change the snapshot of the window it opens
        self.sync_stale()
        model.wdg.advance_to(edge - 1)
        window = model.wdg.window
        outcome = None
        if window is None:
            expected_error = True
            model.write(self.offset("KICK"), value, 0xF, self.cycle, edge)
        else:
            before = model.wdg.causes
            expected_error = model.write(self.offset("KICK"), value, 0xF, self.cycle, edge)
            outcome = model.last_kick
            if model.wdg.causes & ~before and pins_high:
                self.trip_event(result.access_time, f"kick {label}", True)
        self.expect(result.error == expected_error, f"kick {label} at edge {edge}",
                    f"PSLVERR {int(expected_error)}", f"PSLVERR {int(result.error)}")
        return outcome

    async def keep_watchdog(self, horizon=WATCHDOG_HORIZON):
        """Kick with the valid token when the late edge is near."""
        wdg = self.model.wdg
        self.sync_stale()
        if wdg.window is None or self.ref_stopped:
            return
        wdg.advance_to(self.edge_now())
        if wdg.late_edge() - self.edge_now() > horizon:
            return
        await self.decide_window()
        wdg.advance_to(self.edge_now() + 4)
        target = max(self.edge_now() + 5, wdg.window.start + wdg.timing.first_open_offset())
        if target >= wdg.late_edge():
            return
        await self.kick_at(target, wdg.expected_token(), "keep-alive")
        self.count_kick()

    def count_kick(self):
        kick = self.model.last_kick
        if kick is None:
            return
        if kick.outcome == "early":
            self.count("kick_early")
        if kick.outcome == "late":
            self.count("kick_late_edge")
        self.count({"valid": "kick_valid", "wrong": "kick_wrong", "repeated": "kick_repeated",
                    "out_of_order": "kick_out_of_order"}[kick.token_class])

    # -------------------------------------------------------------------------
    # Encoders
    # -------------------------------------------------------------------------

    def stale_due(self):
        """Cycle at which the first enabled encoder goes stale, or None."""
        due = []
        for encoder in self.model.sample.encoders[:2 if self.options.has_enc1 else 1]:
            if encoder.config.enable and not encoder.stale:
                due.append(encoder.last_valid + encoder.config.stale_limit + 1)
        return min(due) if due else None

    def sync_stale(self):
        """Bring a stale condition that came due while waiting into the model."""
        due = self.stale_due()
        if due is None or due + 6 > self.cycle:
            return
        pins_high = self.pins_high_expected()
        edge = self.edges.index_at(self.time_of(due))
        marks = self.sample_marks()
        self.model.sample.advance(self.cycle)
        self.note_sample_levels(edge, edge, marks)
        self.note(f"stale condition from cycle {due}")
        self.trip_event(self.time_of(due + 5), "stale gap", pins_high)
        self.count("stale_gap")

    async def keep_encoders(self):
        """Refresh the encoders well before their stale limit."""
        due = self.stale_due()
        if due is not None and due - self.cycle < 12000:
            await self.burst(clean=True, count=16)

    def angles(self, count, max_step, direction=0, steady=False):
        steps = self.np_rng.integers(-max_step, max_step + 1, size=count)
        if self.rng.random() < 0.3:
            steps[:] = self.rng.randrange(-max_step, max_step + 1)
        if direction:
            steps = direction * (np.abs(steps) + 1)
        if steady:
            steps[:] = direction * max_step
        angles = self.angle + np.cumsum(steps)
        self.angle = int(angles[-1])
        return angles

    async def burst(self, clean=False, count=None, concurrent=None, still=False):
        """One stream on every enabled encoder, then the model update and the level change."""
        rng = self.rng
        count = count or rng.randrange(40, 400)
        max_step = rng.choice((0, 3, 40, 400)) if not clean else 8
        if still:
            max_step = 0
        direction = 0
        if not clean and rng.random() < 0.08:
            # a steady speed above the limit, long enough for the filter to settle
            max_step = self.fast_step
            direction = rng.choice((-1, 1))
            count = max(count, (3 << self.model.regs.system_values["SPEED_K"]) + 50)
            self.count("overspeed_burst")
        if not clean and self.overflow_direction:
            direction, self.overflow_direction = self.overflow_direction, 0
            max_step = max(max_step, 40)
            count = max(count, 120)
        angles = self.angles(count, max_step, direction, steady=max_step == self.fast_step)
        sin, cos = stim.exact_vectors(self.width, angles)
        streams = {0: [sin.copy(), cos.copy()]}
        kinds = []
        if self.options.has_enc1:
            angles1 = angles.copy()
            if not clean and rng.random() < 0.08:
                start = rng.randrange(count)
                slip = rng.choice((-1, 1)) * rng.randrange(4, 400)
                angles1[start:] += slip
                kinds.append(f"slip {slip} from sample {start}")
                self.count("encoder_slip")
            streams[1] = list(stim.exact_vectors(self.width, angles1))
        if not clean and rng.random() < 0.25:
            index = rng.randrange(len(streams))
            start = rng.randrange(count // 2)
            length = min(rng.randrange(1, 10), count - start)
            weak_sin, weak_cos = stim.vectors(angles[start:start + length], self.width,
                                              radius=0.05)
            streams[index][0][start:start + length] = weak_sin
            streams[index][1][start:start + length] = weak_cos
            kinds.append(f"weak run {length} on encoder {index} from sample {start}")
            self.count("weak_sample_run")
        for index in streams:
            if not clean and rng.random() < 0.5:
                gaps = stim.random_gaps(count, rng.random() * 0.5, rng.randrange(1, 40),
                                        rng.getrandbits(32))
                self.count("encoder_gap")
            else:
                gaps = np.zeros(count, dtype=np.int64)
            self.encoders.load(index, streams[index][0], streams[index][1], gaps)
        self.note(f"burst {count} samples, step up to {max_step} {', '.join(kinds)}")
        pins_high = self.pins_high_expected()
        start_edge = self.edge_now()
        events_before = len(self.model.sample.events)
        marks = self.sample_marks()
        self.reset_cut = None
        task = cocotb.start_soon(self.encoders.run(self.cycle_of))
        if concurrent is not None:
            await concurrent()
        await task
        await ClockCycles(self.dut.clk_sys_i, DRAIN_CYCLES)
        self.apply_stream(start_edge, events_before, pins_high, marks)
        self.count("encoder_burst")

    def consume_stream(self, last_cycle, reset_cycle):
        """Give the model the samples accepted up to a cycle, for a reset in mid-stream.

        Their cross-checks all finish before the reset, which the model reaches."""
        accepted = {}
        for index in (0, 1):
            items = self.encoders.take(index, last_cycle)
            if not items or (index == 1 and not self.options.has_enc1):
                continue
            accepted[index] = (np.array([item[0] for item in items], dtype=np.int64),
                               np.array([sm.sign_extend(item[1], self.width) for item in items]),
                               np.array([sm.sign_extend(item[2], self.width) for item in items]))
        if accepted:
            self.model.sample.stream(accepted)
        self.model.sample.advance(reset_cycle)

    def apply_stream(self, start_edge, events_before, pins_high, marks):
        model = self.model
        accepted = {}
        for index in (0, 1):
            items = self.encoders.take(index)
            if not items or (index == 1 and not self.options.has_enc1):
                continue
            accepted[index] = (np.array([item[0] for item in items], dtype=np.int64),
                               np.array([sm.sign_extend(item[1], self.width) for item in items]),
                               np.array([sm.sign_extend(item[2], self.width) for item in items]))
        if accepted:
            model.sample.stream(accepted)
        model.sample.advance(self.cycle)
        new_events = model.sample.events[events_before:]
        if new_events:
            first_cycle = min(cycle for cycle, _bits in new_events)
            earliest = min(cycle for cycle, _bits in new_events)
            latest = max(cycle for cycle, _bits in new_events)
            first_edge = self.edges.index_at(self.time_of(earliest))
            last_edge = self.edges.index_at(self.time_of(latest + LATENCY_LIMIT))
            names = [sm.CAUSE_NAMES.get(bit, hex(bit)) for _c, bits in new_events
                     for bit in sm.CAUSE_NAMES if bits & bit]
            self.note(f"sample conditions {names} from cycle {first_cycle}")
            if "DOOR_ZONE" in names:
                self.count("door_zone_fault")
            for cause, event in (("OVERFLOW", "position_overflow"),
                                 ("ENC0_AMP", "amplitude_fault"),
                                 ("ENC1_AMP", "amplitude_fault"),
                                 ("DISAGREE", "disagreement"),
                                 ("OVERSPEED", "overspeed_fault")):
                if cause in names:
                    self.count(event)
            self.note_sample_levels(first_edge, last_edge, marks)
            if self.reset_cut is not None and self.time_of(first_cycle) >= self.reset_cut:
                # a reset in the same burst had already dropped the pins
                pins_high = False
            self.trip_event(self.time_of(first_cycle), f"sample conditions {names}", pins_high,
                            earliest=self.time_of(earliest))
        else:
            self.note_sample_levels(start_edge, self.edge_now(), marks)

    # -------------------------------------------------------------------------
    # Waiting with the watchdog and encoders kept alive
    # -------------------------------------------------------------------------

    async def idle_until_edge(self, edge, keep_encoders=True):
        """Wait for a clk_ref edge count in chunks, refreshing the encoders on the way."""
        while self.edge_now() < edge - 40:
            chunk = min(edge - 40 - self.edge_now(), 300)
            await self.edges.wait_for(self.edge_now() + chunk)
            if keep_encoders:
                await self.keep_encoders()
        await self.edges.wait_for(edge)

    async def idle_cycles(self, cycles, keep_encoders=True, kick=True):
        end = self.cycle + cycles
        while self.cycle < end:
            await ClockCycles(self.dut.clk_sys_i, min(3000, end - self.cycle))
            if kick:
                await self.keep_watchdog()
            if keep_encoders:
                await self.keep_encoders()

    # -------------------------------------------------------------------------
    # Configuration
    # -------------------------------------------------------------------------

    def system_words(self):
        rng = self.rng
        words = {"ENC_CTRL": 0x3 if self.options.has_enc1 else 0x1}
        stale = self.stale_limit
        sin_offset = rng.randrange(-8, 9) & 0xFFFFFF
        cos_offset = rng.randrange(-8, 9) & 0xFFFFFF
        gain = (0x8000 + rng.randrange(-0x200, 0x200)) | \
            ((0x8000 + rng.randrange(-0x200, 0x200)) << 16)
        for index in range(2 if self.options.has_enc1 else 1):
            prefix = f"ENC{index}_"
            words.update({
                prefix + "SIN_OFS": sin_offset,
                prefix + "COS_OFS": cos_offset,
                prefix + "GAIN": gain,
                prefix + "AMP_MIN": rng.randrange(0x2000, 0x6000),
                prefix + "AMP_MAX": rng.randrange(0x14000, 0x1C000),
                prefix + "INV_LIMIT": rng.randrange(0, 7),
                prefix + "STALE_LIMIT": stale,
            })
        overspeed_steps = rng.randrange(800, 3000)
        self.fast_step = overspeed_steps + 600
        words.update({
            "SPEED_K": rng.randrange(0, 9),
            "OVERSPEED": overspeed_steps << 16,
            "STANDSTILL": rng.randrange(0x100, 0x40000),
            "ZONE_HALF": rng.randrange(1000, 300000),
        })
        if self.options.has_channel_b:
            # a ratio a little off 1.0 and a small offset, which ALIGN absorbs at each stop
            ratio = 0x01000000
            if rng.random() < 0.7:
                ratio += rng.randrange(-0x1000, 0x1001)
            offset = rng.randrange(-64, 65) if rng.random() < 0.5 else 0
            words.update({"RATIO": ratio, "XC_OFFSET": offset & MASK32,
                          "XC_TOL": rng.randrange(2, 17),
                          "XC_DEBOUNCE": rng.randrange(0, 9)})
        words.update({
            "SETTLE": rng.randrange(8, 32),
            "REFCLK_INTERVAL": rng.randrange(256, 4096),
            "REFCLK_MISS": rng.randrange(24, 41),
            "BACKUP_DELAY": rng.randrange(2000, 100000),
            "BACKUP_PULSE": rng.randrange(4, 64),
        })
        return words

    def reference_words(self):
        rng = self.rng
        prescale = rng.choice((0, 1, 3))
        ticks = prescale + 1
        open_tick = -(-rng.randrange(12, 61) // ticks)
        close_tick = rng.randrange(1200, 2001) // ticks - 1
        words = {
            "PRESCALE": prescale,
            "WDG_CLOSE": close_tick,
            "WDG_OPEN": open_tick,
            "ESC_DELAY": max(1, rng.randrange(30, 1500) // ticks),
            "RST_PULSE": max(1, min(255, rng.randrange(2, 200) // ticks)),
        }
        if self.options.has_chal_resp:
            words["CHAL_SEED"] = rng.getrandbits(32) | 1
        return words

    async def configure_system(self):
        """Program, CRC and lock the system bank in a random order of the words."""
        words = list(self.system_words().items())
        self.rng.shuffle(words)
        for name, value in words:
            await self.write(name, value, unlock=True)
            self.count("apb_covered_write")
        await self.write("CRC_REF", self.model.regs.system_crc(), unlock=True)
        bits = [1, 2, 4, 8]
        self.rng.shuffle(bits)
        for bit in bits:
            await self.write("LOCK", bit, unlock=True)
        self.note("system bank configured and locked")

    async def configure_reference(self):
        words = self.reference_words()
        illegal = [("WDG_CLOSE", self.rng.randrange(0, 16)), ("WDG_CLOSE", (1 << 20) + 1),
                   ("ESC_DELAY", 0), ("RST_PULSE", 0)]
        if self.options.has_chal_resp:
            illegal.append(("CHAL_SEED", 0))
        name, value = self.rng.choice(illegal)
        result = await self.write(name, value, unlock=True)
        if result.error:
            self.count("apb_value_refused")
        # the close tick first, which keeps WDG_OPEN <= WDG_CLOSE after every write
        order = ["PRESCALE", "WDG_CLOSE", "WDG_OPEN", "ESC_DELAY", "RST_PULSE"]
        if "CHAL_SEED" in words:
            order.append("CHAL_SEED")
        for name in order:
            await self.write(name, words[name], unlock=True)
            self.count("apb_covered_write")
        await self.write("REF_CRC_REF", self.model.regs.reference_crc(), unlock=True)
        await self.write("REF_LOCK", 0xF, unlock=True)
        self.note(f"reference bank configured and locked: {words}")

    async def preset(self):
        value = self.rng.randrange(-(1 << 20), 1 << 20) & MASK32
        if self.rng.random() < 0.06:
            # close to either end of the position range, for the overflow condition
            value = self.rng.choice((0x7FFFFFFF - self.rng.randrange(0, 3000),
                                     0x80000000 + self.rng.randrange(0, 3000)))
            self.overflow_direction = 1 if value < 0x80000000 else -1
        elif self.overflow_direction:
            # stay near that end until a burst drives the position over it
            distance = 500 + (value & 0x7FF)
            value = 0x7FFFFFFF - distance if self.overflow_direction > 0 else 0x80000000 + distance
        await self.write("PRESET_A", value, unlock=True)
        command = REG["MOTION_CMD_PRESET_A"]
        if self.options.has_channel_b:
            await self.write("PRESET_B", value, unlock=True)
            command |= REG["MOTION_CMD_PRESET_B"]
        await self.write("MOTION_CMD", command, unlock=True)
        self.count("preset")

    # -------------------------------------------------------------------------
    # Arming and recovery
    # -------------------------------------------------------------------------

    def open_energize(self):
        if self.energize_open is None:
            self.energize_open = now_ps()

    def close_energize(self):
        if self.energize_open is not None:
            self.energize_intervals.append((self.energize_open, now_ps()))
            self.energize_open = None

    async def arm(self):
        await self.settle()
        self.open_energize()
        await self.write("KEY", REG["UNLOCK_KEY"])
        await self.write("ARM", REG["ARM_KEY"])
        accepted = self.model.phase == ARMED
        self.count("arm_accepted" if accepted else "arm_refused")
        if accepted and self.model.regs.system_values["CMD"] != 3:
            await self.write("CMD", 3, unlock=True)
        if not accepted:
            self.close_energize()
        return accepted

    async def clean_up(self):
        """Remove every present condition so that the records can be cleared."""
        if self.door:
            await self.set_door(0)
        await self.burst(clean=True, count=24)
        await self.preset()
        if self.options.has_channel_b:
            # standstill samples give a cross-check at the new positions for ALIGN to take
            await self.burst(clean=True, count=24, still=True)
            await self.read("XC_DIFF")
            result = await self.write("MOTION_CMD", REG["MOTION_CMD_ALIGN"], unlock=True)
            self.count("align_refused" if result.error else "align_accepted")
            await self.burst(clean=True, count=8, still=True)
        await self.settle()
        await self.write("CAUSE", MASK32)
        await self.write("REF_CAUSE", MASK32)
        await self.write("NMI", 1)

    async def recover(self, interloper=False):
        model = self.model
        await self.keep_watchdog(horizon=1000)
        await self.settle()
        await self.decide_state()
        edge = self.edge_now() + 8
        states = model.states_at(edge)
        if STAGE2 in states:
            # wait for HALTED, where recovery is accepted again
            prescale, delay, pulse = model.esc_params
            await self.read("ESC_STATUS")
            self.count("stage_two")
            halted = max(model.entries) + (delay + pulse) * (prescale + 1) + 2
            await self.idle_until_edge(halted)
            await self.read("ESC_STATUS")
            self.count("halted")
        await self.clean_up()
        await self.write("RECOVER", REG["RECOVER_KEY1"])
        if interloper:
            await self.write("REF_CAUSE", 0)
        await self.decide_state()
        edge = self.edge_now() + 5
        while len(model.states_at(edge)) != 1:
            edge += 1
        result = await self.write("RECOVER", REG["RECOVER_KEY2"], edge=edge)
        self.count("recover_refused" if result.error else "recover_accepted")
        return not result.error

    # -------------------------------------------------------------------------
    # Pins and inputs
    # -------------------------------------------------------------------------

    async def set_door(self, level):
        pins_high = self.pins_high_expected()
        await RisingEdge(self.dut.clk_sys_i)
        self.dut.door_open_i.value = level
        self.door = level
        time = now_ps()
        events_before = len(self.model.sample.events)
        self.model.sample.set_door(bool(level), self.cycle)
        start = self.edge_now()
        await ClockCycles(self.dut.clk_sys_i, 8)
        self.model.note_levels(start, self.edge_now())
        self.note(f"door_open_i = {level}")
        if len(self.model.sample.events) > events_before:
            self.count("door_zone_fault")
            self.trip_event(time, "door opened outside the zone", pins_high)
        self.count("door_toggle")


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------

class Operations:
    """Random operations on a bench, each leaving the block at a known state."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng

    async def apb_random(self):
        bench = self.bench
        rng = self.rng
        model = bench.model
        all_names = [reg.name for reg in rm.SYSTEM_REGISTERS + rm.REFERENCE_REGISTERS]
        kind = rng.choices(
            ("read", "covered", "uncovered", "wrong_key", "no_key", "strobe", "unmapped",
             "misaligned", "read_only", "err", "arm", "clear"),
            (26, 8, 10, 5, 4, 5, 5, 3, 5, 3, 4, 4))[0]
        if kind == "read":
            for _ in range(rng.randrange(1, 6)):
                await bench.read(rng.choice(all_names))
        elif kind == "covered":
            name = rng.choice(rm.SYSTEM_CRC_ORDER + rm.REFERENCE_CRC_ORDER)
            reg = model.regs.by_offset[bench.offset(name)]
            value = rng.getrandbits(32) & reg.mask
            bank_lock = model.regs.lock_of(bench.offset(name))
            locked = (bank_lock >> reg.group) & 1
            result = await bench.write(name, value, unlock=True)
            bench.count("apb_locked_write" if locked else "apb_covered_write")
            if result.error and not locked:
                bench.count("apb_value_refused")
        elif kind == "uncovered":
            name = rng.choice(("ZONE_CENTER", "PRESET_A", "PRESET_B", "CMD", "KEY", "CRC_REF",
                               "REF_CRC_REF", "SWTRIP", "MOTION_CMD", "LOCK", "REF_LOCK"))
            value = rng.getrandbits(32)
            if name == "CMD":
                value = rng.choice((3, 3, 3, 0, 1, 2))
                if value == 3 and model.phase == ARMED:
                    bench.open_energize()
            elif name in ("SWTRIP", "MOTION_CMD"):
                value = 0
            elif name in ("LOCK", "REF_LOCK"):
                value = model.regs.lock_of(bench.offset(name))
            elif name == "ZONE_CENTER":
                value = model.sample.channels[0].position + rng.randrange(-2000, 2000)
            await bench.write(name, value, unlock=rng.random() < 0.9)
            bench.count("apb_uncovered_write")
        elif kind == "wrong_key":
            await bench.write("KEY", REG["UNLOCK_KEY"])
            await bench.write("KEY", rng.getrandbits(32) | 0x100)
            name = rng.choice(("CMD", "LOCK", "PRESET_A", "ZONE_CENTER", "ARM", "REF_LOCK",
                               "SPEED_K", "PRESCALE"))
            await bench.write(name, model.regs.value(name) if name in ("CMD",) else 0)
            bench.count("apb_wrong_key")
        elif kind == "no_key":
            name = rng.choice(("CMD", "PRESET_B", "CRC_REF", "MOTION_CMD", "ARM", "REF_CRC_REF"))
            value = model.regs.value(name) if name == "CMD" else 0
            await bench.write(name, value)
            bench.count("apb_no_key")
        elif kind == "strobe":
            name = rng.choice(all_names)
            if name in ("KICK", "RECOVER", "ARM"):
                name = "CMD"
            reg = model.regs.by_offset[bench.offset(name)]
            await bench.write(name, rng.getrandbits(32), strobe=rng.randrange(0, 15),
                              unlock=reg.protected and rng.random() < 0.7)
            bench.count("apb_partial_strobe")
        elif kind == "unmapped":
            offset = rng.choice(UNMAPPED)
            if rng.random() < 0.5:
                await bench.read(offset)
            else:
                await bench.write(offset, rng.getrandbits(32))
            bench.count("apb_unmapped")
        elif kind == "misaligned":
            offset = bench.offset(rng.choice(all_names)) | rng.randrange(1, 4)
            if rng.random() < 0.5:
                await bench.read(offset)
            else:
                await bench.write(offset, rng.getrandbits(32))
            bench.count("apb_misaligned")
        elif kind == "read_only":
            name = rng.choice([reg.name for reg in rm.SYSTEM_REGISTERS + rm.REFERENCE_REGISTERS
                               if reg.access == "RO"])
            await bench.write(name, rng.getrandbits(32), unlock=rng.random() < 0.5)
            bench.count("apb_read_only_write")
        elif kind == "err":
            await bench.read("ERR")
            await bench.write("ERR", rng.getrandbits(3))
            bench.count("apb_err_clear")
        elif kind == "arm":
            if model.phase == SAFE:
                await bench.arm()
            else:
                if model.phase == ARMED:
                    bench.open_energize()
                await bench.write("ARM", REG["ARM_KEY"], unlock=True)
                bench.count("arm_refused")
        else:
            await bench.settle()
            name = rng.choice(("CAUSE", "REF_CAUSE", "NMI"))
            await bench.write(name, rng.getrandbits(16))

    async def kick(self):
        bench = self.bench
        rng = self.rng
        wdg = bench.model.wdg
        if wdg.window is None:
            await bench.kick_at(bench.edge_now() + 5, rng.getrandbits(32), "idle watchdog")
            return
        kind = rng.choice(("valid", "early", "wrong", "repeated", "out_of_order", "late_edge",
                           "timeout"))
        await bench.keep_watchdog(horizon=500)
        wdg.advance_to(bench.edge_now() + 4)
        await bench.decide_window()
        now = bench.edge_now() + 5
        open_edge = wdg.window.start + wdg.timing.first_open_offset()
        late = wdg.late_edge()
        pins_high = bench.pins_high_expected()

        if kind in ("early", "out_of_order") and now >= open_edge - 2:
            # a kick that opens a fresh window first
            await bench.kick_at(max(now, open_edge), wdg.expected_token(), "valid")
            bench.count_kick()
            await bench.decide_window()
            now = bench.edge_now() + 5
            open_edge = wdg.window.start + wdg.timing.first_open_offset()
            late = wdg.late_edge()
        if kind == "valid":
            edge = rng.randrange(max(now, open_edge), max(max(now, open_edge) + 1,
                                                          min(late - 2, now + 300)))
            await bench.kick_at(edge, wdg.expected_token(), "valid")
        elif kind == "early":
            if now < open_edge:
                await bench.kick_at(rng.randrange(now, open_edge), wdg.expected_token(), "early")
        elif kind == "wrong":
            edge = rng.randrange(now, max(now + 1, min(late - 2, now + 300)))
            value = rng.getrandbits(32)
            await bench.kick_at(edge, value, "wrong")
        elif kind == "repeated":
            if wdg.previous_token is None or not wdg.previous_accepted:
                await bench.kick_at(max(now, open_edge), wdg.expected_token(), "valid")
                bench.count_kick()
                now = bench.edge_now() + 5
            await bench.kick_at(now + rng.randrange(0, 100), wdg.previous_token or 0, "repeated")
        elif kind == "out_of_order":
            if now < open_edge:
                await bench.kick_at(now, wdg.expected_token(), "early")
                bench.count_kick()
                await bench.decide_window()
                now = bench.edge_now() + 5
            await bench.kick_at(now + rng.randrange(0, 40), wdg.previous_token or 0,
                                "out of order")
        elif kind == "late_edge":
            await bench.idle_until_edge(late - 30)
            await bench.decide_window()
            wdg.advance_to(bench.edge_now())
            await bench.kick_at(wdg.late_edge(), wdg.expected_token(), "at the late edge")
        else:
            await bench.idle_until_edge(late + 4)
            wdg.advance_to(bench.edge_now() - 1)
            bench.count("watchdog_late_timeout")
            if pins_high:
                bench.trip_event(bench.edges.time_of(late), "late timeout", True)
            bench.note(f"watchdog late at edge {late}")
            return
        bench.count_kick()

    async def burst(self):
        bench = self.bench
        await bench.keep_watchdog()

        async def traffic():
            for _ in range(self.rng.randrange(0, 6)):
                await ClockCycles(bench.dut.clk_sys_i, self.rng.randrange(1, 60))
                await bench.read(self.rng.choice(("ID", "HWCFG", "LOCK", "REF_ID", "REF_LOCK",
                                                  "SPEED_K", "PRESCALE", "CRC_REF")))
        await bench.burst(concurrent=traffic)

    async def door(self):
        bench = self.bench
        await bench.keep_watchdog()
        await bench.settle()
        await bench.set_door(0 if bench.door else 1)
        if bench.door and self.rng.random() < 0.5:
            result = await bench.write("ZONE_CENTER", self.rng.getrandbits(32), unlock=True)
            bench.count("zone_center_refused" if result.error else "zone_center_write")

    async def readback_fault(self):
        """Drive one readback pair against its output, past the settle time."""
        bench = self.bench
        dut = bench.dut
        model = bench.model
        await bench.keep_watchdog()
        await bench.settle()
        await bench.decide_state()
        pins_high = bench.pins_high_expected()
        settle = model.regs.system_values["SETTLE"]
        state = next(iter(model.states_at(bench.edge_now() + 1)))
        brake, chain = model.pins_expected(state)
        pin = self.rng.choice(("brake", "chain"))
        forced = 3 - (brake if pin == "brake" else chain)
        bench.scu.stop_loopback()
        await RisingEdge(dut.clk_sys_i)
        getattr(dut, f"{pin}_fb_i").value = forced
        time = now_ps()
        start = bench.edge_now()
        bench.note(f"{pin}_fb_i forced to {forced} for {settle + 40} cycles (SETTLE {settle})")
        await ClockCycles(dut.clk_sys_i, settle + 40)
        model.other_causes |= READBACK
        model.note_levels(start, bench.edge_now())
        bench.trip_event(time, f"{pin} readback mismatch", pins_high,
                         limit=bench.latency_limit + settle)
        bench.scu.start_loopback()
        await ClockCycles(dut.clk_sys_i, 8)
        bench.count("readback_fault")

    async def read_sweep(self):
        """Every register of both banks once, in random order, at a quiescent point."""
        bench = self.bench
        await bench.keep_watchdog()
        await bench.settle()
        await bench.decide_state()
        names = [reg.name for reg in rm.SYSTEM_REGISTERS + rm.REFERENCE_REGISTERS]
        self.rng.shuffle(names)
        for name in names:
            await bench.read(name)
            if name in ("XC_DIFF", "POS_A") and self.rng.random() < 0.1:
                await bench.keep_watchdog()
        bench.count("register_sweep")

    async def motion(self):
        bench = self.bench
        rng = self.rng
        model = bench.model
        await bench.keep_watchdog()
        await bench.settle()
        kind = rng.choice(("preset", "align", "zone"))
        if kind == "preset":
            await bench.preset()
        elif kind == "align":
            await bench.read("XC_DIFF")
            result = await bench.write("MOTION_CMD", REG["MOTION_CMD_ALIGN"], unlock=True)
            bench.count("align_refused" if result.error else "align_accepted")
        else:
            value = model.sample.channels[0].position + rng.randrange(-1000, 1000)
            result = await bench.write("ZONE_CENTER", value, unlock=True)
            bench.count("zone_center_refused" if result.error else "zone_center_write")
        await ClockCycles(bench.dut.clk_sys_i, 10)

    async def software_trip(self):
        bench = self.bench
        await bench.keep_watchdog()
        await bench.settle()
        pins_high = bench.pins_high_expected()
        result = await bench.write("SWTRIP", 1)
        bench.trip_event(result.access_time, "SWTRIP", pins_high)
        bench.count("sw_trip")
        await bench.settle()
        await bench.read("ESC_STATUS")

    async def recover(self):
        bench = self.bench
        model = bench.model
        if model.phase == ARMED:
            await bench.read("ESC_STATUS")
            return
        if model.phase == SAFE:
            await bench.clean_up()
            await bench.arm()
            return
        if self.rng.random() < 0.2:
            await bench.write("ARM", REG["ARM_KEY"])
            bench.count("arm_refused")
        await bench.recover(interloper=self.rng.random() < 0.15)
        if model.phase == SAFE and self.rng.random() < 0.9:
            await bench.arm()

    async def check(self):
        await self.bench.keep_watchdog()
        await self.bench.check_all("random check")

    async def stale(self):
        bench = self.bench
        await bench.keep_watchdog()
        due = bench.stale_due()
        if due is None:
            return
        pins_high = bench.pins_high_expected()
        extra = self.rng.randrange(50, 3000)
        bench.note(f"stale gap to cycle {due + extra}, stale at {due}")
        while bench.cycle < due + extra:
            await ClockCycles(bench.dut.clk_sys_i, min(2000, due + extra - bench.cycle))
            await bench.keep_watchdog()
        bench.sync_stale()
        await bench.burst(clean=True, count=16)

    async def stage_two(self):
        bench = self.bench
        model = bench.model
        if model.phase != STAGE1:
            return
        await bench.settle()
        await bench.decide_state()
        prescale, delay, pulse = model.esc_params
        stage_two = min(model.entries) + delay * (prescale + 1)
        halted = max(model.entries) + (delay + pulse) * (prescale + 1)
        if stage_two - bench.edge_now() > 2500:
            return
        await bench.idle_until_edge(stage_two + 2)
        await bench.check_all("stage two")
        if STAGE2 in model.states_at(bench.edge_now()):
            bench.count("stage_two")
        await bench.idle_until_edge(halted + 2)
        await bench.check_all("halted")
        bench.count("halted")

    # -------------------------------------------------------------------------
    # Resets and clock stops
    # -------------------------------------------------------------------------

    async def system_reset(self):
        bench = self.bench
        dut = bench.dut
        rng = self.rng
        model = bench.model
        await bench.keep_watchdog(horizon=1200)
        await bench.settle()
        if bench.door:
            await bench.set_door(0)
            await bench.settle()
        reset_cycle = []
        in_flight = rng.random() < 0.5

        async def cut():
            marks = bench.sample_marks()
            start_edge = bench.edge_now()
            await ClockCycles(dut.clk_sys_i, rng.randrange(20, 300))
            if in_flight:
                # a reference read cut by the reset, which must never hang the bus
                cocotb.start_soon(bench.apb.begin(bench.offset(rng.choice(
                    ("REF_ID", "PRESCALE", "ESC_STATUS")))))
                await ClockCycles(dut.clk_sys_i, rng.randrange(1, 30))
            await RisingEdge(dut.clk_sys_i)
            dut.rst_sys_ni.value = 0
            bench.reset_cut = now_ps()
            reset_cycle.append(bench.cycle)
            bench.consume_stream(bench.cycle - bench.width - 11, bench.cycle)
            bench.note_sample_levels(start_edge, bench.edge_now(), marks)
            bench.close_energize()
            await ClockCycles(dut.clk_sys_i, 3)
            bench.apb.abort()
            await RisingEdge(dut.clk_sys_i)
            offset = bench.offset(rng.choice(("ID", "CMD", "REF_ID", "KEY")))
            result = await bench.apb.access(offset, rng.random() < 0.5, 0)
            bench.expect(result.error and result.wait_cycles == 0 and
                         (result.write or result.data == 0),
                         "access during the system reset", "PSLVERR at once, no data",
                         f"PSLVERR {int(result.error)} after {result.wait_cycles} wait cycles")
            bench.count("apb_during_sys_reset")
            await ClockCycles(dut.clk_sys_i, rng.randrange(0, 8))
            dut.rst_sys_ni.value = 1
            await ClockCycles(dut.clk_sys_i, 2)
            model.reset_system(bench.cycle)
            model.apply_sample_config(bench.cycle)
            bench.note("system reset released")
            await bench.first_access("apb_first_cycle_after_sys_reset", in_flight)

        bench.note("system reset in mid traffic")
        await bench.burst(clean=True, count=rng.randrange(200, 500), concurrent=cut)
        model.note_levels(bench.edges.index_at(bench.time_of(reset_cycle[0])), bench.edge_now())
        bench.count("sys_reset_mid_traffic")
        await bench.wait_in_step(refusal_allowed=in_flight)
        await bench.check_all("after system reset")
        await self.read_sweep()
        await bench.configure_system()
        await bench.burst(clean=True, count=24)
        await bench.preset()
        await bench.check_all("system bank configured again")

    async def reference_reset(self):
        bench = self.bench
        dut = bench.dut
        rng = self.rng
        model = bench.model
        await bench.settle()

        async def cut():
            marks = bench.sample_marks()
            start_edge = bench.edge_now()
            await ClockCycles(dut.clk_sys_i, rng.randrange(20, 300))
            await RisingEdge(dut.clk_sys_i)
            dut.rst_ref_ni.value = 0
            bench.reset_cut = now_ps()
            bench.consume_stream(bench.cycle - bench.width - 11, bench.cycle)
            bench.note_sample_levels(start_edge, bench.edge_now(), marks)
            bench.close_energize()
            await ClockCycles(dut.clk_sys_i, 6)
            result = await bench.apb.access(bench.offset(rng.choice(("REF_ID", "ESC_STATUS",
                                                                     "KICK"))),
                                            rng.random() < 0.5, 0)
            bench.expect(result.error and result.wait_cycles == 0,
                         "reference access during the reference reset", "PSLVERR at once",
                         f"PSLVERR {int(result.error)} after {result.wait_cycles} wait cycles")
            bench.count("apb_during_ref_reset")
            await ClockCycles(dut.clk_ref_i, rng.randrange(1, 5))
            await Timer(3000, unit="ps")
            dut.rst_ref_ni.value = 1
            # the record takes conditions again from the third clk_sys edge after the release
            record_from = bench.cycle_of(now_ps() - SYS_PERIOD_PS // 2) + 3
            await ClockCycles(dut.clk_ref_i, 2)
            for _ in range(64):
                status = await bench.apb.read(bench.offset("STATUS"))
                if not status.data & REG["STATUS_REF_RESET"]:
                    break
            else:
                bench.fail("STATUS.REF_RESET after the reference reset", "cleared", "stuck")
            model.reset_reference(bench.edge_now(), record_from)
            bench.note("reference reset released")
            await bench.first_access("apb_first_cycle_after_ref_reset")

        bench.note("reference reset in mid traffic")
        await bench.burst(clean=True, count=rng.randrange(200, 500), concurrent=cut)
        bench.count("ref_reset_mid_traffic")
        await bench.wait_in_step()
        await bench.check_all("after reference reset")
        await self.read_sweep()
        await bench.configure_reference()
        await bench.check_all("reference bank configured again")

    async def reference_clock_stop(self):
        bench = self.bench
        dut = bench.dut
        rng = self.rng
        model = bench.model
        await bench.keep_watchdog(horizon=1200)
        await bench.settle()
        miss = model.miss_copy
        missing = rng.random() < 0.5
        gap = rng.randrange(miss + 10, 230) if missing else rng.randrange(14, miss - 3)
        pins_high = bench.pins_high_expected()

        across = rng.random() < 0.5
        await RisingEdge(dut.clk_ref_i)
        await Timer(5000, unit="ps")
        if across:
            # a bridged read whose request toggle flips just before the stop, so that the
            # reference side performs it only once the clock is back
            await RisingEdge(dut.clk_sys_i)
            late_offset = bench.offset(rng.choice(("REF_ID", "PRESCALE", "ESC_STATUS")))
            access_time, perform_edge, _ready = await bench.apb.begin(late_offset)
        bench.scu.tb.ref_clock.stop()
        last_edge = bench.edges.times[-1]
        last_index = bench.edges.count
        bench.note(f"clk_ref stopped for a {gap}-cycle gap between edges (miss limit {miss})"
                   + (" with a bridged read in flight" if across else ""))
        waiting = None
        if across and missing:
            result = await bench.apb.complete(late_offset, access_time=access_time)
            bench.expect(result.error and miss <= result.wait_cycles <= miss + 20,
                         "bridged read waiting when clk_ref stopped",
                         f"PSLVERR after {miss} to {miss + 20} wait cycles",
                         f"PSLVERR {int(result.error)} after {result.wait_cycles} wait cycles")
            model.err_late = True
            model.late_addr = late_offset
            bench.count("bridge_access_across_stop")
        elif across:
            waiting = cocotb.start_soon(bench.apb.complete(late_offset, access_time=access_time))

        # system traffic during the stop, and a reference access once it is judged missing
        restart_at = last_edge + gap * SYS_PERIOD_PS - REF_PERIOD_PS
        if missing:
            bench.ref_stopped = True
            await Timer(max(1, last_edge + (miss + 12) * SYS_PERIOD_PS - now_ps()), unit="ps")
            await RisingEdge(dut.clk_sys_i)
            result = await bench.apb.read(bench.offset("REF_ID"))
            bench.expect(result.error and result.wait_cycles == 0,
                         "reference read with clk_ref missing", "PSLVERR at once",
                         f"PSLVERR {int(result.error)} after {result.wait_cycles} wait cycles")
        while waiting is None and now_ps() < restart_at - 20 * SYS_PERIOD_PS:
            await bench.read(rng.choice(("ID", "HWCFG", "LOCK", "CMD")))
        await Timer(max(1, restart_at - now_ps() - 2 * SYS_PERIOD_PS), unit="ps")
        await RisingEdge(dut.clk_sys_i)
        await Timer(700, unit="ps")
        bench.scu.tb.ref_clock.start(start_high=True)
        await bench.edges.wait_for(last_index + 1)
        observed = (bench.edges.times[-1] - last_edge) / SYS_PERIOD_PS
        if waiting is not None:
            # a short stop only delays the access
            result = await waiting
            result.perform_edge = perform_edge
            bench.check_read(late_offset, bench.names[late_offset], result)
            bench.count("bridge_access_across_short_stop")
        bench.note(f"clk_ref back, edge gap {observed:.1f} clk_sys cycles")
        if missing:
            bench.expect(observed > miss + 6, "clk_ref stop length", f"> {miss + 6}", observed)
            model.other_causes |= REFCLK_MISS
            model.note_levels(last_index, last_index)
            bench.trip_event(last_edge, "clk_ref stopped", pins_high)
            bench.count("ref_clock_stop_missing")
        else:
            bench.expect(observed < miss - 2, "clk_ref stop length", f"< {miss - 2}", observed)
        bench.count("ref_clock_stop")
        await ClockCycles(dut.clk_ref_i, 4)
        bench.ref_stopped = False
        if across and missing:
            await bench.wait_in_step()
        await bench.check_all("after clk_ref stop")


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

WEIGHTS = {
    "apb_random": 28,
    "kick": 12,
    "burst": 18,
    "door": 4,
    "motion": 6,
    "software_trip": 3,
    "recover": 10,
    "check": 5,
    "stale": 2,
    "stage_two": 5,
    "read_sweep": 2,
    "system_reset": 3,
    "reference_reset": 3,
    "reference_clock_stop": 5,
    "readback_fault": 2,
}


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_random(dut):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    bench = RandomBench(dut, seed)
    operations = Operations(bench)
    rng = bench.rng
    dut._log.info("random test, seed %d, %d steps", seed, STEPS)
    try:
        await bench.power_on()
        await operations.read_sweep()
        reference = bench.reference_words()
        late = (reference["WDG_CLOSE"] + 2) * (reference["PRESCALE"] + 1)
        bench.stale_limit = rng.randrange(late * 14 + 30000, late * 14 + 60000)
        await bench.configure_system()
        await bench.configure_reference()
        await bench.burst(clean=True, count=32)
        await bench.preset()
        await bench.check_all("configured")
        await bench.arm()
        await bench.check_all("armed")
        await operations.read_sweep()

        names = list(WEIGHTS)
        weights = [WEIGHTS[name] for name in names]
        for step in range(1, STEPS + 1):
            bench.step = step
            name = rng.choices(names, weights)[0]
            if bench.model.phase == STAGE1 and rng.random() < 0.3:
                name = "recover"
            bench.note(f"operation {name}")
            await getattr(operations, name)()
            await bench.keep_watchdog()
        await operations.read_sweep()
        await bench.check_all("end")
    finally:
        bench.write_events()

    missing = [name for name in EVENTS if not bench.events.get(name)]
    unread = sorted(reg.name for reg in rm.SYSTEM_REGISTERS + rm.REFERENCE_REGISTERS
                    if reg.name not in bench.read_names)
    summary = ", ".join(f"{name} {bench.events[name]}" for name in sorted(bench.events))
    dut._log.info("events: %s", summary)
    assert not missing, f"event kinds never produced: {missing}"
    assert not unread, f"registers never read: {unread}"
