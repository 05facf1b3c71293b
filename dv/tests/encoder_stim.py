# =============================================================================
# encoder_stim.py : sin/cos encoder sample streams
# =============================================================================

import numpy as np

from model.scu import atan2_model

DEFAULT_RADIUS = 0.75
EXACT_SEARCH = ((0, 1), (1, 0), (0, -1), (-1, 0), (1, 1), (-1, -1), (1, -1), (-1, 1),
                (0, 2), (2, 0), (0, -2), (-2, 0))


# -----------------------------------------------------------------------------
# Speed profiles, in angle ulp per sample
# -----------------------------------------------------------------------------

def constant(count, speed):
    return np.full(count, float(speed))


def trapezoid(count, peak, ramp):
    """Accelerate to peak over ramp samples, cruise, then stop."""
    ramp = max(1, min(ramp, count // 2))
    profile = np.full(count, float(peak))
    rising = np.linspace(0.0, peak, ramp, endpoint=False)
    profile[:ramp] = rising
    profile[count - ramp:] = rising[::-1]
    return profile


def reversal(count, peak, ramp):
    """Run forward, then back through zero speed to the same speed reversed."""
    half = count // 2
    return np.concatenate([trapezoid(half, peak, ramp), trapezoid(count - half, -peak, ramp)])


def track(speeds, start=0.0):
    """Angle in ulp before each sample, starting at start."""
    speeds = np.asarray(speeds, dtype=np.float64)
    return start + np.concatenate([[0.0], np.cumsum(speeds[:-1])])


# -----------------------------------------------------------------------------
# Sample pairs
# -----------------------------------------------------------------------------

def vectors(angles, width, radius=DEFAULT_RADIUS, sin_offset=0, cos_offset=0, noise=0.0,
            rng=None):
    """Raw sine and cosine of angles given in ulp, saturated to the width.

    radius is a fraction of full scale and noise the standard deviation of
    each component in LSB.
    """
    half = 1 << (width - 1)
    phase = np.asarray(angles, dtype=np.float64) * (np.pi / half)
    amplitude = radius * half
    sin = amplitude * np.sin(phase) + sin_offset
    cos = amplitude * np.cos(phase) + cos_offset
    if noise:
        rng = rng or np.random.default_rng(0)
        sin = sin + rng.normal(0.0, noise, sin.shape)
        cos = cos + rng.normal(0.0, noise, cos.shape)
    sin = np.clip(np.rint(sin), -half, half - 1).astype(np.int64)
    cos = np.clip(np.rint(cos), -half, half - 1).astype(np.int64)
    return sin, cos


def rotation(width, speeds, start=0.0, **options):
    """Samples of a rotating vector with the given speed profile."""
    return vectors(track(speeds, start), width, **options)


def stepped(width, start, step, every, count):
    """Angle moving by step ulp every few samples, held in between, exact."""
    index = np.arange(count)
    return exact_vectors(width, start + step * ((index + 1) // every))


def constant_steps(width, start, step, count):
    """Exact angles start, start + step, ... as samples."""
    return exact_vectors(width, start + step * np.arange(count))


def exact_vectors(width, angles, radius=0.98, channel="cordic"):
    """Samples whose channel angle equals each integer target exactly.

    The rounded vector is nudged by a few LSB where the channel model lands
    one ulp off, so a speed profile made of whole steps stays exact.
    """
    targets = atan2_model.wrap_angle(np.asarray(angles, dtype=np.int64), width)
    unique, inverse = np.unique(targets, return_inverse=True)
    base_sin, base_cos = vectors(unique, width, radius=radius)
    sin = base_sin.copy()
    cos = base_cos.copy()
    found = np.zeros(len(unique), dtype=bool)
    half = 1 << (width - 1)

    for dx, dy in ((0, 0),) + EXACT_SEARCH:
        trial_sin = np.clip(base_sin + dy, -half, half - 1)
        trial_cos = np.clip(base_cos + dx, -half, half - 1)
        _ok, angle = atan2_model.channel_output(channel, trial_cos, trial_sin,
                                                np.ones(len(unique), dtype=bool), width)
        hit = (angle == unique) & ~found
        sin = np.where(hit, trial_sin, sin)
        cos = np.where(hit, trial_cos, cos)
        found |= hit
        if found.all():
            break
    if not found.all():
        raise ValueError(f"no exact sample for {np.count_nonzero(~found)} angles")
    return sin[inverse], cos[inverse]


def bounded_steps(width, x, y, channels=("cordic", "rma"), margin=2):
    """Indices of the pairs kept when every pair is dropped whose step from the
    last kept valid pair comes within margin ulp of half a turn on any channel,
    where the unwrap direction is ambiguous."""
    limit = (1 << (width - 1)) - margin
    ok = np.ones(len(x), dtype=bool)
    angles = [atan2_model.channel_output(channel, x, y, ok, width)[1] for channel in channels]
    valid = (x != 0) | (y != 0)
    keep = []
    last = None
    for index in range(len(x)):
        if valid[index] and last is not None:
            steps = [atan2_model.wrap_angle(angle[index] - angle[last], width)
                     for angle in angles]
            if any(abs(int(step)) > limit for step in steps):
                continue
        keep.append(index)
        if valid[index]:
            last = index
    return np.array(keep, dtype=np.int64)


# -----------------------------------------------------------------------------
# Valid gaps
# -----------------------------------------------------------------------------

def random_gaps(count, probability, longest, seed):
    """Idle cycles before each sample, zero with 1 - probability."""
    rng = np.random.default_rng(seed)
    idle = rng.integers(1, longest + 1, size=count)
    return np.where(rng.random(count) < probability, idle, 0).astype(np.int64)

