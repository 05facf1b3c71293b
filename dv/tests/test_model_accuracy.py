# =============================================================================
# test_model_accuracy.py : atan2 models against NumPy arctan2
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.scu import atan2_model as model  # noqa: E402

CHANNELS = ("cordic", "rma")
MISS_RATE = 1e-4

# CORDIC widths per W: n, p, g_alpha, DW, AW, f, L
CORDIC_WIDTHS = {
    10: (11, 14, 6, 17, 16, 8, 13),
    11: (12, 15, 6, 18, 17, 9, 14),
    12: (13, 16, 6, 19, 18, 9, 15),
    13: (14, 17, 6, 20, 19, 10, 16),
    14: (15, 18, 6, 21, 20, 10, 17),
    15: (16, 20, 6, 23, 21, 11, 18),
    16: (17, 21, 6, 24, 22, 12, 19),
    17: (18, 22, 6, 25, 23, 12, 20),
    18: (19, 23, 7, 26, 25, 13, 21),
    19: (20, 24, 7, 27, 26, 13, 22),
    20: (21, 25, 7, 28, 27, 14, 23),
    21: (22, 26, 7, 29, 28, 14, 24),
    22: (23, 27, 7, 30, 29, 15, 25),
    23: (24, 28, 7, 31, 30, 15, 26),
    24: (25, 29, 7, 32, 31, 16, 27),
}
CORDIC_CONSTANTS_W10 = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10]
CORDIC_CONSTANTS_W18 = [4194304, 2476042, 1308273, 664100]

# RMA widths per W: D, Kr, Mr, Ka, Ma, reciprocal and arctangent coefficient widths, L0
RMA_WIDTHS = {
    10: (0, 9, 0, 10, 0, (14,), (12,), 8),
    11: (1, 6, 4, 5, 6, (17, 11), (16, 11), 10),
    12: (1, 6, 5, 5, 7, (18, 12), (17, 12), 10),
    13: (1, 7, 5, 6, 7, (19, 12), (18, 12), 10),
    14: (1, 7, 6, 6, 8, (20, 13), (19, 13), 11),
    15: (1, 8, 6, 7, 8, (21, 13), (20, 13), 11),
    16: (1, 8, 7, 7, 9, (22, 14), (21, 14), 11),
    17: (2, 6, 10, 5, 12, (23, 17, 10), (22, 17, 9), 16),
    18: (2, 6, 11, 5, 13, (24, 18, 11), (23, 18, 10), 16),
    19: (2, 6, 12, 6, 13, (25, 19, 12), (24, 18, 9), 16),
    20: (2, 7, 12, 6, 14, (26, 19, 11), (25, 19, 10), 16),
    21: (2, 7, 13, 6, 15, (27, 20, 12), (26, 20, 11), 16),
    22: (2, 7, 14, 7, 15, (28, 21, 13), (27, 20, 10), 16),
    23: (2, 8, 14, 7, 16, (29, 21, 12), (28, 21, 11), 16),
    24: (2, 8, 15, 7, 17, (30, 22, 13), (29, 22, 12), 16),
}

# RMA table entries: first and last (C0, C1, C2) of each table, up to the degree
RMA_ENTRIES = {
    10: {"reciprocal": ((4096,), (2050,)), "arctangent": ((0,), (1024,))},
    16: {"reciprocal": ((2093068, -8160), (1049605, -2052)),
         "arctangent": ((2612, 5215), (525593, 2597))},
    18: {"reciprocal": ((8323584, -129048, 1000), (4210756, -33026, 130)),
         "arctangent": ((41722, 83423, -20), (2117855, 41075, -321))},
}

# RMA worked examples at W = 18: x, y, s, an, bn, R, z, alpha, A
RMA_EXAMPLES_W18 = [
    (100000, 37000, 1, 200000, 74000, 687195, 96993, 118282, 14785),
    (3, -1, 16, 196608, 65536, 699051, 87381, 107391, -13424),
    (77777, 131071, 1, 262142, 155554, 524292, 155555, 178751, 43192),
    (-131072, -131072, 0, 131072, 131072, 1048576, 262144, 262144, -98304),
    (-131072, 1, 0, 131072, 1, 1048576, 2, 2, -131072),
    (0, -131072, 0, 131072, 0, 1048576, 0, 0, -65536),
]


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

def faithfulness_misses(channel, width, x, y):
    """Print every unfaithful pair and return the number of misses."""
    nonzero = (x != 0) | (y != 0)
    x = x[nonzero]
    y = y[nonzero]
    ok, angle = model.channel_output(channel, x, y, np.ones(len(x), dtype=bool), width)
    assert ok.all(), f"{channel} W={width}: a nonzero pair was flagged invalid"

    error = model.error_ulp(x, y, angle, width)
    misses = np.flatnonzero(np.abs(error) >= 1.0)
    reference = model.reference_angle(x, y) * (1 << (width - 1))
    for index in misses:
        print(f"{channel} W={width} miss: pair ({x[index]}, {y[index]}) model {angle[index]} "
              f"reference {reference[index]:.6f} error {error[index]:+.6f} ulp")
    worst = np.abs(error).max() if len(error) else 0.0
    print(f"{channel} W={width}: {len(misses)} misses in {len(x)} pairs, "
          f"worst {worst:.4f} ulp")
    return len(misses)


def check_zero_vector(channel, width):
    zero = np.zeros(1, dtype=np.int64)
    ok, angle = model.channel_output(channel, zero, zero, np.ones(1, dtype=bool), width)
    assert not ok[0] and angle[0] == 0, f"{channel} W={width}: (0, 0) not flagged invalid"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("channel", CHANNELS)
def test_exhaustive_w10(channel):
    width = 10
    x, y = model.exhaustive_pairs(width)
    check_zero_vector(channel, width)
    assert faithfulness_misses(channel, width, x, y) == 0


@pytest.mark.parametrize("width", model.WIDTHS)
@pytest.mark.parametrize("channel", CHANNELS)
def test_random(channel, width):
    x, y = model.random_pairs(width)
    allowed = int(MISS_RATE * len(x))
    misses = faithfulness_misses(channel, width, x, y)
    assert misses <= allowed, f"{misses} misses, at most {allowed} allowed"


@pytest.mark.parametrize("width", model.WIDTHS)
@pytest.mark.parametrize("channel", CHANNELS)
def test_corners(channel, width):
    x, y = model.corner_pairs(width)
    check_zero_vector(channel, width)
    assert faithfulness_misses(channel, width, x, y) == 0


@pytest.mark.parametrize("width", model.WIDTHS)
@pytest.mark.parametrize("channel", CHANNELS)
def test_invalid_input(channel, width):
    x, y = model.corner_pairs(width)
    ok, angle = model.channel_output(channel, x, y, np.zeros(len(x), dtype=bool), width)
    assert not ok.any() and not angle.any()


@pytest.mark.parametrize("width", model.WIDTHS)
def test_reference_format(width):
    quarter = 1 << (width - 2)
    x = np.array([1, 0, -1, 0, 5, -5], dtype=np.int64)
    y = np.array([0, 1, 0, -1, 5, -5], dtype=np.int64)
    angle = np.array([0, quarter, -2 * quarter, -quarter, quarter // 2, -3 * quarter // 2])
    assert np.all(np.abs(model.error_ulp(x, y, angle, width)) < 1e-9)
    assert np.array_equal(model.wrap_angle(angle + (1 << width), width), angle)


# -----------------------------------------------------------------------------
# Model parameters against the datasheet tables
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("width", sorted(CORDIC_WIDTHS))
def test_cordic_widths(width):
    params = model.CordicParams(width)
    derived = (params.iterations, params.fraction, params.guard, params.data_width,
               params.angle_width, params.freeze, params.latency)
    assert derived == CORDIC_WIDTHS[width]


def test_cordic_constants():
    assert model.CordicParams(10).constants == CORDIC_CONSTANTS_W10
    assert model.CordicParams(18).constants[:4] == CORDIC_CONSTANTS_W18


def coefficient_widths(table, degree):
    return tuple(model.signed_width(c) for c in (table.c0, table.c1, table.c2)[:degree + 1])


def series_arctan(m):
    """Arctangent by the 64-term series that the RTL evaluates at elaboration."""
    ratio = m * m / (1.0 + m * m)
    term = m / (1.0 + m * m)
    total = np.zeros_like(m)
    for n in range(64):
        total = total + term
        term = term * ratio * (2 * n + 2) / (2 * n + 3)
    return total


@pytest.mark.parametrize("width", sorted(RMA_WIDTHS))
def test_rma_widths(width):
    params = model.RmaParams(width)
    degree, recip_index, recip_offset, atan_index, atan_offset, recip_bits, atan_bits, \
        raw_latency = RMA_WIDTHS[width]
    assert (params.degree, params.recip_index, params.recip_offset, params.atan_index,
            params.atan_offset) == (degree, recip_index, recip_offset, atan_index, atan_offset)
    assert len(params.reciprocal.c0) == 1 << recip_index
    assert len(params.arctangent.c0) == (1 << atan_index) + 1
    assert coefficient_widths(params.reciprocal, degree) == recip_bits
    assert coefficient_widths(params.arctangent, degree) == atan_bits
    assert params.raw_latency == raw_latency
    assert raw_latency <= model.cordic_latency(width)


@pytest.mark.parametrize("width", sorted(RMA_WIDTHS))
def test_rma_series_tables(width):
    numpy_params = model.RmaParams(width)
    series_params = model.RmaParams(width, arctan=series_arctan)
    for coefficient in ("c0", "c1", "c2"):
        assert np.array_equal(getattr(numpy_params.arctangent, coefficient),
                              getattr(series_params.arctangent, coefficient))


@pytest.mark.parametrize("width", sorted(RMA_ENTRIES))
def test_rma_entries(width):
    params = model.rma_params(width)
    for name, (first, last) in RMA_ENTRIES[width].items():
        table = getattr(params, name)
        coefficients = (table.c0, table.c1, table.c2)[:len(first)]
        assert tuple(int(c[0]) for c in coefficients) == first, name
        assert tuple(int(c[-1]) for c in coefficients) == last, name


def test_rma_examples():
    rows = np.array(RMA_EXAMPLES_W18, dtype=np.int64)
    stages = model.rma_stages(rows[:, 0], rows[:, 1], 18)
    for column, name in enumerate(("s", "an", "bn", "R", "z", "alpha", "A"), start=2):
        assert np.array_equal(stages[name], rows[:, column]), name


@pytest.mark.parametrize("width", model.WIDTHS)
def test_rma_ranges(width):
    params = model.rma_params(width)
    if width == 10:
        x, y = model.exhaustive_pairs(width)
    else:
        x, y = model.random_pairs(width)
        corner_x, corner_y = model.corner_pairs(width)
        x = np.concatenate([x, corner_x])
        y = np.concatenate([y, corner_y])
    stages = model.rma_stages(x, y, width)
    assert stages["R"].max() <= 1 << (params.recip_fraction + 1)
    assert stages["R"].min() > 0
    assert stages["alpha"].min() >= 0
    assert stages["alpha"].max() <= 1 << (params.angle_fraction - 2)
