# =============================================================================
# test_foc_model_accuracy.py : update model parts and accuracy against NumPy
# =============================================================================

import math
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model.foc import update_model as model  # noqa: E402
from model.foc.update_model import Config, Integrators, SampleSet  # noqa: E402

POINTS = 20000
CURRENT_BUDGET = 1.0
COMPARE_BUDGET = 2.0
ROTATOR_VECTORS = 20000

# Values printed in the constant table of the datasheet
PRINTED = {"CA": 3396005, "CB": 5882052, "S3": 14529495, "INVK": 10188014,
           "A[0]": 8388608, "A[19]": 20, "SEED[0]": 16519105}

# -----------------------------------------------------------------------------
# Operating points
# -----------------------------------------------------------------------------


def draw_points(adc_w, count, rng):
    """Random operating points in VOLTAGE mode as the accuracy figure is defined.

    Trimmed currents lie within the ADC range, with the offsets drawn so that
    the raw samples do too. The voltage reference is drawn in polar form up to
    1.25 times V_max, so most points are linear and some meet the limit.
    """
    low = -(1 << (adc_w - 1))
    high = (1 << (adc_w - 1)) - 1
    samples = {}
    offsets = {}
    for phase in "abc":
        trimmed = rng.integers(low, high, count, endpoint=True)
        offset = rng.integers(np.maximum(low - trimmed, -32768), np.minimum(high - trimmed, 32767),
                              endpoint=True)
        samples[phase] = trimmed + offset
        offsets[phase] = offset

    vdc = rng.integers(1 << (adc_w - 1), (1 << adc_w) - 1, count, endpoint=True)
    mod_limit = rng.integers(0, 0xFFFF, count, endpoint=True)
    v_max = vdc / 2.0 ** adc_w * mod_limit / 2.0 ** 16
    magnitude = rng.uniform(0.0, 1.25, count) * v_max * 2.0 ** 14
    direction = rng.uniform(0.0, 2.0 * math.pi, count)
    vd_ref = np.clip(np.round(magnitude * np.cos(direction)), -32768, 32767).astype(np.int64)
    vq_ref = np.clip(np.round(magnitude * np.sin(direction)), -32768, 32767).astype(np.int64)

    sample_set = SampleSet(
        ia=samples["a"], ib=samples["b"], ic=samples["c"], vdc=vdc,
        theta=rng.integers(0, 0xFFFF, count, endpoint=True),
        omega=rng.integers(-32768, 32767, count, endpoint=True),
    )
    config = Config(
        mode=model.MODE_VOLTAGE,
        three_phase=rng.integers(0, 1, count, endpoint=True),
        double=rng.integers(0, 1, count, endpoint=True),
        period=rng.integers(256, 0xFFFF, count, endpoint=True),
        min_pulse=0,
        offset_a=offsets["a"], offset_b=offsets["b"], offset_c=offsets["c"],
        vd_ref=vd_ref, vq_ref=vq_ref,
        advance=rng.integers(0, 0xFFFF, count, endpoint=True),
        mod_limit=mod_limit,
    )
    return sample_set, config


def point_text(samples, config, index):
    names = ("ia", "ib", "ic", "vdc", "theta", "omega")
    text = " ".join(f"{name}={model.pick(getattr(samples, name), index)}" for name in names)
    for name in ("three_phase", "double", "period", "advance", "mod_limit", "offset_a",
                 "offset_b", "offset_c", "vd_ref", "vq_ref"):
        text += f" {name}={model.pick(getattr(config, name), index)}"
    return text


# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------


def test_constants_match_datasheet():
    computed = {"CA": model.CA, "CB": model.CB, "S3": model.S3, "INVK": model.INVK,
                "A[0]": model.ATAN[0], "A[19]": model.ATAN[19], "SEED[0]": model.SEED[0]}
    assert computed == PRINTED
    assert abs(model.K - 1.6467603) < 1e-7


def test_constants_clear_of_ties():
    # Double precision decides a rounding only away from a tie
    for name, value in model.CONSTANT_REALS.items():
        assert abs(value - math.floor(value) - 0.5) > 1e-6, name


def test_constant_tables():
    assert len(model.ATAN) == model.ROT_ITERATIONS
    assert all(earlier > later for earlier, later in zip(model.ATAN, model.ATAN[1:]))
    assert len(model.SEED) == 32
    assert all(1 << 23 < seed <= 1 << 24 for seed in model.SEED)
    assert model.SEED[31] == math.floor(2 ** 24 * 64 / 127 + 0.5)

    # Quarter turns plus the micro-rotations reach every residual angle
    assert sum(model.ATAN) > 1 << 24


# -----------------------------------------------------------------------------
# Integer rules
# -----------------------------------------------------------------------------


def test_round_half_up():
    cases = [(3, 1, 2), (1, 1, 1), (-1, 1, 0), (-3, 1, -1), (-2, 1, -1), (5, 0, 5),
             (-5, 0, -5), (0x7F, 7, 1), (0x3F, 7, 0), (-64, 7, 0), (-65, 7, -1),
             (-(1 << 40), 16, -(1 << 24)), ((1 << 15) - 1, 16, 0), (1 << 15, 16, 1)]
    for value, shift, expected in cases:
        assert model.round_half_up(value, shift) == expected, (value, shift)
    values = np.array([case[0] for case in cases], dtype=np.int64)
    shifts = np.array([case[1] for case in cases], dtype=np.int64)
    assert list(model.round_half_up(values, shifts)) == [case[2] for case in cases]


def test_saturate():
    for width in (18, 24, 40):
        top = (1 << (width - 1)) - 1
        for value, expected in [(top, top), (top + 1, top), (-top - 1, -top - 1),
                                (-top - 2, -top - 1), (0, 0)]:
            assert model.saturate(value, width) == expected
            assert model.saturate(np.array([value]), width)[0] == expected


def test_register_value_edges():
    assert model.register_value(31) == 0
    assert model.register_value(32) == 1
    assert model.register_value(-32) == 0
    assert model.register_value(-33) == -1
    assert model.register_value((1 << 23) - 1) == (1 << 17) - 1
    assert model.register_value(-(1 << 23)) == -(1 << 17)


@pytest.mark.parametrize("adc_w", model.ADC_WIDTHS)
def test_trimmed_current_edges(adc_w):
    top = (1 << adc_w) - 1
    bottom = -(1 << adc_w)
    sample_low = -(1 << (adc_w - 1))
    sample_high = (1 << (adc_w - 1)) - 1
    assert model.trim(adc_w, sample_low, 32767) == max(sample_low - 32767, bottom)
    assert model.trim(adc_w, sample_high, -32768) == min(sample_high + 32768, top)
    assert model.trim(adc_w, sample_low, 1 << (adc_w - 1)) == bottom
    assert model.trim(adc_w, sample_low, (1 << (adc_w - 1)) - 1) == bottom + 1
    assert model.trim(adc_w, sample_high, -(1 << (adc_w - 1))) == top

    # Two-phase reconstruction from saturated trimmed values
    samples = SampleSet(ia=sample_high, ib=sample_high, ic=sample_low)
    config = Config(three_phase=0, offset_a=-32768, offset_b=-32768)
    assert model.trimmed_currents(adc_w, samples, config) == (top, top, -2 * top)
    config = Config(three_phase=1, offset_c=32767)
    assert model.trimmed_currents(adc_w, samples, config)[2] == max(sample_low - 32767, bottom)


def test_floor_sqrt():
    edges = [0, 1, 2, 3, 4, 8, 9, 10, (1 << 40) - 1, 1 << 40, ((1 << 20) - 1) ** 2,
             ((1 << 20) - 1) ** 2 - 1, ((1 << 20) - 1) ** 2 + 1]
    rng = np.random.default_rng(0x5157)
    values = np.concatenate([np.array(edges, dtype=np.int64),
                             rng.integers(0, 1 << 40, 20000)])
    roots = model.floor_sqrt(values)
    expected = np.array([math.isqrt(int(value)) for value in values], dtype=np.int64)
    assert np.array_equal(roots, expected)
    assert all(model.floor_sqrt(value) == math.isqrt(value) for value in edges)


def test_min_pulse_edges():
    period = 1000
    pulse = 100
    cases = [(0, 0), (1, 0), (49, 0), (50, 100), (99, 100), (100, 100), (500, 500),
             (900, 900), (901, 900), (950, 900), (951, 1000), (999, 1000), (1000, 1000)]
    for value, expected in cases:
        assert model.min_pulse(value, period, pulse) == expected, value
    values = np.array([case[0] for case in cases], dtype=np.int64)
    assert list(model.min_pulse(values, period, pulse)) == [case[1] for case in cases]

    # Odd minimum pulse
    assert model.min_pulse(50, period, 101) == 0
    assert model.min_pulse(51, period, 101) == 101
    assert model.min_pulse(50, period, 100) == 100
    assert model.min_pulse(7, period, 0) == 7


# -----------------------------------------------------------------------------
# Rotator
# -----------------------------------------------------------------------------


def rotator_vectors(count, rng):
    """Vectors below 4 pu in magnitude and angles over the whole turn."""
    magnitude = rng.uniform(0.0, 4.0, count) * 2.0 ** model.DATA_FRAC
    direction = rng.uniform(0.0, 2.0 * math.pi, count)
    x = np.round(magnitude * np.cos(direction)).astype(np.int64)
    y = np.round(magnitude * np.sin(direction)).astype(np.int64)
    inside = x * x + y * y < (4 << model.DATA_FRAC) ** 2
    phi = rng.integers(0, model.ADV_ANGLE_MASK, count, endpoint=True)
    return x[inside], y[inside], phi[inside]


def test_rotator_against_numpy():
    rng = np.random.default_rng(0x207A)
    x, y, phi = rotator_vectors(ROTATOR_VECTORS, rng)
    out_x, out_y = model.rotate(x, y, phi)

    angle = 2.0 * math.pi * phi / 2.0 ** model.ADV_ANGLE_W
    expected_x = model.K * (x * np.cos(angle) - y * np.sin(angle))
    expected_y = model.K * (x * np.sin(angle) + y * np.cos(angle))
    error = np.maximum(np.abs(out_x - expected_x), np.abs(out_y - expected_y))

    # Rounding of 24 micro-rotations in X and Y, the last step and the
    # residual angle after the final micro-rotation
    magnitude = np.hypot(x, y) * model.K
    bound = (model.ROT_ITERATIONS * 0.5 * math.sqrt(2.0) * model.K / model.ROT_GROW + 0.5
             + magnitude * 2.0 * math.pi * model.ATAN[-1] / 2.0 ** model.ROT_ANGLE_W)
    worst = int(np.argmax(error))
    print(f"rotator: {len(x)} vectors, worst error {error[worst]:.3f} LSB "
          f"(bound {bound[worst]:.3f}) at x={x[worst]} y={y[worst]} phi={phi[worst]}")
    assert np.all(error <= bound)


def test_rotator_scalar_equals_vector():
    rng = np.random.default_rng(0x207B)
    x, y, phi = rotator_vectors(500, rng)
    out_x, out_y = model.rotate(x, y, phi)
    for index in range(len(x)):
        assert model.rotate(int(x[index]), int(y[index]), int(phi[index])) == \
            (out_x[index], out_y[index])


def test_rotator_quarter_turns():
    scale = 1 << model.DATA_FRAC
    gain = round(model.K * scale)
    quarter = 1 << 18
    # The last micro-rotations leave up to one LSB at the exact turns
    for turn, expected in enumerate([(gain, 0), (0, gain), (-gain, 0), (0, -gain)]):
        rotated = model.rotate(scale, 0, turn * quarter)
        assert all(abs(got - want) <= 1 for got, want in zip(rotated, expected)), \
            (turn, rotated, expected)

    # Angles wrap at 20 bits
    assert model.rotate(1234567, -765432, 0x12345) == \
        model.rotate(1234567, -765432, 0x12345 + (1 << 20))


# -----------------------------------------------------------------------------
# Reciprocal
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("adc_w", model.ADC_WIDTHS)
def test_reciprocal(adc_w):
    samples = np.arange(0, 1 << adc_w, dtype=np.int64)
    mantissa, shift, inverse = model.reciprocal(adc_w, samples)
    floored = np.maximum(samples, 1)
    assert np.all((mantissa >= 1 << 15) & (mantissa < 1 << 16))
    assert np.array_equal(mantissa, floored << (shift + 16 - adc_w))

    # y approximates 2^24 / (M / 2^15)
    exact = 2.0 ** 39 / mantissa
    relative = np.abs(inverse / exact - 1.0)
    print(f"ADC_W {adc_w}: reciprocal worst relative error {relative.max():.3e}")
    assert relative.max() < 2.0 ** -21

    # g against P x 2^(8 - n) / (K x vdc) for every sample at a few periods
    for period in (256, 16650, 65535):
        _, gain, _ = model.compare_scale(adc_w, samples, period)
        exact_gain = period * 2.0 ** 8 * 2.0 ** 15 / (model.K * mantissa)
        assert np.all(np.abs(gain - exact_gain) <= 0.5 + exact_gain * 2.0 ** -20)


# -----------------------------------------------------------------------------
# Controller and modes
# -----------------------------------------------------------------------------


def quiet_update(config, integrators=None, theta=0, vdc=2048):
    samples = SampleSet(vdc=vdc, theta=theta)
    return model.update(12, samples, config, integrators)


def test_integrator_keeps_small_errors():
    config = Config(mode=model.MODE_CURRENT, id_ref=1, ki_d=1, min_pulse=0)
    result = quiet_update(config)
    assert result.integrators.d == 64
    assert result.integrators.q == 0


def test_conditional_integration():
    # V_max = R(2^19 x 37837, 16) at half scale
    v_max = model.round_half_up((2048 << 8) * 37837, 16)
    base = dict(mode=model.MODE_CURRENT, kp_d=1 << 14, ki_d=1 << 12, kp_q=1 << 14,
                ki_q=1 << 12, min_pulse=0)

    # d beyond its limit with the error driving further: held
    result = quiet_update(Config(id_ref=8000, **base), Integrators(1 << 30, 0))
    assert result.vd == v_max
    assert result.trace["held_d"]
    assert result.integrators.d == 1 << 30

    # d beyond its limit with the integrator but the error pulling back: integrates
    result = quiet_update(Config(id_ref=-10, **base), Integrators(1 << 38, 0))
    assert result.trace["output_d"] > v_max
    assert not result.trace["held_d"]
    assert result.integrators.d == (1 << 38) - 640 * (1 << 12)

    # q limited by what d leaves
    config = Config(mode=model.MODE_CURRENT, id_ref=4000, iq_ref=8000, kp_d=1 << 12,
                    kp_q=1 << 12, ki_q=1 << 12, min_pulse=0)
    result = quiet_update(config)
    assert result.vd == 256000 and result.vq == math.isqrt(v_max ** 2 - 256000 ** 2)
    assert result.trace["held_q"] and result.integrators.q == 0

    # Saturation of the integrator at 40 bits
    top = (1 << 39) - 1
    result = quiet_update(Config(id_ref=-8000, **base), Integrators(-top - 1, 0))
    assert result.integrators.d == -top - 1


def test_decoupling_terms():
    samples = SampleSet(ia=1000, ib=-300, vdc=3000, theta=0x2345, omega=-12000)
    config = Config(mode=model.MODE_CURRENT, decouple=1, ld=3000, lq=5000, psi=2000)
    result = model.update(12, samples, config)
    omega = -12000
    reactance_d = model.round_half_up(omega * 3000, 4)
    reactance_q = model.round_half_up(omega * 5000, 4)
    back_emf = model.round_half_up(omega * 2000, 4)
    assert result.trace["forward_d"] == -model.round_half_up(reactance_q * result.iq, 20)
    assert result.trace["forward_q"] == model.round_half_up(reactance_d * result.id, 20) + \
        back_emf
    off = model.update(12, samples, Config(mode=model.MODE_CURRENT, decouple=0, ld=3000))
    assert off.trace["forward_d"] == 0 and off.trace["forward_q"] == 0

    # Back EMF at the top of the datapath range
    config.psi = 0xFFFF
    result = model.update(12, samples, config)
    assert result.trace["forward_q"] == -(1 << 23)
    config.psi = 0
    samples.omega = 32767
    config.ld = 0xFFFF
    result = model.update(12, samples, config)
    assert result.trace["forward_q"] == model.round_half_up(((1 << 23) - 1) * result.id, 20)


def test_voltage_mode_keeps_integrators():
    config = Config(mode=model.MODE_VOLTAGE, vd_ref=1000, vq_ref=-2000, ki_d=100, id_ref=50)
    result = quiet_update(config, Integrators(12345, -6789))
    assert (result.integrators.d, result.integrators.q) == (12345, -6789)
    assert (result.vd, result.vq) == (64000, -128000)


def test_duty_mode():
    config = Config(mode=model.MODE_DUTY, period=1000, min_pulse=100,
                    duty_a=5000, duty_b=30, duty_c=960, vd_ref=3000)
    result = quiet_update(config)
    assert (result.cmp_a, result.cmp_b, result.cmp_c) == (1000, 0, 1000)
    assert result.vd == 192000
    config = Config(mode=model.MODE_DUTY, period=1000, min_pulse=100,
                    duty_a=0, duty_b=60, duty_c=940)
    result = quiet_update(config)
    assert (result.cmp_a, result.cmp_b, result.cmp_c) == (0, 100, 900)


def test_zero_voltage_centres_compares():
    for period in (256, 257, 65535):
        result = quiet_update(Config(mode=model.MODE_VOLTAGE, period=period, min_pulse=0))
        assert result.cmp_a == result.cmp_b == result.cmp_c == period // 2


def test_advanced_angle():
    for double, cycles in ((1, 1000), (0, 2000)):
        angle = model.advanced_angle(0x1000, 300, 0x1800, 1000, double)
        assert angle == (0x10000 + model.round_half_up(300 * 0x1800 * cycles, 24)) % (1 << 20)
    assert model.advanced_angle(0, -1, 1, 256, 0) == 0
    assert model.advanced_angle(0, -32768, 0xFFFF, 0xFFFF, 0) == \
        (-model.round_half_up(32768 * 0xFFFF * 0x1FFFE, 24)) % (1 << 20)


@pytest.mark.parametrize("adc_w", model.ADC_WIDTHS)
def test_scalar_equals_vector(adc_w):
    rng = np.random.default_rng(0x5CA1 + adc_w)
    count = 300
    samples, config = draw_points(adc_w, count, rng)
    config.mode = rng.integers(0, 2, count, endpoint=True)
    config.decouple = rng.integers(0, 1, count, endpoint=True)
    config.min_pulse = rng.integers(0, 128, count)
    for name in ("kp_d", "ki_d", "kp_q", "ki_q", "ld", "lq", "psi", "duty_a", "duty_b",
                 "duty_c"):
        setattr(config, name, rng.integers(0, 0xFFFF, count, endpoint=True))
    config.id_ref = rng.integers(-32768, 32767, count, endpoint=True)
    config.iq_ref = rng.integers(-32768, 32767, count, endpoint=True)
    limit = 1 << 39
    integrators = Integrators(rng.integers(-limit, limit, count),
                              rng.integers(-limit, limit, count))
    vector = model.update(adc_w, samples, config, integrators)
    for index in range(count):
        def one(value):
            return int(np.broadcast_to(value, (count,))[index])
        single = model.update(
            adc_w,
            SampleSet(**{name: one(value) for name, value in vars(samples).items()}),
            Config(**{name: one(value) for name, value in vars(config).items()}),
            Integrators(one(integrators.d), one(integrators.q)))
        expected = vector.at(index)
        assert single == expected, index


# -----------------------------------------------------------------------------
# Accuracy against the double-precision reference
# -----------------------------------------------------------------------------


def report_misses(label, error, budget, samples, config, note=None):
    misses = np.nonzero(error > budget)[0]
    worst = int(np.argmax(error))
    print(f"{label}: worst error {error[worst]:.4f} at {point_text(samples, config, worst)}")
    print(f"{label}: {len(misses)} of {len(error)} points beyond {budget}")
    for index in misses:
        extra = f" ({note[0]} {note[1][index]:.4f})" if note else ""
        print(f"  miss {error[index]:.4f}{extra} at {point_text(samples, config, index)}")
    return len(misses)


def compare_error(result, expected):
    return np.max([np.abs(getattr(result, name) - expected[name])
                   for name in ("cmp_a", "cmp_b", "cmp_c")], axis=0)


@pytest.mark.parametrize("adc_w", model.ADC_WIDTHS)
def test_current_accuracy(adc_w):
    start = time.perf_counter()
    samples, config = draw_points(adc_w, POINTS, np.random.default_rng(0xACC0 + adc_w))
    result = model.update(adc_w, samples, config)
    expected = model.reference(adc_w, samples, config)
    misses = 0
    for name in ("id", "iq"):
        error = np.abs(getattr(result, f"{name}_reg") - expected[name] * 2.0 ** 14)
        misses += report_misses(f"ADC_W {adc_w} {name}", error, CURRENT_BUDGET, samples,
                                config)
    print(f"ADC_W {adc_w}: {time.perf_counter() - start:.2f} s")
    assert misses == 0


@pytest.mark.parametrize("adc_w", model.ADC_WIDTHS)
def test_compare_accuracy(adc_w):
    start = time.perf_counter()
    samples, config = draw_points(adc_w, POINTS, np.random.default_rng(0xACC0 + adc_w))
    result = model.update(adc_w, samples, config)
    error = compare_error(result, model.reference(adc_w, samples, config))

    # A miss is shown also against the reference fed with the model's own vd
    # and vq, which tells an error of the limit from one of the modulation.
    given = compare_error(result, model.reference(adc_w, samples, config,
                                                  voltages=(result.vd, result.vq)))
    misses = report_misses(f"ADC_W {adc_w} compare", error, COMPARE_BUDGET, samples, config,
                           note=("with the model's vd and vq", given))
    print(f"ADC_W {adc_w} compare with the model's vd and vq: worst error {given.max():.4f}")
    print(f"ADC_W {adc_w}: {time.perf_counter() - start:.2f} s")
    assert misses == 0
