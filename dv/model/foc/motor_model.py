# =============================================================================
# motor_model.py : PMSM plant and double-precision current loop
# =============================================================================

"""The motor is a permanent-magnet synchronous machine in the rotor (dq)
frame, in the per-unit system of the datasheet: currents in full scales of the
current ADC, voltages in full scales of the DC-link ADC, and time in clk_i
cycles. It turns at a constant electrical speed given in port units (2^-32
turn per cycle), so its angle is an exact integer.

Register values follow from the scaling of the FOC Number Formats:

    X_pu   = omega x LD / 2^24 = (2 pi omega / 2^32) x Ld    so  LD  = 2 pi Ld / 256
    E_pu   = omega x PSI / 2^24 = (2 pi omega / 2^32) x psi  so  PSI = 2 pi psi / 256
    KP     = Kp x 2^12, with Kp = BANDWIDTH x L / N           (pole-zero cancellation)
    KI     = Kp x R x N / L x 2^16 = BANDWIDTH x R x 2^16     (per update)
    ADVANCE = 1.5 x 2^12   a set runs from the next update point for one update
    MOD_LIMIT = 2^16 / sqrt(3)   linear range of min-max injection

with Ld, Lq in pu x cycles, psi in pu per radian per cycle, N cycles per update
and BANDWIDTH the crossover in radians per update at N = NOMINAL_CYCLES. The
time constants are shortened to about 70,000 cycles so that a current step
settles within a few tens of updates of a short test carrier. The ratio
X / R of 3 at the rated speed is that of a traction motor.
"""

import math
from dataclasses import dataclass, field

import numpy as np

TURN = 1 << 32
SQRT3 = math.sqrt(3.0)

# -----------------------------------------------------------------------------
# Motor and loop parameters
# -----------------------------------------------------------------------------

RATED_OMEGA = 30000
NOMINAL_CYCLES = 500
BANDWIDTH = 0.2


@dataclass
class MotorParams:
    resistance: float = 0.04
    ld: float = 1830.0
    lq: float = 2730.0
    psi: float = 6380.0


def register_values(params=None, cycles=NOMINAL_CYCLES, bandwidth=BANDWIDTH):
    """KP_D, KI_D, KP_Q, KI_Q, LD, LQ, PSI, ADVANCE and MOD_LIMIT for a motor."""
    params = params or MotorParams()
    scale = 2.0 * math.pi / 256.0

    def kp(inductance):
        return round(bandwidth * inductance / cycles * 2 ** 12)

    ki = round(bandwidth * params.resistance * 2 ** 16)
    return {
        "KP_D": kp(params.ld), "KI_D": ki, "KP_Q": kp(params.lq), "KI_Q": ki,
        "LD": round(scale * params.ld), "LQ": round(scale * params.lq),
        "PSI": round(scale * params.psi),
        "ADVANCE": round(1.5 * 2 ** 12), "MOD_LIMIT": round(2 ** 16 / SQRT3),
    }


def reactance(omega, register):
    """Reactance or back EMF in pu for a register value at a port speed."""
    return omega * register / 2.0 ** 24


# -----------------------------------------------------------------------------
# Frame transforms
# -----------------------------------------------------------------------------

def clarke(phase_a, phase_b, phase_c):
    return (2.0 * phase_a - phase_b - phase_c) / 3.0, (phase_b - phase_c) / SQRT3


def inverse_clarke(alpha, beta):
    return alpha, -alpha / 2.0 + SQRT3 / 2.0 * beta, -alpha / 2.0 - SQRT3 / 2.0 * beta


def park(alpha, beta, turns):
    angle = 2.0 * math.pi * turns
    cos, sin = math.cos(angle), math.sin(angle)
    return alpha * cos + beta * sin, -alpha * sin + beta * cos


def inverse_park(d, q, turns):
    angle = 2.0 * math.pi * turns
    cos, sin = math.cos(angle), math.sin(angle)
    return d * cos - q * sin, d * sin + q * cos


# -----------------------------------------------------------------------------
# Motor
# -----------------------------------------------------------------------------

class Motor:
    """dq currents at a constant speed, integrated exactly over short steps.

    The angle at cycle t is angle0 + omega x t in units of 2^-32 turn.
    """

    STEP = 32

    def __init__(self, params=None, omega=RATED_OMEGA, angle=0, cycle=0):
        self.params = params or MotorParams()
        self.omega = omega
        self.angle0 = angle - omega * cycle
        self.cycle = cycle
        self.current = np.zeros(2)
        self._steps = {}

    def set_speed(self, omega):
        """New speed from the current cycle on, the angle continuous."""
        angle = self.angle(self.cycle)
        self.omega = omega
        self.angle0 = angle - omega * self.cycle
        self._steps = {}

    def angle(self, cycle):
        return self.angle0 + self.omega * cycle

    def turns(self, cycle):
        return (self.angle(cycle) % TURN) / TURN

    def port_theta(self, cycle):
        return (self.angle(cycle) >> 16) & 0xFFFF

    def _step(self, length):
        """Transition and input matrices of the dq equations over a step."""
        if length not in self._steps:
            p = self.params
            speed = 2.0 * math.pi * self.omega / TURN
            system = np.array([[-p.resistance / p.ld, speed * p.lq / p.ld],
                               [-speed * p.ld / p.lq, -p.resistance / p.lq]])
            values, vectors = np.linalg.eig(system * length)
            transition = np.real(vectors @ np.diag(np.exp(values)) @ np.linalg.inv(vectors))
            integral = np.linalg.solve(system, transition - np.eye(2))
            forcing = np.diag([1.0 / p.ld, 1.0 / p.lq])
            self._steps[length] = (transition, integral @ forcing)
        return self._steps[length]

    def advance(self, legs, cycles):
        """Run for a number of cycles with constant average leg voltages (pu)."""
        alpha, beta = clarke(*legs)
        emf = 2.0 * math.pi * self.omega / TURN * self.params.psi
        count = max(1, math.ceil(cycles / self.STEP))
        start = self.cycle
        done = 0
        for index in range(count):
            length = (cycles * (index + 1)) // count - done
            middle = start + done + length / 2.0
            d, q = park(alpha, beta, (self.angle0 + self.omega * middle) % TURN / TURN)
            transition, gain = self._step(length)
            self.current = transition @ self.current + gain @ np.array([d, q - emf])
            done += length
        self.cycle = start + cycles

    def phase_currents(self):
        alpha, beta = inverse_park(self.current[0], self.current[1], self.turns(self.cycle))
        return inverse_clarke(alpha, beta)


# -----------------------------------------------------------------------------
# Double-precision controller
# -----------------------------------------------------------------------------

@dataclass
class LoopConfig:
    """Register values of one update, as the datasheet scales them."""

    registers: dict
    period: int
    double: int
    min_pulse: int = 0
    decouple: int = 1
    id_ref: int = 0
    iq_ref: int = 0


@dataclass
class LoopResult:
    compares: tuple
    id: float
    iq: float
    vd: float
    vq: float
    held: tuple


@dataclass
class Controller:
    """The update's formulas without rounding; integrators in pu of voltage."""

    integrator: list = field(default_factory=lambda: [0.0, 0.0])

    def clear(self):
        self.integrator = [0.0, 0.0]

    def update(self, phases, vdc, turns, omega, config):
        """One CURRENT-mode update from currents and DC link in pu and the angle in turns."""
        regs = config.registers
        current_d, current_q = park(*clarke(*phases), turns)
        cycles = config.period * (1 if config.double else 2)
        advanced = turns + omega / TURN * regs["ADVANCE"] / 2 ** 12 * cycles
        v_max = vdc * regs["MOD_LIMIT"] / 2 ** 16

        # Feed-forward
        forward_d = forward_q = 0.0
        if config.decouple:
            forward_d = -reactance(omega, regs["LQ"]) * current_q
            forward_q = reactance(omega, regs["LD"]) * current_d + reactance(omega, regs["PSI"])

        # PI with conditional integration, d priority
        outputs, errors, candidates = [], [], []
        axes = ((config.id_ref, current_d, "KP_D", "KI_D", forward_d),
                (config.iq_ref, current_q, "KP_Q", "KI_Q", forward_q))
        for axis, (reference, measured, kp, ki, forward) in enumerate(axes):
            error = reference / 2 ** 14 - measured
            candidate = self.integrator[axis] + error * regs[ki] / 2 ** 16
            outputs.append(error * regs[kp] / 2 ** 12 + candidate + forward)
            errors.append(error)
            candidates.append(candidate)
        volt_d = min(max(outputs[0], -v_max), v_max)
        limit_q = math.sqrt(max(v_max * v_max - volt_d * volt_d, 0.0))
        volt_q = min(max(outputs[1], -limit_q), limit_q)
        held = []
        for axis, limit in enumerate((v_max, limit_q)):
            hold = ((outputs[axis] > limit and errors[axis] > 0)
                    or (outputs[axis] < -limit and errors[axis] < 0))
            if not hold:
                self.integrator[axis] = candidates[axis]
            held.append(hold)

        compares = modulate(volt_d, volt_q, advanced, vdc, config.period, config.min_pulse)
        return LoopResult(compares, current_d, current_q, volt_d, volt_q, tuple(held))


def modulate(volt_d, volt_q, turns, vdc, period, min_pulse=0):
    """Real compare values of the three legs for a dq voltage in pu."""
    phases = inverse_clarke(*inverse_park(volt_d, volt_q, turns))
    offset = -(max(phases) + min(phases)) / 2.0
    result = []
    for phase in phases:
        value = min(max(period / 2.0 + (phase + offset) * period / vdc, 0.0), float(period))
        result.append(apply_min_pulse(value, period, min_pulse))
    return tuple(result)


def apply_min_pulse(value, period, pulse):
    if 0 < value < pulse:
        value = 0.0 if 2 * value < pulse else float(pulse)
    rest = period - value
    if 0 < rest < pulse:
        value = float(period) if 2 * rest < pulse else float(period - pulse)
    return value
