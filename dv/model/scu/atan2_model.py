# =============================================================================
# atan2_model.py : bit-exact models of the two atan2 channels
# =============================================================================

import math

import numpy as np

WIDTHS = (10, 16, 18, 24)
RANDOM_SEED = 0x7A2
RANDOM_COUNT = 20000


# -----------------------------------------------------------------------------
# Angle format and reference
# -----------------------------------------------------------------------------

def wrap_angle(value, width):
    """Wrap integers into the signed range of a width-bit binary angle."""
    half = 1 << (width - 1)
    return ((np.asarray(value, dtype=np.int64) + half) & ((1 << width) - 1)) - half


def reference_angle(x, y):
    """atan2(y, x) / pi in double precision, the independent reference."""
    return np.arctan2(np.asarray(y, dtype=np.float64), np.asarray(x, dtype=np.float64)) / np.pi


def error_ulp(x, y, angle, width):
    """Signed circular distance of an angle from the reference, in ulp."""
    scale = float(1 << (width - 1))
    error = np.asarray(angle, dtype=np.float64) - reference_angle(x, y) * scale
    return np.mod(error + scale, 2.0 * scale) - scale


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

def exhaustive_pairs(width):
    """Every (x, y) pair of the width, x major."""
    half = 1 << (width - 1)
    values = np.arange(-half, half, dtype=np.int64)
    x, y = np.meshgrid(values, values, indexing="ij")
    return x.ravel(), y.ravel()


def random_pairs(width, count=RANDOM_COUNT, seed=RANDOM_SEED):
    """Uniform random pairs over the full signed range, on a fixed seed."""
    half = 1 << (width - 1)
    rng = np.random.default_rng([seed, width])
    pairs = rng.integers(-half, half, size=(count, 2), dtype=np.int64)
    return pairs[:, 0].copy(), pairs[:, 1].copy()


def corner_pairs(width):
    """Directed corners of both channels, each pair once."""
    half = 1 << (width - 1)
    top = half - 1
    pairs = [(0, 0)]

    # most negative x
    for y in (-half, -half + 1, -2, -1, 0, 1, 2, top - 1, top, half >> 1, -(half >> 1)):
        pairs.append((-half, y))
        pairs.append((y, -half))

    # full scale
    extremes = (-half, -half + 1, -1, 0, 1, top - 1, top)
    pairs += [(x, y) for x in extremes for y in extremes]

    # powers of two on the diagonals
    for j in range(width - 1):
        magnitude = 1 << j
        pairs += [(sx * magnitude, sy * magnitude) for sx in (1, -1) for sy in (1, -1)]
    pairs.append((-half, -half))

    # diagonals and their neighbours
    magnitudes = sorted({1, 2, 3, 5, 7, 100, top // 3, (2 * top) // 3, top - 1, top})
    for magnitude in magnitudes:
        for sx in (1, -1):
            for sy in (1, -1):
                pairs.append((sx * magnitude, sy * magnitude))
                pairs.append((sx * magnitude, sy * max(magnitude - 1, 0)))
                pairs.append((sx * max(magnitude - 1, 0), sy * magnitude))

    # diagonals at random magnitudes
    rng = np.random.default_rng([RANDOM_SEED, width, 1])
    for magnitude in rng.integers(1, half, size=16):
        magnitude = int(magnitude)
        pairs += [(sx * magnitude, sy * magnitude) for sx in (1, -1) for sy in (1, -1)]

    # both axes
    for magnitude in magnitudes:
        pairs += [(magnitude, 0), (-magnitude, 0), (0, magnitude), (0, -magnitude)]
    pairs += [(-half, 0), (0, -half)]

    # near the axes
    for magnitude in (top, half >> 1, 3):
        for offset in (1, -1, 2, -2):
            pairs += [(magnitude, offset), (-magnitude, offset), (offset, magnitude),
                      (offset, -magnitude)]

    # small vectors
    pairs += [(x, y) for x in range(-4, 5) for y in range(-4, 5)]

    unique = list(dict.fromkeys(pairs))
    x = np.array([pair[0] for pair in unique], dtype=np.int64)
    y = np.array([pair[1] for pair in unique], dtype=np.int64)
    return x, y


# -----------------------------------------------------------------------------
# Common steps
# -----------------------------------------------------------------------------

def signed_width(values):
    """Fewest two's complement bits that hold every value."""
    low = int(np.min(values))
    high = int(np.max(values))
    bits = 1
    while not (-(1 << (bits - 1)) <= low and high < (1 << (bits - 1))):
        bits += 1
    return bits


def bit_length(value):
    """Bit length of non-negative integers below 2^53."""
    return np.frexp(np.asarray(value, dtype=np.float64))[1].astype(np.int64)


def leading_signs(value, width):
    """Bits below the sign bit that equal it, W - 1 for 0 and -1."""
    value = np.asarray(value, dtype=np.int64)
    return (width - 1) - bit_length(value ^ (value >> (width - 1)))


def channel_output(channel, x, y, in_ok, width):
    """Output flag and angle of one channel, as seen at its ports."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    ok = np.asarray(in_ok, dtype=bool) & ((x != 0) | (y != 0))
    angle = CHANNELS[channel](x, y, width)
    return ok, np.where(ok, angle, 0).astype(np.int64)


# -----------------------------------------------------------------------------
# CORDIC channel
# -----------------------------------------------------------------------------

class CordicParams:
    """Widths of the CORDIC channel for one sample width."""

    def __init__(self, width):
        self.width = width
        self.iterations = width + 1

        growth = 0.0
        for i in range(1, self.iterations):
            growth = growth * (1.0 + 2.0 ** -i) + 1.0
        self.fraction = width - 1 + math.ceil(math.log2(growth)) + 1

        self.guard = math.ceil(math.log2(width - 1)) + 2
        self.data_width = self.fraction + 3
        self.angle_width = width + self.guard
        self.freeze = next(i for i in range(self.fraction + 2) if 2 * i - 1 > self.fraction)
        self.latency = self.iterations + 2
        self.constants = [math.floor(math.atan(2.0 ** -i) / math.pi
                                     * 2.0 ** (self.angle_width - 1) + 0.5)
                          for i in range(self.iterations)]


def cordic_latency(width):
    return CordicParams(width).latency


def cordic_atan2(x, y, width):
    """Angle of the CORDIC channel, including (0, 0) before the output gate."""
    params = CordicParams(width)
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)

    # normalization
    shift = np.minimum(leading_signs(x, width), leading_signs(y, width))
    xs = x << shift
    ys = y << shift

    # pre-rotation into the right half plane
    scale = params.fraction - (width - 1)
    half = 1 << (params.guard - 1)
    quarter = 1 << (params.angle_width - 2)
    right = x >= 0
    upper = y >= 0
    x_i = np.where(right, xs, np.where(upper, ys, -ys)) << scale
    y_i = np.where(right, ys, np.where(upper, -xs, xs)) << scale
    z_i = np.where(right, half, np.where(upper, quarter + half, half - quarter))

    # vectoring iterations
    limit = 1 << (params.data_width - 1)
    for i in range(params.iterations):
        direction = np.where(y_i >= 0, 1, -1)
        x_next = x_i + direction * (y_i >> i) if i < params.freeze else x_i
        y_i = y_i - direction * (x_i >> i)
        x_i = x_next
        z_i = z_i + direction * params.constants[i]

        # The datapath width is only claimed, never wrapped, so an overflow stops the model.
        for value in (x_i, y_i):
            assert -limit <= np.min(value, initial=0) and np.max(value, initial=0) < limit, \
                f"CORDIC x/y leaves {params.data_width} bits at W={width}"

    # final rounding
    z_i = wrap_angle(z_i, params.angle_width)
    return z_i >> params.guard


# -----------------------------------------------------------------------------
# Reciprocal-multiply-arctangent channel
# -----------------------------------------------------------------------------

def round_away(value):
    """Round to the nearest integer, ties away from zero."""
    value = np.asarray(value, dtype=np.float64)
    return (np.sign(value) * np.floor(np.abs(value) + 0.5)).astype(np.int64)


def reciprocal_terms(m):
    return 1.0 / m, -1.0 / (m * m), 1.0 / ((m * m) * m)


def arctangent_terms(m, arctan=np.arctan):
    q = 1.0 + m * m
    return arctan(m) / np.pi, 1.0 / (np.pi * q), -m / ((np.pi * q) * q)


class TablePoly:
    """Table of one evaluator, with C0, C1 and C2 per entry."""

    def __init__(self, terms, entries, offset_bits, scale_bits, fraction, degree, guard,
                 start):
        self.offset_bits = offset_bits
        self.degree = degree
        self.guard = guard
        self.half = 1 << (offset_bits - 1) if offset_bits >= 1 else 0

        index = np.arange(entries, dtype=np.float64)
        centre = start + (index * 2.0 ** offset_bits + self.half) / 2.0 ** scale_bits
        f0, f1, f2 = terms(centre)
        bias = 1 << (guard - 1) if guard > 0 else 0
        self.c0 = round_away(f0 * 2.0 ** (fraction + guard)) + bias
        self.c1 = round_away(f1 * 2.0 ** (fraction + guard + offset_bits - scale_bits))
        self.c2 = round_away(f2 * 2.0 ** (fraction + guard + 2 * offset_bits - 1
                                          - 2 * scale_bits))

    def stages(self):
        """Lookup stage plus one or two stages per polynomial step."""
        operands = (self.c1,) if self.degree == 1 else (self.c2, self.c1)
        return 1 + sum(1 if signed_width(c) <= 16 else 2 for c in operands[:self.degree])

    def evaluate(self, argument):
        index = argument >> self.offset_bits
        offset = (argument & ((1 << self.offset_bits) - 1)) - self.half
        c0 = self.c0[index]
        if self.degree == 0:
            return c0

        if self.degree == 1:
            slope = self.c1[index]
        else:
            slope = self.c1[index] + ((self.c2[index] * offset) >> (self.offset_bits - 1))
        value = c0 + ((slope * offset) >> self.offset_bits)
        return value >> self.guard


class RmaParams:
    """Widths and tables of the reciprocal-multiply-arctangent channel."""

    def __init__(self, width, arctan=np.arctan):
        self.width = width
        self.degree = 0 if width == 10 else 1 if width <= 16 else 2
        if self.degree == 0:
            self.recip_index = width - 1
            self.atan_index = width
        else:
            self.recip_index = (width + 1) // (self.degree + 1)
            self.atan_index = (width - 1) // (self.degree + 1)
        self.recip_offset = width - 1 - self.recip_index
        self.recip_fraction = width + 1
        self.quotient_fraction = width
        self.atan_offset = self.quotient_fraction - self.atan_index
        self.angle_guard = 3
        self.angle_fraction = width - 1 + self.angle_guard
        self.poly_guard = 0 if self.degree == 0 else 3

        self.reciprocal = TablePoly(
            reciprocal_terms, 1 << self.recip_index, self.recip_offset, width,
            self.recip_fraction, self.degree, self.poly_guard, 0.5)
        self.arctangent = TablePoly(
            lambda m: arctangent_terms(m, arctan), (1 << self.atan_index) + 1,
            self.atan_offset, self.quotient_fraction, self.angle_fraction, self.degree,
            self.poly_guard, 0.0)

        # raw latency
        multiply_stages = 1 if width <= 13 else 2 if width <= 16 else 3
        self.raw_latency = (5 + self.reciprocal.stages() + multiply_stages
                            + self.arctangent.stages())


# Base angle in quarter turns, indexed by 4 sy + 2 sx + sw
OCTANT_BASE = np.array([
    0,      # sy 0, sx 0, sw 0
    1,      # sy 0, sx 0, sw 1
    2,      # sy 0, sx 1, sw 0
    1,      # sy 0, sx 1, sw 1
    0,      # sy 1, sx 0, sw 0
    -1,     # sy 1, sx 0, sw 1
    -2,     # sy 1, sx 1, sw 0
    -1,     # sy 1, sx 1, sw 1
], dtype=np.int64)

_rma_params = {}


def rma_params(width):
    if width not in _rma_params:
        _rma_params[width] = RmaParams(width)
    return _rma_params[width]


def rma_stages(x, y, width):
    """Intermediate values of the RMA channel, keyed by their datasheet names."""
    params = rma_params(width)
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    top = 1 << (width - 1)

    # octant reduction
    sx = x < 0
    sy = y < 0
    abs_x = np.abs(x)
    abs_y = np.abs(y)
    sw = abs_y > abs_x
    a = np.where(sw, abs_y, abs_x)
    b = np.where(sw, abs_x, abs_y)

    # normalization, with (0, 0) steered to a legal table index
    shift = width - bit_length(a)
    an = np.where(a == 0, top, a << np.minimum(shift, width - 1))
    bn = np.where(a == 0, 0, b << np.minimum(shift, width - 1))

    # reciprocal, multiply and arctangent
    r = params.reciprocal.evaluate(an - top)
    z = (bn * r) >> params.recip_fraction

    # z is never saturated, so a quotient above 1 stops the model.
    assert np.max(z, initial=0) <= 1 << params.quotient_fraction, \
        f"RMA quotient above 1 at W={width}"
    alpha = params.arctangent.evaluate(z)

    # octant reconstruction and rounding
    octant = 4 * sy.astype(np.int64) + 2 * sx + sw
    base = OCTANT_BASE[octant] << (params.angle_fraction - 1)
    even = ((sx.astype(np.int64) + sy + sw) & 1) == 0
    theta = np.where(even, base + alpha, base - alpha)
    angle = wrap_angle((theta + (1 << (params.angle_guard - 1))) >> params.angle_guard, width)
    return {"s": shift, "an": an, "bn": bn, "R": r, "z": z, "alpha": alpha, "A": angle}


def rma_atan2(x, y, width):
    """Angle of the RMA channel, including (0, 0) before the output gate."""
    return rma_stages(x, y, width)["A"]


CHANNELS = {
    "cordic": cordic_atan2,
    "rma": rma_atan2,
}
