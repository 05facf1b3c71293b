# =============================================================================
# sample_model.py : encoder front end and motion unit reference model
# =============================================================================

from dataclasses import dataclass, replace

import numpy as np

from model.scu import atan2_model

POS_BITS = 32
SPEED_FRACTION = 16
AMP_BITS = 18
OFFSET_BITS = 24

ENC0_AMP = 1 << 0
ENC1_AMP = 1 << 1
ENC0_STALE = 1 << 2
ENC1_STALE = 1 << 3
DISAGREE = 1 << 4
OVERSPEED = 1 << 5
DOOR_ZONE = 1 << 6
OVERFLOW = 1 << 7
SAMPLE_CAUSES = ENC0_AMP | ENC1_AMP | ENC0_STALE | ENC1_STALE | DISAGREE | OVERSPEED \
    | DOOR_ZONE | OVERFLOW

# Cycles from a handshake (cycle h) to the first cycle in which the RTL presents a
# condition that the sample causes, and to the cycle in which its angle reaches the
# motion unit. The stale delay counts from the stale onset c of the datasheet.
AMP_DELAY = 6
STALE_DELAY = 5
ZONE_DELAY = 3
READY_DELAY = 2


def result_delay(width):
    return width + 8


def condition_delays(width):
    return {
        ENC0_AMP: AMP_DELAY,
        ENC1_AMP: AMP_DELAY,
        ENC0_STALE: STALE_DELAY,
        ENC1_STALE: STALE_DELAY,
        OVERFLOW: width + 10,
        DOOR_ZONE: width + 11,
        OVERSPEED: width + 13,
        DISAGREE: width + 14,
    }


CAUSE_NAMES = {
    ENC0_AMP: "ENC0_AMP",
    ENC1_AMP: "ENC1_AMP",
    ENC0_STALE: "ENC0_STALE",
    ENC1_STALE: "ENC1_STALE",
    DISAGREE: "DISAGREE",
    OVERSPEED: "OVERSPEED",
    DOOR_ZONE: "DOOR_ZONE",
    OVERFLOW: "OVERFLOW",
}


# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------

def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def wrap(value, bits):
    return sign_extend(value, bits)


def unsigned32(value):
    return value & 0xFFFFFFFF


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------

@dataclass
class EncoderConfig:
    enable: bool = False
    sin_offset: int = 0
    cos_offset: int = 0
    sin_gain: int = 0x8000
    cos_gain: int = 0x8000
    amp_min: int = 0x04000
    amp_max: int = 0x18000
    invalid_limit: int = 4
    stale_limit: int = 0xFFFFFF

    def words(self):
        """Register words in map order, SIN_OFS to STALE_LIMIT."""
        mask = (1 << OFFSET_BITS) - 1
        return [
            self.sin_offset & mask,
            self.cos_offset & mask,
            (self.cos_gain << 16) | self.sin_gain,
            self.amp_min,
            self.amp_max,
            self.invalid_limit,
            self.stale_limit,
        ]


@dataclass
class MotionConfig:
    speed_k: int = 4
    overspeed: int = 0xFFFFFFFF
    standstill: int = 0x10000
    ratio: int = 0x01000000
    xc_offset: int = 0
    xc_tol: int = 0
    xc_debounce: int = 4
    zone_half: int = 0

    def words(self):
        """Register words in map order, SPEED_K to ZONE_HALF."""
        return [
            self.speed_k,
            self.overspeed,
            self.standstill,
            self.ratio,
            unsigned32(self.xc_offset),
            self.xc_tol,
            self.xc_debounce,
            self.zone_half,
        ]


# -----------------------------------------------------------------------------
# Front end arithmetic
# -----------------------------------------------------------------------------

def trim(sample, offset, gain, width):
    """Offset and gain trim of one component, saturated to the sample width."""
    half = 1 << (width - 1)
    offset = sign_extend(offset, OFFSET_BITS)
    difference = np.asarray(sample, dtype=np.int64) - offset
    scaled = (difference * int(gain) + (1 << 14)) >> 15
    return np.clip(scaled, -half, half - 1)


def amplitude(t_sin, t_cos, width):
    t_sin = np.asarray(t_sin, dtype=np.int64)
    t_cos = np.asarray(t_cos, dtype=np.int64)
    return (t_sin * t_sin + t_cos * t_cos) >> (2 * width - AMP_BITS)


def front_end(sin, cos, config, width):
    """Trimmed components and the validity flag of each sample."""
    t_sin = trim(sin, config.sin_offset, config.sin_gain, width)
    t_cos = trim(cos, config.cos_offset, config.cos_gain, width)
    amp = amplitude(t_sin, t_cos, width)
    ok = ((t_sin != 0) | (t_cos != 0)) & (amp >= config.amp_min) & (amp <= config.amp_max)
    return t_sin, t_cos, ok


def channel_angles(channel, t_sin, t_cos, ok, width):
    """Result of an atan2 channel, cosine as x and sine as y."""
    x = np.asarray(t_cos, dtype=np.int64)
    y = np.asarray(t_sin, dtype=np.int64)
    result_ok, angle = atan2_model.channel_output(channel, x, y, np.asarray(ok, dtype=bool),
                                                  width)
    return np.asarray(result_ok, dtype=bool), np.asarray(angle, dtype=np.int64)


# -----------------------------------------------------------------------------
# Speed filter
# -----------------------------------------------------------------------------

def filter_step(state, step, k):
    return state - (state >> k) + step * (1 << SPEED_FRACTION)


def filter_speed(state, k):
    return state >> k


def settle_count(step, k):
    """Samples of a constant step until the speed reads step * 2^16 exactly."""
    state = 0
    count = 0
    while filter_speed(state, k) != step << SPEED_FRACTION:
        state = filter_step(state, step, k)
        count += 1
    return count


# -----------------------------------------------------------------------------
# Per-unit state
# -----------------------------------------------------------------------------

class EncoderState:

    def __init__(self, config):
        self.config = config
        self.invalid_run = 0
        self.last_valid = 0
        self.amp = False
        self.stale = False
        self.onset = None

    def restart(self, cycle):
        self.invalid_run = 0
        self.last_valid = cycle
        self.amp = False
        self.stale = False
        self.onset = None

    def stale_at(self, cycle):
        """Stale condition once the gap to cycle has passed the limit."""
        return self.config.enable and cycle - self.last_valid > self.config.stale_limit

    @property
    def loss(self):
        return not self.config.enable or self.amp or self.stale


class ChannelState:

    def __init__(self):
        self.last_angle = None
        self.angle = 0
        self.position = 0
        self.preset_done = False
        self.overflow = False
        self.state = 0

    def update(self, angle, width, k):
        if self.last_angle is None:
            step = 0
        else:
            step = wrap(angle - self.last_angle, width)
        self.last_angle = angle
        self.angle = angle

        total = self.position + step
        if fits(total, POS_BITS):
            self.position = total
        else:
            self.overflow = True

        self.state = filter_step(self.state, step, k)
        return step

    def speed(self, k):
        return filter_speed(self.state, k)


# -----------------------------------------------------------------------------
# Sample path
# -----------------------------------------------------------------------------

class SamplePathModel:
    """Transaction model of both front ends, both channels and the motion unit.

    Samples are given with the clk_sys edge of their handshake. Both front
    ends and both channels have equal latency, so samples accepted at one
    edge meet in the motion unit in one cycle.

    A cross-check waits in pending until no loss of reference can still come
    before its angles reach the motion unit. launches keeps the RTL cycle of
    each new sample-path condition and losses the cycle of each loss of the
    pair of references, for the crossings to the reference side.
    """

    def __init__(self, width, has_diverse=True, has_enc1=True):
        self.width = width
        self.has_diverse = has_diverse
        self.has_enc1 = has_enc1
        self.has_channel_b = has_diverse or has_enc1
        self.channel_b_kind = "rma" if has_diverse else "cordic"
        self.reset_system()

    # -------------------------------------------------------------------------
    # Reset and configuration
    # -------------------------------------------------------------------------

    def reset_system(self, cycle=0, keep_record=False):
        """System reset. Both fault records survive it and are kept on request."""
        causes = self.causes if keep_record else 0
        sysclk_fault = self.sysclk_fault if keep_record else False
        record_from = self.record_from if keep_record else None
        self.encoder_configs = [EncoderConfig(), EncoderConfig()]
        self.motion = MotionConfig()
        self.encoders = [EncoderState(self.encoder_configs[0]),
                         EncoderState(self.encoder_configs[1])]
        for encoder in self.encoders:
            encoder.restart(cycle)
        self.channels = [ChannelState(), ChannelState()]
        self.align_adjust = 0
        self.xc_diff = 0
        self.run = 0
        self.sysclk_fault = sysclk_fault
        self.zone_center = 0
        self.door_open = False
        self.causes = causes
        self.conditions = 0
        self.events = []
        self.launches = []
        self.losses = []
        self.pending = []
        self.loss_onset = [None, None]
        self.record_from = record_from
        self.largest_difference = 0
        self.cycle = cycle

    def reset_record(self, record_from=None):
        """Reference reset, which clears both fault records and nothing else here.

        record_from is the first RTL cycle that the record takes again, where
        samples accepted during the reset are given to the model after it."""
        self.causes = 0
        self.sysclk_fault = False
        self.record_from = record_from

    def configure_encoder(self, index, config, cycle=None):
        if index == 1 and not self.has_enc1:
            return
        cycle = self.cycle if cycle is None else cycle
        was_enabled = self.encoder_configs[index].enable
        self.encoder_configs[index] = replace(config)
        self.encoders[index].config = self.encoder_configs[index]
        if config.enable and not was_enabled:
            self.encoders[index].restart(cycle)
        self._evaluate(cycle)

    def configure_motion(self, config):
        self.motion = replace(config)
        if not self.has_channel_b:
            self.motion.ratio = 0
            self.motion.xc_offset = 0
            self.motion.xc_tol = 0
            self.motion.xc_debounce = 0
        self._evaluate(self.cycle)

    def clear_causes(self, mask=0xFFFF):
        """W1C of the cause record, kept where the condition is present."""
        self.causes &= ~(mask & ~self.conditions)

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------

    def preset(self, position_a=None, position_b=None):
        for index, value in ((0, position_a), (1, position_b)):
            if value is None or (index == 1 and not self.has_channel_b):
                continue
            channel = self.channels[index]
            channel.position = sign_extend(value, POS_BITS)
            channel.preset_done = True
            channel.overflow = False
        self._evaluate(self.cycle)

    def align(self):
        """ALIGN command, returns True when accepted."""
        if not (self.has_channel_b and self.referenced(0) and self.referenced(1)
                and self.standstill()):
            return False
        total = self.align_adjust + self.xc_diff
        limit = 1 << (POS_BITS - 1)
        if self.xc_diff in (limit - 1, -limit) or not fits(total, POS_BITS):
            return False
        self.align_adjust = total
        return True

    def set_sysclk_fault(self, latched):
        """A system clock cause latched in the reference record."""
        self.sysclk_fault = bool(latched)
        self._evaluate(self.cycle)

    def set_zone_center(self, value):
        """ZONE_CENTER write, returns True when accepted."""
        if self.door_open:
            return False
        self.zone_center = sign_extend(value, POS_BITS)
        self._evaluate(self.cycle)
        return True

    def set_door(self, is_open, cycle=None):
        self.door_open = bool(is_open)
        self._evaluate(self.cycle if cycle is None else cycle, door=True)

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------

    def source(self, index):
        """Encoder that feeds a channel."""
        return 1 if index == 1 and self.has_enc1 else 0

    def referenced(self, index):
        if index == 1 and not self.has_channel_b:
            return False
        channel = self.channels[index]
        return channel.preset_done and not self.encoders[self.source(index)].loss \
            and not self.sysclk_fault

    def speed(self, index):
        if index == 1 and not self.has_channel_b:
            return 0
        return self.channels[index].speed(self.motion.speed_k)

    def standstill(self):
        limit = self.motion.standstill
        still = abs(self.speed(0)) <= limit
        if self.has_channel_b:
            still = still and abs(self.speed(1)) <= limit
        return still

    def registers(self):
        """Read values of the motion status registers, every result arrived."""
        self.settle()
        values = {
            "POS_A": unsigned32(self.channels[0].position),
            "SPEED_A": unsigned32(saturate(self.speed(0), 32)),
            "ANGLE_A": unsigned32(self.channels[0].angle),
            "POS_B": 0,
            "SPEED_B": 0,
            "ANGLE_B": 0,
            "XC_DIFF": 0,
            "ALIGN_ADJ": 0,
        }
        if self.has_channel_b:
            values.update({
                "POS_B": unsigned32(self.channels[1].position),
                "SPEED_B": unsigned32(saturate(self.speed(1), 32)),
                "ANGLE_B": unsigned32(self.channels[1].angle),
                "XC_DIFF": unsigned32(self.xc_diff),
                "ALIGN_ADJ": unsigned32(self.align_adjust),
            })
        return values

    def status_bits(self):
        """REF_A, REF_B and STANDSTILL as a dict of booleans."""
        return {
            "REF_A": self.referenced(0),
            "REF_B": self.referenced(1),
            "STANDSTILL": self.standstill(),
        }

    def first_event(self, cause):
        """Cycle at which a cause condition first appeared, or None."""
        for cycle, bits in self.events:
            if bits & cause:
                return cycle
        return None

    # -------------------------------------------------------------------------
    # Sample streams
    # -------------------------------------------------------------------------

    def stream(self, streams):
        """Process accepted samples.

        streams maps an encoder index to (cycles, sin, cos), the handshake edge
        and raw components of every accepted sample, in order.
        """
        prepared = {}
        for index, (cycles, sin, cos) in streams.items():
            if index == 1 and not self.has_enc1:
                continue
            config = self.encoder_configs[index]
            t_sin, t_cos, ok = front_end(sin, cos, config, self.width)
            prepared[index] = (np.asarray(cycles, dtype=np.int64), t_sin, t_cos, ok)

        # channel results, vectorized per channel
        results = {}
        sources = [(0, "cordic")]
        if self.has_channel_b:
            sources.append((1, self.channel_b_kind))
        for channel_index, kind in sources:
            encoder_index = self.source(channel_index)
            if encoder_index not in prepared:
                continue
            cycles, t_sin, t_cos, ok = prepared[encoder_index]
            result_ok, angle = channel_angles(kind, t_sin, t_cos, ok, self.width)
            results[channel_index] = (cycles, result_ok, angle)

        # merge by handshake edge
        timeline = {}
        for index, (cycles, _t_sin, _t_cos, ok) in prepared.items():
            for position, cycle in enumerate(cycles.tolist()):
                timeline.setdefault(cycle, {}).setdefault("enc", []).append(
                    (index, bool(ok[position])))
        for index, (cycles, result_ok, angle) in results.items():
            for position, cycle in enumerate(cycles.tolist()):
                timeline.setdefault(cycle, {}).setdefault("ch", []).append(
                    (index, bool(result_ok[position]), int(angle[position])))

        for cycle in sorted(timeline):
            self._cycle(cycle, timeline[cycle])

    def advance(self, cycle):
        """Move time forward with no samples, for stale checks."""
        self._evaluate(cycle)

    def settle(self):
        """Apply every pending cross-check, as at a quiescent point."""
        while self.pending:
            self._apply_check(*self.pending.pop(0))

    def _cycle(self, cycle, work):
        self._evaluate(cycle - 1)

        # front end counts
        for index, ok in work.get("enc", []):
            encoder = self.encoders[index]
            if not encoder.config.enable:
                continue
            if ok:
                encoder.invalid_run = 0
                encoder.last_valid = cycle
            else:
                encoder.invalid_run += 1
            amp = encoder.invalid_run > encoder.config.invalid_limit
            if amp and not encoder.amp:
                encoder.onset = cycle + AMP_DELAY
            encoder.amp = amp
        self._update_references(cycle)

        # unwrap, position and speed
        delivered = False
        for index, ok, angle in work.get("ch", []):
            if not ok or not self.encoders[self.source(index)].config.enable:
                continue
            self.channels[index].update(angle, self.width, self.motion.speed_k)
            delivered = True

        # cross-check, applied once no loss can overtake its angles
        if delivered and self.has_channel_b and self.referenced(0) and self.referenced(1):
            self.pending.append((cycle, self._difference()))

        self._evaluate(cycle, handshake=cycle)

    def _apply_check(self, handshake, diff):
        self.xc_diff = saturate(diff, POS_BITS)
        self.largest_difference = max(self.largest_difference, abs(diff))
        if abs(diff) <= 1 + self.motion.xc_tol:
            self.run = 0
            return
        self.run += 1
        if self.run > self.motion.xc_debounce and not self.conditions & DISAGREE:
            launch = handshake + condition_delays(self.width)[DISAGREE]
            self.events.append((handshake, DISAGREE))
            self.launches.append((launch, DISAGREE))
            self.conditions |= DISAGREE
            if self.record_from is None or launch >= self.record_from:
                self.causes |= DISAGREE

    def _lose_checks(self, onset):
        """A loss of reference first present in RTL cycle onset stops the later angles."""
        delay = result_delay(self.width)
        while self.pending and self.pending[0][0] + delay < onset:
            self._apply_check(*self.pending.pop(0))
        self.pending = []
        self.run = 0

    def _difference(self):
        position_a = self.channels[0].position
        position_b = self.channels[1].position
        scaled_b = (position_b * self.motion.ratio + (1 << 23)) >> 24
        offset = sign_extend(self.motion.xc_offset, POS_BITS)
        return position_a - scaled_b - offset - self.align_adjust

    def _update_references(self, cycle):
        both = self.channels[0].preset_done and \
            (self.channels[1].preset_done or not self.has_channel_b)
        onsets = []
        for index in (0, 1):
            encoder = self.encoders[self.source(index)]
            lost = encoder.loss or self.sysclk_fault
            if self.channels[index].preset_done and lost:
                self.channels[index].preset_done = False
                onset = encoder.onset if (encoder.amp or encoder.stale) and encoder.onset \
                    else cycle
                self.loss_onset[index] = onset
                onsets.append(onset)
        if onsets:
            onset = min(onsets)
            if both:
                self.losses.append(onset)
            self._lose_checks(onset)

    def _evaluate(self, cycle, handshake=None, door=False):
        """Update the conditions at a cycle and latch new causes."""
        self.cycle = max(self.cycle, cycle)
        for encoder in self.encoders:
            stale = encoder.stale_at(cycle)
            if stale and not encoder.stale:
                encoder.onset = encoder.last_valid + encoder.config.stale_limit + 1 + STALE_DELAY
            encoder.stale = stale
        self._update_references(cycle)

        # pending checks that no later loss can reach
        delay = result_delay(self.width)
        while self.pending and self.pending[0][0] + delay < cycle:
            self._apply_check(*self.pending.pop(0))

        conditions = 0
        encoder_count = 2 if self.has_enc1 else 1
        for index in range(encoder_count):
            encoder = self.encoders[index]
            if not encoder.config.enable:
                continue
            if encoder.amp:
                conditions |= ENC0_AMP << index
            if encoder.stale:
                conditions |= ENC0_STALE << index

        if self.has_channel_b and self.referenced(0) and self.referenced(1) \
                and self.run > self.motion.xc_debounce:
            conditions |= DISAGREE
        if not (self.referenced(0) and self.referenced(1)):
            self.run = 0
        if abs(self.speed(0)) > self.motion.overspeed:
            conditions |= OVERSPEED
        if self.door_open:
            outside = abs(self.channels[0].position - self.zone_center) > self.motion.zone_half
            if not self.referenced(0) or outside:
                conditions |= DOOR_ZONE
        if self.channels[0].overflow or (self.has_channel_b and self.channels[1].overflow):
            conditions |= OVERFLOW

        rising = conditions & ~self.conditions
        if rising:
            self._note_rising(cycle, rising, handshake, door)
        self.conditions = conditions
        self.causes |= self._recordable(conditions, cycle, handshake)

    def _recordable(self, conditions, cycle, handshake):
        """Conditions the record takes, without those it saw only while in reset."""
        if self.record_from is None:
            return conditions
        delays = condition_delays(self.width)
        kept = 0
        for bit in CAUSE_NAMES:
            if not conditions & bit:
                continue
            if handshake is not None:
                present = handshake + delays[bit]
            elif bit in (ENC0_STALE, ENC1_STALE):
                present = cycle + STALE_DELAY
            else:
                present = cycle
            if present >= self.record_from:
                kept |= bit
        return kept

    def _note_rising(self, cycle, rising, handshake, door):
        """Event cycles in handshake time and condition cycles in RTL time."""
        delays = condition_delays(self.width)
        stale_bits = rising & (ENC0_STALE | ENC1_STALE)
        other = rising & ~stale_bits
        for index in (0, 1):
            bit = ENC0_STALE << index
            if stale_bits & bit:
                onset = self.encoders[index].onset
                self.events.append((onset - STALE_DELAY, bit))
                self.launches.append((onset, bit))
        if not other:
            return
        self.events.append((cycle, other))
        for bit in CAUSE_NAMES:
            if not other & bit:
                continue
            if bit in (ENC0_AMP, ENC1_AMP):
                launch = self.encoders[0 if bit == ENC0_AMP else 1].onset
            elif bit == DOOR_ZONE and door:
                launch = cycle + ZONE_DELAY
            elif bit == DOOR_ZONE and not self.referenced(0) \
                    and self.loss_onset[0] is not None:
                launch = self.loss_onset[0] + ZONE_DELAY
            elif handshake is not None:
                launch = handshake + delays[bit]
            else:
                launch = cycle
            self.launches.append((launch, bit))
