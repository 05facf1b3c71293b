# =============================================================================
# cycle_model.py : cycle model of the tks_foc PWM, dead time and protection
# =============================================================================

"""Cycle numbers are counted from the first cycle after reset (cycle 0, a
valley). A write is given with the cycle of its access phase and is seen from
the next cycle. A sample set is given with the cycle in which adc_valid_i is
high. The compare values of an update come from the DUTY registers while the
effective mode is DUTY, and from CycleModel.values otherwise.
"""

from dataclasses import dataclass, field

import numpy as np

OFF = 0
HIGH = 1
LOW = 2

STOPPED = 0
RUNNING = 1
TRIPPED = 2

MODE_DUTY = 2

SAFE_OFF = 0
SAFE_ASC_LOW = 1
SAFE_ASC_HIGH = 2

HARDWARE = 0
OVERCURRENT = 1
PHASE_SUM = 2
VDC_HIGH = 3
VDC_LOW = 4
SAMPLE_TIMEOUT = 5
POSITION = 6
SOFTWARE = 7
SENSE_CAUSES = (OVERCURRENT, PHASE_SUM, VDC_HIGH, VDC_LOW, SAMPLE_TIMEOUT, POSITION)

COMPARE_NAMES = ("CMP_A", "CMP_B", "CMP_C")

CLEAR_KEY = 0x5AFE_C1EA
SOFTWARE_TRIP_KEY = 0xA5A5_0FF0
LATENCY_MAX = 128

RESET_VALUES = {
    "CTRL": 0, "LOCK": 0, "PERIOD": 16650, "DEADTIME": 100, "MIN_PULSE": 200,
    "TRIG_DELAY": 0, "SAMPLE_TIMEOUT": 1000, "TRIP_FILTER": 4,
    "OFFSET_A": 0, "OFFSET_B": 0, "OFFSET_C": 0, "OC_LIMIT": 0xFFFF, "SUM_LIMIT": 0xFFFF,
    "VDC_MIN": 0, "VDC_MAX": 0xFFFF, "DUTY_A": 0, "DUTY_B": 0, "DUTY_C": 0,
}

LOCKED = {"PERIOD", "DEADTIME", "MIN_PULSE", "SAMPLE_TIMEOUT", "TRIP_FILTER", "OC_LIMIT",
          "SUM_LIMIT", "VDC_MIN", "VDC_MAX"}
STOPPED_ONLY = {"DEADTIME", "MIN_PULSE", "SAMPLE_TIMEOUT", "TRIP_FILTER", "OC_LIMIT",
                "SUM_LIMIT", "VDC_MIN", "VDC_MAX"}


def ctrl_fields(value):
    return {"ENABLE": value & 1, "MODE": (value >> 1) & 3, "DOUBLE": (value >> 3) & 1,
            "THREE_PHASE": (value >> 4) & 1, "DECOUPLE": (value >> 5) & 1,
            "SAFE_STATE": (value >> 6) & 3}


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


# -----------------------------------------------------------------------------
# Compare values
# -----------------------------------------------------------------------------

def min_pulse(value, period, minimum):
    """Minimum-pulse rule of the update, on a value already clamped to 0 .. period."""
    if 0 < value < minimum:
        value = 0 if 2 * value < minimum else minimum
    if 0 < period - value < minimum:
        value = period if 2 * (period - value) < minimum else period - minimum
    return value


def duty_values(duty, period, minimum):
    return tuple(min_pulse(min(max(value, 0), period), period, minimum) for value in duty)


def reference(count, up, compare):
    return HIGH if (up and count < compare) or (not up and count <= compare) else LOW


# -----------------------------------------------------------------------------
# Dead band
# -----------------------------------------------------------------------------

class DeadBand:
    """Gate flops of one leg. step(q) takes the request seen in cycle t with the
    gates of cycle t and returns the gates of cycle t + 1."""

    def __init__(self, deadtime):
        self.deadtime = deadtime
        self.high = 0
        self.low = 0
        self.last = OFF
        self.same = 1 << 30
        self.off = 1 << 30

    def step(self, request):
        if request == self.last:
            self.same += 1
        else:
            self.same = 1
            self.last = request
        both_off = not self.high and not self.low
        self.off = self.off + 1 if both_off else 0
        settled = self.same >= self.deadtime + 1 and self.off >= self.deadtime
        if request == HIGH:
            high = 0 if self.low else int(self.high or settled)
            low = 0
        elif request == LOW:
            low = 0 if self.high else int(self.low or settled)
            high = 0
        else:
            high = low = 0
        self.high, self.low = high, low
        return high, low


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------

@dataclass
class Sample:
    ia: int = 0
    ib: int = 0
    ic: int = 0
    vdc: int = 0
    pos_valid: int = 1


@dataclass
class Update:
    arrival: int
    complete: int
    values: tuple = None
    period: int = None
    double: int = None
    delay: int = None
    abandoned: bool = False
    loaded: int = None


@dataclass
class Result:
    """Per-cycle predictions, indexed by cycle."""

    high: np.ndarray
    low: np.ndarray
    trig: np.ndarray
    state: np.ndarray
    count: np.ndarray
    request: np.ndarray
    trip: list
    updates: list
    loads: list = field(default_factory=list)
    events: list = field(default_factory=list)
    causes: list = field(default_factory=list)
    write_errors: dict = field(default_factory=dict)
    update_points: list = field(default_factory=list)

    def register(self, name, cycle):
        """Value that a read of a compare or carrier register returns in a
        cycle, or None where the model does not know the compare values."""
        if name == "CMP_PERIOD":
            period, double = self.carrier[cycle]
            return period | (double << 16)
        if name == "CMP_TRIG_DELAY":
            return self.delay[cycle]
        if name in COMPARE_NAMES:
            active = self.active[cycle]
            if active is None:
                return 0
            if active.values is None:
                return None
            return active.values[COMPARE_NAMES.index(name)]
        return None


# -----------------------------------------------------------------------------
# Cycle model
# -----------------------------------------------------------------------------

class CycleModel:
    """Carrier, update points, compare sets, references, dead band, run states,
    sample path timing, trips and adc_trig_o, cycle by cycle.

    Inputs, each by cycle:

    write(cycle, name, value)     APB write with its access phase in cycle
    sample(cycle, Sample)         sample set with adc_valid_i high in cycle
    trip_input(fall, rise)        trip_ni low from within cycle fall to within cycle rise
    values[arrival]               compare values of an update outside DUTY mode

    run(cycles) returns a Result.
    """

    def __init__(self, adc_w=12, latency=LATENCY_MAX, registers=None):
        self.adc_w = adc_w
        self.latency = latency
        self.reset_values = dict(RESET_VALUES)
        self.reset_values.update(registers or {})
        self.writes = {}
        self.samples = {}
        self.trip_low_edges = set()
        self.trip_falls = {}
        self.trip_rises = {}
        self.values = {}

    def write(self, cycle, name, value):
        self.writes.setdefault(cycle, []).append((name, value))

    def sample(self, cycle, sample):
        self.samples[cycle] = sample

    def trip_input(self, fall, rise, seen_in_fall=True):
        """trip_ni low from within cycle fall to within cycle rise, so it is low
        at the rising edges that start cycles fall + 1 to rise. seen_in_fall
        tells whether it fell before the middle of cycle fall, where the
        per-cycle traces sample."""
        self.trip_low_edges.update(range(fall + 1, rise + 1))
        self.trip_falls[fall] = self.trip_falls.get(fall, False) or seen_in_fall
        self.trip_rises[fall] = max(rise, self.trip_rises.get(fall, rise))

    # -------------------------------------------------------------------------

    def _write_error(self, name, value, regs, state, causes_now, trip_n):
        """PSLVERR of a write as the register access rules give it."""
        locked = regs["LOCK"] & 1
        if name == "CTRL":
            old = ctrl_fields(regs["CTRL"])
            new = ctrl_fields(value)
            if new["MODE"] == 3 or new["SAFE_STATE"] == 3:
                return True
            if new["ENABLE"] and state == TRIPPED:
                return True
            if new["SAFE_STATE"] != old["SAFE_STATE"] and (locked or state != STOPPED):
                return True
            if new["THREE_PHASE"] != old["THREE_PHASE"] and state != STOPPED:
                return True
            return False
        if name == "TRIP_CLEAR":
            if value == CLEAR_KEY:
                return bool(causes_now) or not trip_n
            return value != SOFTWARE_TRIP_KEY
        if name in LOCKED and locked:
            return True
        if name in STOPPED_ONLY and state != STOPPED:
            return True
        if name == "PERIOD":
            return not (256 <= value <= 65535 and value >= 2 * regs["MIN_PULSE"]
                        and value > regs["TRIG_DELAY"])
        if name == "DEADTIME":
            return not 1 <= value <= 4095
        if name == "MIN_PULSE":
            return not 0 <= value <= min(4095, regs["PERIOD"] // 2)
        if name == "TRIG_DELAY":
            return not value < regs["PERIOD"]
        if name == "SAMPLE_TIMEOUT":
            return not 1 <= value <= 65535
        if name == "TRIP_FILTER":
            return not 1 <= value <= 4095
        return False

    def _checks(self, sample, regs):
        """Sense causes of one sample set."""
        width = self.adc_w
        trims = [saturate(signed(raw, width) - signed(regs[name], 16), width + 1)
                 for raw, name in ((sample.ia, "OFFSET_A"), (sample.ib, "OFFSET_B"),
                                   (sample.ic, "OFFSET_C"))]
        three = ctrl_fields(regs["CTRL"])["THREE_PHASE"]
        if not three:
            trims[2] = -trims[0] - trims[1]
        causes = set()
        limit = regs["OC_LIMIT"]
        if any(value > limit or value < -limit for value in trims):
            causes.add(OVERCURRENT)
        if three and abs(sum(trims)) > regs["SUM_LIMIT"]:
            causes.add(PHASE_SUM)
        vdc = sample.vdc & ((1 << width) - 1)
        if vdc > regs["VDC_MAX"]:
            causes.add(VDC_HIGH)
        if vdc < regs["VDC_MIN"]:
            causes.add(VDC_LOW)
        if not sample.pos_valid:
            causes.add(POSITION)
        return causes

    # -------------------------------------------------------------------------

    def run(self, cycles):
        regs = dict(self.reset_values)
        ctrl_reset = ctrl_fields(regs["CTRL"])

        flop_high = np.zeros(cycles, dtype=np.int64)
        flop_low = np.zeros(cycles, dtype=np.int64)
        high = np.zeros(cycles, dtype=np.int64)
        low = np.zeros(cycles, dtype=np.int64)
        trig = np.zeros(cycles, dtype=np.int64)
        states = np.zeros(cycles, dtype=np.int64)
        counts = np.zeros(cycles, dtype=np.int64)
        requests = np.zeros((cycles, 3), dtype=np.int64)
        trip_log = []
        result = Result(high, low, trig, states, counts, requests, trip_log, [])
        result.flop_high = flop_high
        result.flop_low = flop_low
        result.trip_n = np.ones(cycles, dtype=np.int64)
        result.slack = np.zeros(cycles + 4, dtype=np.int64)
        result.active = []
        result.carrier = []
        result.delay = []

        state = STOPPED
        mode = ctrl_reset["MODE"]
        carrier_period = regs["PERIOD"]
        carrier_double = ctrl_reset["DOUBLE"]
        carrier_delay = regs["TRIG_DELAY"]
        phase = 0
        trip = 0
        first = 0
        legs = [DeadBand(regs["DEADTIME"]) for _ in range(3)]
        gates = [(0, 0)] * 3
        request_seen = [OFF] * 3
        registered = [OFF] * 3
        active = None
        pending = None
        updates = []
        in_flight = None
        conversion = None
        trig_due = {}
        sync = [1, 1]
        filter_count = 0
        cut = False
        cut_rise = 0
        cause_schedule = {}
        immediate_timeout = set()

        for t in range(cycles):
            # Outputs of cycle t
            count = phase if phase < carrier_period else 2 * carrier_period - phase
            up = phase < carrier_period
            states[t] = state
            counts[t] = count
            for leg in range(3):
                high[t] |= gates[leg][0] << leg
                low[t] |= gates[leg][1] << leg
                requests[t, leg] = request_seen[leg]
            if t in trig_due and states[t - 1] == RUNNING:
                trig[t] = 1
            flop_high[t] = high[t]
            flop_low[t] = low[t]
            falls_here = t in self.trip_falls
            if cut or (falls_here and self.trip_falls[t]):
                high[t] = 0
                low[t] = 0
            if falls_here:
                cut = True
                cut_rise = self.trip_rises[t]
            trip_log.append((trip, first))
            result.trip_n[t] = sync[1]
            result.active.append(active)
            result.carrier.append((carrier_period, carrier_double))
            result.delay.append(carrier_delay)

            # Trip input synchronizer and filter
            trip_n = sync[1]
            hardware = False
            if not trip_n:
                filter_count += 1
                hardware = filter_count >= regs["TRIP_FILTER"]
            else:
                filter_count = 0

            # Causes asserted in cycle t
            causes = set(cause_schedule.pop(t, set()))
            if hardware:
                causes.add(HARDWARE)
            if state == RUNNING:
                if t in immediate_timeout:
                    causes.add(SAMPLE_TIMEOUT)
                if conversion is not None and t == conversion + regs["SAMPLE_TIMEOUT"] + 1:
                    causes.add(SAMPLE_TIMEOUT)
            immediate_timeout.discard(t)

            # Register writes completing in cycle t
            clear = False
            writes = self.writes.get(t, [])
            for name, value in writes:
                if name == "TRIP_CLEAR" and value == SOFTWARE_TRIP_KEY:
                    causes.add(SOFTWARE)
            if state != RUNNING:
                causes -= set(SENSE_CAUSES)
            if causes:
                result.causes.append((t, sorted(causes)))
            new_regs = dict(regs)
            for name, value in writes:
                error = self._write_error(name, value, regs, state, causes, trip_n)
                result.write_errors[(t, name)] = error
                if error:
                    continue
                if name == "TRIP_CLEAR":
                    clear = value == CLEAR_KEY
                elif name == "LOCK":
                    new_regs["LOCK"] |= value & 1
                else:
                    new_regs[name] = value

            # Copy of the registers in cycle a + 2 and completion
            if in_flight is not None and t == in_flight.arrival + 2:
                period = regs["PERIOD"]
                double = ctrl_fields(regs["CTRL"])["DOUBLE"]
                in_flight.period = period
                in_flight.double = double
                in_flight.delay = regs["TRIG_DELAY"]
                if mode == MODE_DUTY:
                    in_flight.values = duty_values(
                        (regs["DUTY_A"], regs["DUTY_B"], regs["DUTY_C"]), period, regs["MIN_PULSE"])
                else:
                    in_flight.values = self.values.get(in_flight.arrival)
            if in_flight is not None and t == in_flight.complete:
                pending = in_flight
                in_flight = None

            # Sample set arriving in cycle t
            sample = self.samples.get(t)
            if sample is not None:
                if state != RUNNING:
                    result.events.append((t, "STRAY"))
                else:
                    for cause in self._checks(sample, regs):
                        cause_schedule.setdefault(t + 1, set()).add(cause)
                    if conversion is None:
                        result.events.append((t, "STRAY"))
                    elif in_flight is not None:
                        result.events.append((t, "OVERRUN"))
                        conversion = None
                    else:
                        conversion = None
                        in_flight = Update(t, t + self.latency)
                        updates.append(in_flight)

            # A trigger starts a conversion, and one while another is pending
            # times out at once without restarting the older count. A trigger
            # that shows in the first cycle after RUNNING starts nothing,
            # because leaving RUNNING abandons the sample path.
            if trig[t] and state == RUNNING:
                if conversion is not None:
                    immediate_timeout.add(t + 1)
                else:
                    conversion = t

            # References of cycle t, seen by the dead band in cycle t + 1
            if state == RUNNING and active is not None:
                registered = [reference(count, up, compare) for compare in active.values]
            else:
                registered = [OFF] * 3

            # Gates of cycle t + 1
            next_gates = [legs[leg].step(request_seen[leg]) for leg in range(3)]

            # Run state and trip latch of cycle t + 1
            next_state = state
            next_trip = trip
            if causes:
                if not trip:
                    first = min(causes)
                next_trip = trip | sum(1 << cause for cause in causes)
                next_state = TRIPPED
                new_regs["CTRL"] = new_regs["CTRL"] & ~1
            elif clear:
                next_trip = 0
                if state == TRIPPED:
                    next_state = STOPPED

            # Carrier and update point of cycle t + 1. regs holds the writes
            # completed by cycle t - 1, so a write in cycle u - 1 or u misses u.
            next_phase = phase + 1
            valley = next_phase == 2 * carrier_period
            peak = next_phase == carrier_period
            if valley:
                next_phase = 0
            point = valley or (peak and carrier_double)
            next_period, next_double = carrier_period, carrier_double
            next_delay = carrier_delay
            loaded = None
            if point:
                result.update_points.append(t + 1)
                if state == RUNNING and next_state == RUNNING:
                    if in_flight is not None and in_flight.arrival < t:
                        result.events.append((t + 1, "LATE"))
                    if pending is not None and pending.complete <= t:
                        fits = (pending.period == carrier_period
                                and pending.double == carrier_double)
                        if valley or fits:
                            loaded = pending
                            pending = None
                    # A point that stops the block on a clear ENABLE still loads
                    # the set, and its compare values are dropped with the active set
                    if loaded is not None:
                        active = loaded
                        loaded.loaded = t + 1
                        result.loads.append((t + 1, loaded))
                        next_delay = loaded.delay
                        if valley:
                            next_period, next_double = loaded.period, loaded.double
                    if not ctrl_fields(regs["CTRL"])["ENABLE"]:
                        next_state = STOPPED
                elif valley and state != RUNNING:
                    next_period = regs["PERIOD"]
                    next_double = ctrl_fields(regs["CTRL"])["DOUBLE"]
                    next_delay = regs["TRIG_DELAY"]
                    if (next_state == STOPPED and state == STOPPED
                            and ctrl_fields(regs["CTRL"])["ENABLE"]):
                        next_state = RUNNING
                mode = ctrl_fields(regs["CTRL"])["MODE"]
                trig_due[t + 1 + next_delay + 1] = t + 1

            # Leaving RUNNING abandons the sample path and the sets
            if state == RUNNING and next_state != RUNNING:
                if in_flight is not None:
                    in_flight.abandoned = True
                in_flight = None
                pending = None
                active = None
                conversion = None
                immediate_timeout = set()

            # Safe-state request from the trip latch of cycle t + 1
            if next_state == TRIPPED:
                if next_trip & 1:
                    safe = SAFE_OFF
                else:
                    safe = ctrl_fields(new_regs["CTRL"])["SAFE_STATE"]
                request_seen = [{SAFE_OFF: OFF, SAFE_ASC_LOW: LOW,
                                 SAFE_ASC_HIGH: HIGH}[safe]] * 3
            else:
                request_seen = list(registered)

            # Hardware cut of cycle t + 1
            edge_low = (t + 1) in self.trip_low_edges
            if edge_low:
                cut = True
            elif cut and trip_n and (not (trip & 1) or not any(h or l for h, l in gates)):
                # The rule says when the cut may lift at the earliest. A cut
                # held until the synchronizer has seen trip_ni high again,
                # the edge that starts cycle rise + 3, also meets it, so the
                # pins may still be cut up to that cycle.
                cut = False
                result.slack[t + 1:cut_rise + 3] = 1
            sync = [0 if edge_low else 1, sync[0]]

            gates = next_gates
            regs = new_regs
            for leg in legs:
                leg.deadtime = regs["DEADTIME"]
            state = next_state
            trip = next_trip
            phase = next_phase
            carrier_period, carrier_double = next_period, next_double
            carrier_delay = next_delay
            trig_due.pop(t, None)

        result.updates = updates
        return result
