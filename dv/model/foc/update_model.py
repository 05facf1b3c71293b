# =============================================================================
# update_model.py : bit-exact model of one tks_foc update
# =============================================================================

"""Every function takes Python integers, or NumPy int64 arrays of operating
points with scalars broadcast. No intermediate value of an update in range
exceeds 2^52, so both forms give the same bits.
"""

import math
from dataclasses import dataclass, fields

import numpy as np

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------

DATA_W = 24
DATA_FRAC = 20
VALUE_W = 18
VALUE_SHIFT = DATA_W - VALUE_W
INTEG_W = 40
REF_SHIFT = 6

ANGLE_W = 16
ADV_ANGLE_W = 20
ADV_ANGLE_MASK = (1 << ADV_ANGLE_W) - 1

ROT_ITERATIONS = 20
ROT_GROW = 8
ROT_ANGLE_W = 26
QUADRANT_SHIFT = ADV_ANGLE_W - 2
RESIDUAL_MASK = (1 << QUADRANT_SHIFT) - 1
RESIDUAL_SCALE = 1 << (ROT_ANGLE_W - ADV_ANGLE_W)

CONST_FRAC = 24
SEED_COUNT = 32
NEWTON_STEPS = 2

ADC_WIDTHS = (12, 10, 16)

MODE_CURRENT = 0
MODE_VOLTAGE = 1
MODE_DUTY = 2

# -----------------------------------------------------------------------------
# Integer rules
# -----------------------------------------------------------------------------


def is_array(*values):
    return any(isinstance(value, np.ndarray) for value in values)


def select(condition, when_true, when_false):
    if isinstance(condition, np.ndarray):
        return np.where(condition, when_true, when_false)
    return when_true if condition else when_false


def round_half_up(x, shift):
    """R(x, s): drop s fraction bits, rounding half up."""
    if isinstance(shift, np.ndarray):
        half = np.where(shift > 0, np.left_shift(np.int64(1), np.maximum(shift - 1, 0)), 0)
        return (x + half) >> shift
    if shift == 0:
        return x
    return (x + (1 << (shift - 1))) >> shift


def saturate(x, width):
    """Sat_n(x) to the signed n-bit range."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if is_array(x):
        return np.clip(x, low, high)
    return min(max(x, low), high)


def clamp(x, low, high):
    return select(x < low, low, select(x > high, high, x))


def maximum(*values):
    result = values[0]
    for value in values[1:]:
        result = select(value > result, value, result)
    return result


def minimum(*values):
    result = values[0]
    for value in values[1:]:
        result = select(value < result, value, result)
    return result


def floor_sqrt(x):
    """floor(sqrt(x)) of x >= 0."""
    if isinstance(x, np.ndarray):
        assert np.all(x >= 0) and np.all(x < (1 << 52))
        root = np.floor(np.sqrt(x.astype(np.float64))).astype(np.int64)

        # One step each way is enough below 2^52
        root = np.where(root * root > x, root - 1, root)
        return np.where((root + 1) * (root + 1) <= x, root + 1, root)
    return math.isqrt(x)


def bit_length(x, width):
    """Position of the leading one plus one, of 0 <= x < 2^width."""
    if isinstance(x, np.ndarray):
        length = np.zeros_like(x)
        for bit in range(width):
            length = np.where((x >> bit) != 0, bit + 1, length)
        return length
    return int(x).bit_length()


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def register_value(x):
    """Datapath value to its 18-bit register format."""
    return saturate(round_half_up(x, VALUE_SHIFT), VALUE_W)


# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------


def nearest(x):
    return math.floor(x + 0.5)


def rotator_gain():
    gain = 1.0
    for i in range(ROT_ITERATIONS):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return gain


K = rotator_gain()
CA = nearest(2.0 ** CONST_FRAC / (3.0 * K))
CB = nearest(2.0 ** CONST_FRAC / (math.sqrt(3.0) * K))
S3 = nearest(2.0 ** CONST_FRAC * math.sqrt(3.0) / 2.0)
INVK = nearest(2.0 ** CONST_FRAC / K)
ATAN = tuple(nearest(2.0 ** ROT_ANGLE_W * math.atan(2.0 ** -i) / (2.0 * math.pi))
             for i in range(ROT_ITERATIONS))
SEED = tuple(nearest(2.0 ** 24 * 64.0 / (65 + 2 * k)) for k in range(SEED_COUNT))
SEED_TABLE = np.array(SEED, dtype=np.int64)

# Unrounded values, to show that double precision decides every rounding
CONSTANT_REALS = {
    "CA": 2.0 ** CONST_FRAC / (3.0 * K),
    "CB": 2.0 ** CONST_FRAC / (math.sqrt(3.0) * K),
    "S3": 2.0 ** CONST_FRAC * math.sqrt(3.0) / 2.0,
    "INVK": 2.0 ** CONST_FRAC / K,
    **{f"A[{i}]": 2.0 ** ROT_ANGLE_W * math.atan(2.0 ** -i) / (2.0 * math.pi)
       for i in range(ROT_ITERATIONS)},
    **{f"SEED[{k}]": 2.0 ** 24 * 64.0 / (65 + 2 * k) for k in range(SEED_COUNT)},
}

# -----------------------------------------------------------------------------
# Operands and results
# -----------------------------------------------------------------------------


@dataclass
class SampleSet:
    """Raw ADC samples and position inputs of one set (signed currents and speed)."""

    ia: object = 0
    ib: object = 0
    ic: object = 0
    vdc: object = 0
    theta: object = 0
    omega: object = 0


@dataclass
class Config:
    """Register values an update uses, signed fields as signed integers."""

    mode: object = MODE_CURRENT
    three_phase: object = 0
    decouple: object = 0
    double: object = 0
    period: object = 16650
    min_pulse: object = 200
    offset_a: object = 0
    offset_b: object = 0
    offset_c: object = 0
    kp_d: object = 0
    ki_d: object = 0
    kp_q: object = 0
    ki_q: object = 0
    id_ref: object = 0
    iq_ref: object = 0
    vd_ref: object = 0
    vq_ref: object = 0
    duty_a: object = 0
    duty_b: object = 0
    duty_c: object = 0
    ld: object = 0
    lq: object = 0
    psi: object = 0
    advance: object = 0x1800
    mod_limit: object = 37837


@dataclass
class Integrators:
    d: object = 0
    q: object = 0


@dataclass
class Update:
    """Pending set, register values and state after one update."""

    cmp_a: object
    cmp_b: object
    cmp_c: object
    period: object
    double: object
    id: object
    iq: object
    vd: object
    vq: object
    id_reg: object
    iq_reg: object
    vd_reg: object
    vq_reg: object
    vdc: object
    theta_adv: object
    integrators: Integrators
    trace: dict

    def at(self, index):
        """One operating point of a vectorized update, as Python integers."""
        values = {}
        for item in fields(self):
            value = getattr(self, item.name)
            if item.name == "integrators":
                value = Integrators(pick(value.d, index), pick(value.q, index))
            elif item.name == "trace":
                value = {name: pick(entry, index) for name, entry in value.items()}
            else:
                value = pick(value, index)
            values[item.name] = value
        return Update(**values)


def pick(value, index):
    """Element of a vectorized value, or the value itself if it is a scalar."""
    if isinstance(value, np.ndarray) and value.ndim:
        return int(value[index])
    return int(value)


# -----------------------------------------------------------------------------
# Datapath steps
# -----------------------------------------------------------------------------


def trim(adc_w, sample, offset):
    return saturate(sample - offset, adc_w + 1)


def trimmed_currents(adc_w, samples, config):
    current_a = trim(adc_w, samples.ia, config.offset_a)
    current_b = trim(adc_w, samples.ib, config.offset_b)
    current_c = select(config.three_phase != 0,
                       trim(adc_w, samples.ic, config.offset_c),
                       -current_a - current_b)
    return current_a, current_b, current_c


def clarke(adc_w, current_a, current_b, current_c):
    alpha = saturate(round_half_up((2 * current_a - current_b - current_c) * CA, adc_w + 3),
                     DATA_W)
    beta = saturate(round_half_up((current_b - current_c) * CB, adc_w + 3), DATA_W)
    return alpha, beta


def rotate(x, y, phi):
    """Turn (x, y) counterclockwise by phi (20 bits); the result grows by K."""
    phi = phi & ADV_ANGLE_MASK
    big_x = x * ROT_GROW
    big_y = y * ROT_GROW

    # Quarter turns
    quadrant = phi >> QUADRANT_SHIFT
    turned_x = select(quadrant == 0, big_x,
                      select(quadrant == 1, -big_y, select(quadrant == 2, -big_x, big_y)))
    turned_y = select(quadrant == 0, big_y,
                      select(quadrant == 1, big_x, select(quadrant == 2, -big_y, -big_x)))
    big_x, big_y = turned_x, turned_y
    residual = (phi & RESIDUAL_MASK) * RESIDUAL_SCALE

    # Micro-rotations
    for i in range(ROT_ITERATIONS):
        step_x = round_half_up(big_y, i)
        step_y = round_half_up(big_x, i)
        ahead = residual >= 0
        big_x, big_y, residual = (select(ahead, big_x - step_x, big_x + step_x),
                                  select(ahead, big_y + step_y, big_y - step_y),
                                  select(ahead, residual - ATAN[i], residual + ATAN[i]))

    shift = ROT_GROW.bit_length() - 1
    return (saturate(round_half_up(big_x, shift), DATA_W),
            saturate(round_half_up(big_y, shift), DATA_W))


def cycles_per_update(period, double):
    return select(double != 0, period, 2 * period)


def advanced_angle(theta, omega, advance, period, double):
    travel = round_half_up(omega * advance * cycles_per_update(period, double), 24)
    return (16 * theta + travel) & ADV_ANGLE_MASK


def feed_forward(omega, ld, lq, psi, current_d, current_q):
    reactance_d = saturate(round_half_up(omega * ld, 4), DATA_W)
    reactance_q = saturate(round_half_up(omega * lq, 4), DATA_W)
    back_emf = saturate(round_half_up(omega * psi, 4), DATA_W)
    forward_d = saturate(-round_half_up(reactance_q * current_q, 20), DATA_W)
    forward_q = saturate(round_half_up(reactance_d * current_d, 20) + back_emf, DATA_W)
    return forward_d, forward_q


def pi_axis(reference, measured, kp, ki, integrator, forward):
    """Error, candidate output and candidate integrator of one axis."""
    error = saturate(reference * (1 << REF_SHIFT) - measured, DATA_W)
    proportional = saturate(round_half_up(error * kp, 12), DATA_W)
    integrator_next = saturate(integrator + error * ki, INTEG_W)
    output = saturate(proportional + round_half_up(integrator_next, 16) + forward, DATA_W)
    return error, output, integrator_next


def limit_radicand(product, volt_d):
    """floor(max(0, product^2 - (2^16 vd)^2) / 2^32), exact within int64."""
    magnitude = select(volt_d < 0, -volt_d, volt_d) * (1 << 16)
    difference = maximum(product - magnitude, 0)
    total = product + magnitude
    mask = (1 << 16) - 1
    diff_high, diff_low = difference >> 16, difference & mask
    total_high, total_low = total >> 16, total & mask
    middle = (diff_high * total_low + diff_low * total_high) * (1 << 16) + diff_low * total_low
    return diff_high * total_high + (middle >> 32)


def voltage_limit(output_d, output_q, v_max, product):
    """d-priority limit, with the limit of each axis for conditional integration.

    The d axis is clamped where 2^16 |u_d| exceeds the unrounded product
    vdc x MOD_LIMIT, and then leaves no room for the q axis. Otherwise the q
    limit comes from the same unrounded product.
    """
    scaled_d = output_d * (1 << 16)
    high = scaled_d > product
    low = scaled_d < -product
    volt_d = select(high, v_max, select(low, -v_max, output_d))
    limit_q = select(high | low if is_array(high, low) else (high or low), 0,
                     floor_sqrt(limit_radicand(product, volt_d)))
    volt_q = clamp(output_q, -limit_q, limit_q)
    return volt_d, volt_q, limit_q


def is_held(output, error, limit):
    over = output > limit
    under = output < -limit
    if is_array(output, error, limit):
        return (over & (error > 0)) | (under & (error < 0))
    return (over and error > 0) or (under and error < 0)


def inverse_clarke(alpha, beta):
    shifted = round_half_up(beta * S3, 24)
    half = round_half_up(alpha, 1)
    return alpha, shifted - half, -shifted - half


def min_max_injection(volt_a, volt_b, volt_c):
    offset = -round_half_up(maximum(volt_a, volt_b, volt_c) + minimum(volt_a, volt_b, volt_c), 1)
    return volt_a + offset, volt_b + offset, volt_c + offset


def reciprocal(adc_w, vdc_sample):
    """Normalized DC link, Newton reciprocal and the shift n."""
    floored = maximum(vdc_sample, 1)
    length = bit_length(floored, adc_w)
    shift = adc_w - length
    mantissa = floored << (16 - length)
    index = (mantissa >> 10) & (SEED_COUNT - 1)
    inverse = SEED_TABLE[index] if is_array(index) else SEED[index]
    for _ in range(NEWTON_STEPS):
        product = round_half_up(mantissa * inverse, 15)
        inverse = round_half_up(inverse * ((1 << 25) - product), 24)
    return mantissa, shift, inverse


def compare_scale(adc_w, vdc_sample, period):
    """q, g and n of the modulation."""
    _, shift, inverse = reciprocal(adc_w, vdc_sample)
    scaled = round_half_up(inverse * INVK, 24)
    gain = round_half_up(scaled * period, 16)
    return scaled, gain, shift


def compare_value(volt, gain, shift, period):
    return clamp((period >> 1) + round_half_up(volt * gain, 27 - shift), 0, period)


def min_pulse(value, period, pulse):
    low = (value > 0) & (value < pulse) if is_array(value, period, pulse) else 0 < value < pulse
    value = select(low, select(2 * value < pulse, 0, pulse), value)
    rest = period - value
    high = (rest > 0) & (rest < pulse) if is_array(value, period, pulse) else 0 < rest < pulse
    return select(high, select(2 * rest < pulse, period, period - pulse), value)


# -----------------------------------------------------------------------------
# Update
# -----------------------------------------------------------------------------


def update(adc_w, samples, config, integrators=None):
    """One update from its sample set, copied registers and integrators."""
    integrators = integrators or Integrators()
    period = config.period
    mode = config.mode

    # Sample path and Clarke
    current_a, current_b, current_c = trimmed_currents(adc_w, samples, config)
    alpha, beta = clarke(adc_w, current_a, current_b, current_c)

    # Park pass
    current_d, current_q = rotate(alpha, beta, (-16 * samples.theta) & ADV_ANGLE_MASK)

    # Angle, limit and decoupling
    theta_adv = advanced_angle(samples.theta, samples.omega, config.advance, period,
                               config.double)
    vdc = samples.vdc * (1 << (DATA_FRAC - adc_w))
    limit_product = vdc * config.mod_limit
    v_max = round_half_up(limit_product, 16)
    forward_d, forward_q = feed_forward(samples.omega, config.ld, config.lq, config.psi,
                                        current_d, current_q)
    forward_d = select(config.decouple != 0, forward_d, 0)
    forward_q = select(config.decouple != 0, forward_q, 0)

    # PI controllers
    error_d, pi_d, next_d = pi_axis(config.id_ref, current_d, config.kp_d, config.ki_d,
                                    integrators.d, forward_d)
    error_q, pi_q, next_q = pi_axis(config.iq_ref, current_q, config.kp_q, config.ki_q,
                                    integrators.q, forward_q)
    current_mode = mode == MODE_CURRENT
    output_d = select(current_mode, pi_d, config.vd_ref * (1 << REF_SHIFT))
    output_q = select(current_mode, pi_q, config.vq_ref * (1 << REF_SHIFT))

    # Voltage limit and conditional integration
    volt_d, volt_q, limit_q = voltage_limit(output_d, output_q, v_max, limit_product)
    held_d = is_held(output_d * (1 << 16), error_d, limit_product)
    held_q = is_held(output_q, error_q, limit_q)
    integrator_d = select(current_mode, select(held_d, integrators.d, next_d), integrators.d)
    integrator_q = select(current_mode, select(held_q, integrators.q, next_q), integrators.q)

    # Inverse Park pass and modulation
    volt_alpha, volt_beta = rotate(volt_d, volt_q, theta_adv)
    phases = min_max_injection(*inverse_clarke(volt_alpha, volt_beta))
    scaled, gain, shift = compare_scale(adc_w, samples.vdc, period)
    duties = (config.duty_a, config.duty_b, config.duty_c)
    compares = []
    for volt, duty in zip(phases, duties):
        value = compare_value(volt, gain, shift, period)
        value = select(mode == MODE_DUTY, clamp(duty, 0, period), value)
        compares.append(min_pulse(value, period, config.min_pulse))

    trace = {
        "current_a": current_a, "current_b": current_b, "current_c": current_c,
        "alpha": alpha, "beta": beta, "v_max": v_max, "limit_q": limit_q,
        "forward_d": forward_d, "forward_q": forward_q, "error_d": error_d, "error_q": error_q,
        "output_d": output_d, "output_q": output_q, "held_d": held_d, "held_q": held_q,
        "volt_alpha": volt_alpha, "volt_beta": volt_beta, "volt_a": phases[0],
        "volt_b": phases[1], "volt_c": phases[2], "scaled": scaled, "gain": gain, "shift": shift,
    }
    return Update(
        cmp_a=compares[0], cmp_b=compares[1], cmp_c=compares[2],
        period=period, double=config.double,
        id=current_d, iq=current_q, vd=volt_d, vq=volt_q,
        id_reg=register_value(current_d), iq_reg=register_value(current_q),
        vd_reg=register_value(volt_d), vq_reg=register_value(volt_q),
        vdc=samples.vdc, theta_adv=theta_adv,
        integrators=Integrators(integrator_d, integrator_q),
        trace=trace,
    )


# -----------------------------------------------------------------------------
# Double-precision reference
# -----------------------------------------------------------------------------


def reference(adc_w, samples, config, voltages=None):
    """The update's formulas in double precision without rounding, in pu and counts.

    The trimmed currents are the exact integers of the sample path. The voltage
    vector is taken from VREF as in VOLTAGE mode, or given as datapath values
    (vd, vq) in place of the limit.
    """
    current_a, current_b, current_c = (np.asarray(value, dtype=np.float64)
                                       for value in trimmed_currents(adc_w, samples, config))
    current_unit = 2.0 ** (adc_w - 1)
    alpha = (2.0 * current_a - current_b - current_c) / 3.0 / current_unit
    beta = (current_b - current_c) / math.sqrt(3.0) / current_unit

    # Park by theta
    theta = 2.0 * math.pi * np.asarray(samples.theta, dtype=np.float64) / 2.0 ** ANGLE_W
    current_d = alpha * np.cos(theta) + beta * np.sin(theta)
    current_q = -alpha * np.sin(theta) + beta * np.cos(theta)

    # Advanced angle in turns
    cycles = np.where(np.asarray(config.double) != 0, 1.0, 2.0) * np.asarray(config.period,
                                                                            dtype=np.float64)
    turns = (np.asarray(samples.theta, dtype=np.float64) / 2.0 ** ANGLE_W
             + np.asarray(samples.omega, dtype=np.float64) * 2.0 ** -32
             * np.asarray(config.advance, dtype=np.float64) / 2.0 ** 12 * cycles)

    # Voltage limit
    vdc = np.asarray(samples.vdc, dtype=np.float64) / 2.0 ** adc_w
    v_max = vdc * np.asarray(config.mod_limit, dtype=np.float64) / 2.0 ** 16
    volt_d = np.clip(np.asarray(config.vd_ref, dtype=np.float64) / 2.0 ** 14, -v_max, v_max)
    limit_q = np.sqrt(np.maximum(v_max * v_max - volt_d * volt_d, 0.0))
    volt_q = np.clip(np.asarray(config.vq_ref, dtype=np.float64) / 2.0 ** 14, -limit_q, limit_q)
    if voltages is not None:
        volt_d, volt_q = (np.asarray(value, dtype=np.float64) / 2.0 ** DATA_FRAC
                          for value in voltages)

    # Inverse Park, inverse Clarke and min-max injection
    angle = 2.0 * math.pi * turns
    volt_alpha = volt_d * np.cos(angle) - volt_q * np.sin(angle)
    volt_beta = volt_d * np.sin(angle) + volt_q * np.cos(angle)
    phases = np.stack([volt_alpha,
                       -volt_alpha / 2.0 + volt_beta * math.sqrt(3.0) / 2.0,
                       -volt_alpha / 2.0 - volt_beta * math.sqrt(3.0) / 2.0])
    phases -= (phases.max(axis=0) + phases.min(axis=0)) / 2.0

    period = np.asarray(config.period, dtype=np.float64)
    compares = np.clip(period / 2.0 + phases * period / vdc, 0.0, period)
    return {
        "id": current_d, "iq": current_q, "turns": turns, "v_max": v_max,
        "vd": volt_d, "vq": volt_q, "cmp_a": compares[0], "cmp_b": compares[1],
        "cmp_c": compares[2],
    }
