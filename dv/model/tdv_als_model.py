# =============================================================================
# tdv_als_model.py : adaptation loop reference and closed-loop simulation
# =============================================================================
"""Reference of the Turtledove-DFE adaptation loop.

Alignment, regression, the regularized solve and the sequencer follow the
Turtledove-DFE Adaptation Specification (sections 2 to 5) and are evaluated in
double precision. Coefficients are held either in double precision
(``fixed=False``) or rounded to the 18-bit bank format after every update
(``fixed=True``), and the predistorter runs through ``tdv_model.dpd`` in the
matching mode. The testbench amplifier and observation receiver are mirrored
from their SystemVerilog models.

Samples are complex values in full-scale units (the 16-bit code divided by
2^15) unless a name ends in ``_codes``.

Run as a script to simulate the floating-point closed loop:
``tdv_als_model.py [--fixed] [--rounds N] [--seed S] [key=value ...]``.
"""

import argparse
import math
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tdv_align_model as align_model  # noqa: E402
import tdv_model as tm  # noqa: E402

# =============================================================================
# Constants
# =============================================================================

FULL_SCALE = float(1 << tm.SAMPLE_FRAC)
CODE_MAX = (1 << (tm.SAMPLE_W - 1)) - 1
CODE_MIN = -(1 << (tm.SAMPLE_W - 1))

Y_LEAD = 4
Y_EXTRA = 72
NUM_LAGS = 64
HISTORY = 14
MANTISSA_MAX = (1 << 15) - 1
FRAC_ONE = 1 << 16
MARGIN_ONE = 1 << 11

# Amplifier output is registered once in the amplifier and once in the
# observation receiver, so y lands two cycles after its DAC sample.
OBS_LATENCY = 2


# =============================================================================
# Register settings
# =============================================================================

@dataclass
class AdaptSettings:
    """Adaptation registers as written (interface specification, 7.6)."""

    rounds: int = 8
    iters: int = 1
    damping: int = 0x6000
    lam: int = 0x0010
    epsilon: int = 0x0100
    pivot_min: int = 0x40
    nmse_margin: int = 0xA000
    cap_len: int = 16384
    corr_len: int = 4096
    coarse_delay: int = 16
    clip_limit: int = 0
    knot_min_count: int = 16
    knot_min_occupied: int = 8
    check_reject_limit: int = 2
    settle: int = 0

    @property
    def damping_real(self):
        return self.damping / 32768.0

    @property
    def lam_real(self):
        return self.lam / 65536.0

    @property
    def epsilon_real(self):
        return self.epsilon / 65536.0

    @property
    def pivot_real(self):
        return self.pivot_min / 2.0 ** 32

    def registers(self):
        """Register name and value for every setting."""
        return {
            "ADAPT_ROUNDS": self.rounds,
            "ADAPT_ITERS": self.iters,
            "ADAPT_DAMPING": self.damping,
            "ADAPT_LAMBDA": self.lam,
            "ADAPT_EPSILON": self.epsilon,
            "PIVOT_MIN": self.pivot_min,
            "NMSE_MARGIN": self.nmse_margin,
            "CAP_LEN": self.cap_len,
            "CORR_LEN": self.corr_len,
            "COARSE_DELAY": self.coarse_delay,
            "CLIP_LIMIT": self.clip_limit,
            "KNOT_MIN_COUNT": self.knot_min_count,
            "KNOT_MIN_OCCUPIED": self.knot_min_occupied,
            "CHECK_REJECT_LIMIT": self.check_reject_limit,
            "SETTLE": self.settle,
        }


# =============================================================================
# Testbench amplifier and observation receiver
# =============================================================================

@dataclass
class AmplifierSettings:
    """Settings of the testbench amplifier, with its defaults."""

    in_taps: tuple = (1.0 + 0.0j, 0.08 - 0.04j, -0.02 + 0.015j)
    out_taps: tuple = (1.0 + 0.0j, -0.06 + 0.03j, 0.012 - 0.01j)
    saturation: float = 1.0
    smoothness: float = 2.0
    am_pm_deg: float = 10.0
    delay: float = 9.3
    gain: float = 0.8
    phase_deg: float = 25.0
    noise_db: float = -55.0
    reference_rms: float = 0.2
    seed: int = 1
    cubic: float = 0.0

    @property
    def noise_rms(self):
        return self.reference_rms * 10.0 ** (self.noise_db / 20.0)


def _xorshift(state):
    if state == 0:
        state = 0x2545F491
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state


def seed_state(seed, stream):
    """Initial xorshift state of one testbench model."""
    state = (seed * 0x9E3779B9 + stream * 0x85EBCA6B + 0x12345678) & 0xFFFFFFFF
    for _ in range(4):
        state = _xorshift(state)
    return state


def lagrange_taps(frac):
    """Four-tap Lagrange weights for a delay of frac + 1 samples."""
    position = frac + 1.0
    taps = []
    for k in range(4):
        product = 1.0
        for m in range(4):
            if m != k:
                product *= (position - m) / (k - m)
        taps.append(product)
    return np.array(taps)


def _fir(taps, x):
    out = np.zeros(len(x), dtype=np.complex128)
    for t, tap in enumerate(taps):
        if tap != 0:
            out += tap * tm._delayed(x, t)
    return out


class Amplifier:
    """Python mirror of tdv_tb_amplifier.

    ``run`` takes the DAC samples of consecutive clock cycles (zero where
    ``o_dac_tvalid`` is low) and returns the amplifier output in the cycle
    after each one. Noise comes either from the testbench generator, starting
    from its configured state, or from numpy.
    """

    def __init__(self, settings, rng=None, exact_noise=False):
        self.settings = settings
        self.rng = rng if rng is not None else np.random.default_rng(settings.seed)
        self.exact_noise = exact_noise
        self.noise_state = seed_state(settings.seed, 4)

    def compress(self, u):
        s = self.settings
        if s.cubic:
            return u * (1.0 - s.cubic * np.abs(u) ** 2)
        magnitude = np.abs(u)
        ratio = magnitude / s.saturation
        compress = 1.0 / (1.0 + ratio ** (2.0 * s.smoothness)) ** (1.0 / (2.0 * s.smoothness))
        turn = math.radians(s.am_pm_deg) * ratio * ratio / (1.0 + ratio * ratio)
        return compress * u * np.exp(1j * turn)

    def noiseless(self, dac):
        s = self.settings
        filtered = _fir(np.asarray(s.in_taps, dtype=np.complex128), np.asarray(dac))
        compressed = self.compress(filtered)
        out = _fir(np.asarray(s.out_taps, dtype=np.complex128), compressed)

        # Fractional delay with the testbench's clamps
        whole = int(math.floor(s.delay))
        frac = s.delay - whole
        whole = min(max(whole, 1), 128 - 4)
        delayed = np.zeros(len(out), dtype=np.complex128)
        for k, coef in enumerate(lagrange_taps(frac)):
            delayed += coef * tm._delayed(out, whole - 1 + k)
        return s.gain * np.exp(1j * math.radians(s.phase_deg)) * delayed

    def noise(self, count):
        rms = self.settings.noise_rms
        if rms <= 0.0:
            return np.zeros(count, dtype=np.complex128)
        if not self.exact_noise:
            return rms * np.sqrt(0.5) * (self.rng.standard_normal(count)
                                         + 1j * self.rng.standard_normal(count))
        values = np.empty(count, dtype=np.complex128)
        state = self.noise_state
        for n in range(count):
            state = _xorshift(state)
            radius = rms * math.sqrt(-math.log((state + 0.5) / 4294967296.0))
            state = _xorshift(state)
            angle = 2.0 * math.pi * (state + 0.5) / 4294967296.0
            values[n] = radius * complex(math.cos(angle), math.sin(angle))
        self.noise_state = state
        return values

    def run(self, dac):
        out = self.noiseless(dac)
        return out + self.noise(len(out))


def observe(amp_out):
    """Observation ADC codes and clip flags, as tdv_tb_obs_receiver."""
    def quantize(part):
        scaled = part * FULL_SCALE
        code = np.where(scaled >= 0.0, np.floor(scaled + 0.5), np.ceil(scaled - 0.5))
        clipped = (code >= CODE_MAX) | (code <= CODE_MIN)
        return np.clip(code, CODE_MIN, CODE_MAX).astype(np.int64), clipped

    code_i, clip_i = quantize(amp_out.real)
    code_q, clip_q = quantize(amp_out.imag)
    return code_i, code_q, clip_i | clip_q


def observation_stream(amp, dac):
    """y in each cycle for DAC samples in the same cycles, in full-scale units.

    Also returns the per-cycle clip flags of the ADC.
    """
    code_i, code_q, clipped = observe(amp.run(dac))
    y = (code_i + 1j * code_q) / FULL_SCALE
    return tm._delayed(y, OBS_LATENCY), tm._delayed(clipped, OBS_LATENCY)


# =============================================================================
# Coefficients
# =============================================================================

@dataclass
class Coefs:
    """Working coefficients as complex values, S as a real scale."""

    h_in: np.ndarray = field(default_factory=lambda: _unit_taps())
    knots: np.ndarray = field(default_factory=lambda: np.ones(tm.NUM_KNOTS, dtype=np.complex128))
    h_out: np.ndarray = field(default_factory=lambda: _unit_taps())
    scale: float = 31.0

    @classmethod
    def identity(cls, knot_range=1.0):
        return cls(scale=scale_code(knot_range) / float(1 << tm.KNOT_SCALE_FRAC))

    @classmethod
    def from_bank(cls, bank):
        return cls(bank.h_in_complex(), bank.knots_complex(), bank.h_out_complex(),
                   bank.scale_real())

    def to_bank(self):
        def codes(values):
            parts = np.stack([values.real, values.imag], axis=1)
            return tm.sat(np.round(parts * tm.COEF_ONE).astype(np.int64), tm.COEF_W)
        scale = int(round(self.scale * (1 << tm.KNOT_SCALE_FRAC)))
        return tm.DpdBank(codes(self.h_in), codes(self.knots), codes(self.h_out), scale)

    def quantized(self):
        return Coefs.from_bank(self.to_bank())

    def copy(self):
        return Coefs(self.h_in.copy(), self.knots.copy(), self.h_out.copy(), self.scale)

    def vector(self):
        return np.concatenate([self.h_in, self.knots, self.h_out])


def _unit_taps():
    taps = np.zeros(tm.FIR_TAPS, dtype=np.complex128)
    taps[0] = 1.0
    return taps


def scale_code(knot_range):
    """KNOT_SCALE word for a knot range R, S = 31 / R."""
    return int(round(31.0 / knot_range * (1 << tm.KNOT_SCALE_FRAC)))


def apply_dpd(x, coefs, fixed):
    """DPD output of one bank over a stream with zero history."""
    if fixed:
        bank = coefs.to_bank()
        x_i = np.round(x.real * FULL_SCALE).astype(np.int64)
        x_q = np.round(x.imag * FULL_SCALE).astype(np.int64)
        u_i, u_q = tm.dpd(x_i, x_q, 0, False, [bank], fixed=True)
        return (u_i + 1j * u_q) / FULL_SCALE
    u_i, u_q = tm.dpd(x.real, x.imag, 0, False, [_FloatBank(coefs)], fixed=False)
    return u_i + 1j * u_q


class _FloatBank:
    """Adapter so that tdv_model's floating-point DPD takes unrounded values."""

    def __init__(self, coefs):
        self.coefs = coefs

    def h_in_complex(self):
        return self.coefs.h_in

    def knots_complex(self):
        return self.coefs.knots

    def h_out_complex(self):
        return self.coefs.h_out

    def scale_real(self):
        return self.coefs.scale


# =============================================================================
# Capture and alignment
# =============================================================================

@dataclass
class Capture:
    """One capture: x, u and y_c(k) for k = -4 to CAP_LEN + 67."""

    x: np.ndarray
    u: np.ndarray
    y: np.ndarray
    clipped: int = 0
    bank: int = 0

    @property
    def length(self):
        return len(self.x)

    def y_at(self, index):
        return self.y[np.asarray(index) + Y_LEAD]


@dataclass
class Alignment:
    delay: int
    frac: float
    gain: complex
    z: np.ndarray
    err: float
    pwr: float
    corr: np.ndarray

    @property
    def nmse(self):
        return self.err / self.pwr if self.pwr > 0 else float("inf")

    @property
    def nmse_db(self):
        return 10.0 * math.log10(max(self.nmse, 1e-30))


def farrow_taps(mu):
    """Cubic Lagrange weights h_-1 to h_2 (adaptation specification, 2.4)."""
    return np.array([
        -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
        (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
        -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
        (mu + 1.0) * mu * (mu - 1.0) / 6.0,
    ])


def correlate(capture, corr_len):
    """R(d) for d = -1 to 64 in integer units of the codes, exact."""
    u = np.round(capture.u[:corr_len] * FULL_SCALE)
    y = np.round(capture.y * FULL_SCALE)
    lags = np.arange(-1, NUM_LAGS + 1)
    corr = np.zeros(len(lags), dtype=np.complex128)
    n = np.arange(corr_len)
    for index, lag in enumerate(lags):
        segment = y[n + lag + Y_LEAD]
        corr[index] = np.sum(segment * np.conj(u))
    return lags, corr


def _resampled_error(capture, total):
    """yr, least-squares gain and E at the total delay D (2.4 and 2.5)."""
    whole = int(math.floor(total))
    n = np.arange(capture.length)
    yr = np.zeros(capture.length, dtype=np.complex128)
    for k, tap in zip(range(-1, 3), farrow_taps(total - whole)):
        yr += tap * capture.y_at(n + whole + k)
    gain = np.sum(yr * np.conj(capture.x)) / np.sum(np.abs(capture.x) ** 2)
    return yr, gain, float(np.sum(np.abs(yr / gain - capture.x) ** 2))


def align(capture, corr_len):
    """Section 2.2 to 2.5 in double precision."""
    lags, corr = correlate(capture, corr_len)
    truncated = np.floor(corr.real / 65536.0) + 1j * np.floor(corr.imag / 65536.0)
    power = np.abs(truncated[1:NUM_LAGS + 1]) ** 2
    d0 = int(np.argmax(power))
    a, b, c = np.abs(truncated[d0:d0 + 3])
    denominator = 2.0 * (a - 2.0 * b + c)
    fitted = align_model.quantize_delta((a - c) / denominator if denominator < 0 else 0.0)

    # Vertex refinements on the capture's own error (2.3)
    delta = align_model.refine_delta(lambda total: _resampled_error(capture, total)[2],
                                     d0, fitted)["delta"]

    yr, gain, _ = _resampled_error(capture, d0 + delta)
    z = yr / gain
    err = float(np.sum(np.abs(z - capture.x) ** 2))
    pwr = float(np.sum(np.abs(capture.x) ** 2))
    return Alignment(d0, delta, complex(gain), z, err, pwr, corr)


def align_at(capture, total):
    """Section 2.5 with the delay d0 + delta given as one number."""
    whole = int(math.floor(total))
    mu = total - whole
    n = np.arange(capture.length)
    yr = np.zeros(capture.length, dtype=np.complex128)
    for k, tap in zip(range(-1, 3), farrow_taps(mu)):
        yr += tap * capture.y_at(n + whole + k)
    gain = np.sum(yr * np.conj(capture.x)) / np.sum(np.abs(capture.x) ** 2)
    z = yr / gain
    err = float(np.sum(np.abs(z - capture.x) ** 2))
    pwr = float(np.sum(np.abs(capture.x) ** 2))
    return Alignment(whole, mu, complex(gain), z, err, pwr, None)


def best_delay(capture, around, reach=0.5, step=2.0 ** -10):
    """Delay within reach of around that minimizes the error of section 2.5.

    A grid of step 2^-6 is refined by golden-section search down to step.
    """
    grid = np.arange(around - reach, around + reach + 1e-12, 2.0 ** -6)
    errors = [align_at(capture, value).err for value in grid]
    best = int(np.argmin(errors))
    low = grid[max(best - 1, 0)]
    high = grid[min(best + 1, len(grid) - 1)]
    ratio = (math.sqrt(5.0) - 1.0) / 2.0
    while high - low > step:
        left = high - ratio * (high - low)
        right = low + ratio * (high - low)
        if align_at(capture, left).err < align_at(capture, right).err:
            high = right
        else:
            low = left
    return 0.5 * (low + high)


def nmse_better(err_new, pwr_new, err_prev, pwr_prev, margin):
    """False when the new bank is worse by the sequencer's rule (5.1, step 3).

    Integer E and P from the RTL are compared exactly, as the RTL does, and the
    model's own floating-point E and P in floating point.
    """
    return not err_new * pwr_prev * MARGIN_ONE > err_prev * pwr_new * (MARGIN_ONE + margin)


def margin_db(margin):
    """NMSE_MARGIN as an E/P ratio in dB."""
    return 10.0 * math.log10(1.0 + margin / MARGIN_ONE)


# =============================================================================
# Post-inverse and regression problems
# =============================================================================

PROB_KNOTS = "knots"
PROB_HOUT = "h_out"
PROB_HIN = "h_in"


@dataclass
class PostInverse:
    v: np.ndarray
    segment: np.ndarray
    frac: np.ndarray
    gain: np.ndarray
    w: np.ndarray
    p: np.ndarray


def knot_position(magnitude, scale):
    position = magnitude * scale
    segment = np.floor(position).astype(np.int64)
    frac = position - segment
    top = segment >= tm.NUM_KNOTS - 1
    return np.where(top, tm.NUM_KNOTS - 2, segment), np.where(top, 1.0, frac)


def post_inverse(z, coefs):
    """Post-inverse of section 3.1, in double precision."""
    v = _fir(coefs.h_in, z)
    segment, frac = knot_position(np.abs(v), coefs.scale)
    gain = coefs.knots[segment] * (1.0 - frac) + coefs.knots[segment + 1] * frac
    w = v * gain
    return PostInverse(v, segment, frac, gain, w, _fir(coefs.h_out, w))


def knot_counts(state):
    """Samples that place weight on each knot, over n = 14 to CAP_LEN - 1."""
    segment = state.segment[HISTORY:]
    counts = np.bincount(segment, minlength=tm.NUM_KNOTS)
    counts[1:] += np.bincount(segment, minlength=tm.NUM_KNOTS)[:tm.NUM_KNOTS - 1]
    return counts


def knot_classes(counts, min_count):
    """Trained mask and highest trained knot (section 3.3)."""
    trained = counts >= min_count
    top = int(np.max(np.nonzero(trained)[0])) if np.any(trained) else -1
    return trained, top


def problem_columns(problem, z, coefs, trained=None, exact_clamp=False):
    """Columns phi_j(n) and the residual e(n) over the whole capture."""
    state = post_inverse(z, coefs)
    if problem == PROB_KNOTS:
        length = len(z)
        hats = np.zeros((length, tm.NUM_KNOTS), dtype=np.complex128)
        rows = np.arange(length)
        np.add.at(hats, (rows, state.segment), state.v * (1.0 - state.frac))
        np.add.at(hats, (rows, state.segment + 1), state.v * state.frac)
        columns = np.zeros_like(hats)
        for t, tap in enumerate(coefs.h_out):
            if tap != 0:
                columns[t:] += tap * hats[:length - t]
        columns = columns[:, trained]
    elif problem == PROB_HOUT:
        columns = np.stack([tm._delayed(state.w, t) for t in range(tm.FIR_TAPS)], axis=1)
    else:
        magnitude = np.abs(state.v)
        slope = (coefs.knots[state.segment + 1] - coefs.knots[state.segment]) * coefs.scale
        if exact_clamp:
            slope = np.where(magnitude * coefs.scale >= tm.NUM_KNOTS - 1, 0.0, slope)
        safe = np.where(magnitude > 0, magnitude, 1.0)
        columns = []
        for t in range(tm.FIR_TAPS):
            for unit in (1.0, 1.0j):
                dv = unit * tm._delayed(z, t)
                dw = state.gain * dv + np.where(
                    magnitude > 0, state.v * slope * np.real(np.conj(state.v) * dv) / safe, 0.0)
                columns.append(_fir(coefs.h_out, dw))
        columns = np.stack(columns, axis=1)
    return columns, state


def block_exponent(values):
    """Exponent that puts every part of values in a signed 16-bit mantissa.

    The values are taken in units of 2^-15. Only differences between
    exponents reach the solution.
    """
    peak = float(np.max(np.maximum(np.abs(values.real), np.abs(values.imag)))) * FULL_SCALE
    if peak == 0.0:
        return 0
    exponent = math.ceil(math.log2(peak / MANTISSA_MAX))
    while peak * 2.0 ** -exponent > MANTISSA_MAX:
        exponent += 1
    return exponent


@dataclass
class Solution:
    delta: np.ndarray
    pivot_ratio: float
    rejected: bool
    knot_rejected: bool = False
    trained: np.ndarray = None
    top: int = -1
    unknowns: int = 0
    condition: float = 0.0


def regularized_solve(gram, cross, settings):
    """Section 4 on a mantissa system. Returns (x, pivot ratio, rejected)."""
    diagonal = np.real(np.diag(gram))
    size = len(diagonal)
    regular = gram + settings.lam_real * (
        np.diag(diagonal) + settings.epsilon_real * float(np.mean(diagonal)) * np.eye(size))
    try:
        lower = np.linalg.cholesky(regular)
    except np.linalg.LinAlgError:
        return np.zeros(size, dtype=gram.dtype), 0.0, True
    pivots = np.abs(np.diag(lower)) ** 2
    ratio = float(np.min(pivots) / np.max(pivots)) if np.max(pivots) > 0 else 0.0
    if ratio < settings.pivot_real:
        return np.zeros(size, dtype=gram.dtype), ratio, True
    forward = np.linalg.solve(lower, cross)
    return np.linalg.solve(lower.conj().T, forward), ratio, False


def solve_problem(problem, z, u, coefs, settings, exact_clamp=False):
    """One problem posed for the change from coefs. Returns a Solution."""
    trained, top = None, -1
    if problem == PROB_KNOTS:
        state = post_inverse(z, coefs)
        trained, top = knot_classes(knot_counts(state), settings.knot_min_count)
        if np.count_nonzero(trained) < settings.knot_min_occupied:
            return Solution(np.zeros(0), 0.0, True, True, trained, top)
    columns, state = problem_columns(problem, z, coefs, trained, exact_clamp)
    residual = u - state.p
    columns = columns[HISTORY:]
    residual = residual[HISTORY:]

    # Block floating point
    exponents = np.array([block_exponent(columns[:, j]) for j in range(columns.shape[1])])
    target_exponent = block_exponent(residual)
    scaled = columns * 2.0 ** -exponents[None, :]
    target = residual * 2.0 ** -target_exponent
    gram = scaled.conj().T @ scaled
    cross = scaled.conj().T @ target
    if problem == PROB_HIN:
        gram = np.real(gram)
        cross = np.real(cross)

    x, ratio, rejected = regularized_solve(gram, cross, settings)
    delta = x * 2.0 ** (target_exponent - exponents)
    condition = float(np.linalg.cond(gram)) if gram.size else 0.0
    return Solution(delta, ratio, rejected, False, trained, top, len(delta), condition)


def apply_solution(problem, coefs, solution):
    updated = coefs.copy()
    if problem == PROB_KNOTS:
        updated.knots[solution.trained] += solution.delta
        if solution.top < tm.NUM_KNOTS - 1:
            updated.knots[solution.top + 1:] = updated.knots[solution.top]
    elif problem == PROB_HOUT:
        updated.h_out = updated.h_out + solution.delta
    else:
        updated.h_in = updated.h_in + solution.delta[0::2] + 1j * solution.delta[1::2]
    return updated


def adapt_round(z, u, in_use, settings, fixed, per_problem=True, exact_clamp=False):
    """Steps 4 and 5 of a round. Returns (new coefs or None, log)."""
    working = in_use.copy()
    log = []
    order = (PROB_KNOTS, PROB_HOUT, PROB_HIN)
    if per_problem:
        sequence = [p for p in order for _ in range(settings.iters)]
    else:
        sequence = list(order) * settings.iters
    for problem in sequence:
        solution = solve_problem(problem, z, u, working, settings, exact_clamp)
        log.append((problem, solution))
        if solution.rejected:
            return None, log
        working = apply_solution(problem, working, solution)
        if fixed:
            working = working.quantized()

    # Damping toward the bank in use
    damping = settings.damping_real
    damped = Coefs(in_use.h_in + damping * (working.h_in - in_use.h_in),
                   in_use.knots + damping * (working.knots - in_use.knots),
                   in_use.h_out + damping * (working.h_out - in_use.h_out),
                   in_use.scale)
    if fixed:
        damped = damped.quantized()
    return damped, log


# =============================================================================
# Sequencer
# =============================================================================

EVT_CAPTURE_DONE = "CAPTURE_DONE"
EVT_CAPTURE_REJECT = "CAPTURE_REJECT"
EVT_KNOT_REJECT = "KNOT_REJECT"
EVT_SOLVER_REJECT = "SOLVER_REJECT"
EVT_ROUND_DONE = "ROUND_DONE"
EVT_ROLLBACK = "ROLLBACK"
EVT_ADAPT_DONE = "ADAPT_DONE"
EVT_CHECK_FAILED = "CHECK_FAILED"


@dataclass
class CaptureOutcome:
    """What a capture reported: rejection causes, E, P and the alignment."""

    rejected: bool
    err: float = 0.0
    pwr: float = 0.0
    alignment: Alignment = None
    capture: Capture = None


class Sequencer:
    """Adaptation sequencer of section 5 on two banks.

    ``capture_fn(coefs, bank)`` returns a CaptureOutcome for the bank in
    use. ``round_fn(capture, alignment, coefs)`` returns new coefficients or
    None with a reason. Events are recorded in order.
    """

    def __init__(self, settings, banks, active=0):
        self.settings = settings
        self.banks = [banks[0].copy(), banks[1].copy()]
        self.active = active
        self.previous = 1 - active
        self.unchecked = False
        self.measure = [None, None]
        self.rounds_done = 0
        self.failed_checks = 0
        self.events = []
        self.history = []

    def _switch(self):
        self.previous = self.active
        self.active = 1 - self.active

    def _check(self, capture_fn):
        """Steps 1 to 3. Returns the outcome, or None when the round ended."""
        while True:
            outcome = capture_fn(self.banks[self.active], self.active)
            self.history.append((self.active, outcome))
            if not outcome.rejected:
                self.events.append(EVT_CAPTURE_DONE)
                break
            self.events.append(EVT_CAPTURE_REJECT)
            if not self.unchecked:
                return None
            self.failed_checks += 1
            if self.failed_checks >= self.settings.check_reject_limit:
                self._switch()
                self.unchecked = False
                self.failed_checks = 0
                self.events += [EVT_CHECK_FAILED, EVT_ROLLBACK]
                return None
        self.failed_checks = 0
        self.measure[self.active] = (outcome.err, outcome.pwr)
        if self.unchecked:
            self.unchecked = False
            err_prev, pwr_prev = self.measure[self.previous]
            if not nmse_better(outcome.err, outcome.pwr, err_prev, pwr_prev,
                               self.settings.nmse_margin):
                self._switch()
                self.events.append(EVT_ROLLBACK)
                return None
        return outcome

    def run(self, capture_fn, round_fn, max_rounds=None):
        attempts = 0
        limit = max_rounds if max_rounds is not None else 4 * self.settings.rounds + 8
        while self.rounds_done < self.settings.rounds and attempts < limit:
            attempts += 1
            outcome = self._check(capture_fn)
            if outcome is None:
                continue
            new, reason = round_fn(outcome, self.banks[self.active])
            if new is None:
                self.events.append(reason)
                continue
            shadow = 1 - self.active
            self.banks[shadow] = new
            self._switch()
            self.unchecked = True
            self.rounds_done += 1
            self.events.append(EVT_ROUND_DONE)

        # Final check of the last bank written
        final = self._check(capture_fn) if self.unchecked else None
        self.events.append(EVT_ADAPT_DONE)
        return final


# =============================================================================
# Stimulus
# =============================================================================

@dataclass
class LoopConfig:
    """Closed-loop case: signal, limiter, knots, amplifier and registers."""

    adapt: AdaptSettings = field(default_factory=AdaptSettings)
    amp: AmplifierSettings = field(default_factory=AmplifierSettings)
    size: int = 8192
    occupied: float = 0.42
    rms: float = 0.22
    limiter: float = 0.7
    knot_range: float = 0.75
    fixed: bool = False
    seed: int = 1
    constant_envelope: bool = False
    per_problem: bool = True
    exact_clamp: bool = False
    dac_saturation: bool = False


class Stimulus:
    """OFDM symbols at the input rate, interpolated by eight and limited."""

    def __init__(self, config):
        self.config = config
        self.rng = np.random.default_rng(config.seed)

    def segment(self, length):
        cfg = self.config
        pieces = []
        total = 0
        while total < length + 512:
            if cfg.constant_envelope:
                phase = self.rng.uniform(0, 2 * np.pi, cfg.size)
                codes_i = np.round(cfg.rms * np.cos(np.cumsum(phase * 0.05)) * FULL_SCALE)
                codes_q = np.round(cfg.rms * np.sin(np.cumsum(phase * 0.05)) * FULL_SCALE)
            else:
                codes_i, codes_q, _ = tm.ofdm_symbol(self.rng, cfg.size, cfg.occupied, cfg.rms)
            pieces.append(codes_i / FULL_SCALE + 1j * codes_q / FULL_SCALE)
            total += 8 * cfg.size
        slots = np.concatenate(pieces)
        y_i, y_q = tm.interp(slots.real, slots.imag, fixed=False)
        l_i, l_q = tm.limiter(y_i, y_q, cfg.limiter, False, fixed=False)
        x = l_i + 1j * l_q
        start = 256
        x = x[start:start + length]
        if cfg.fixed:
            x = np.round(x * FULL_SCALE) / FULL_SCALE
        return x


def dac_saturate(u):
    """Each part of u held to the 16-bit DAC code range."""
    return np.clip(u.real, CODE_MIN / FULL_SCALE, CODE_MAX / FULL_SCALE) + 1j * \
        np.clip(u.imag, CODE_MIN / FULL_SCALE, CODE_MAX / FULL_SCALE)


def saturated_count(u):
    """Samples of u with a part at or beyond a limit of the DAC code range."""
    return int(np.count_nonzero((u.real >= CODE_MAX / FULL_SCALE) | (u.real <= CODE_MIN / FULL_SCALE)
                                | (u.imag >= CODE_MAX / FULL_SCALE)
                                | (u.imag <= CODE_MIN / FULL_SCALE)))


def make_capture(x_stream, coefs, amp, settings, fixed, lead=256, saturate=None):
    """Run one bank over a stream and cut a capture out of it.

    The capture starts ``lead`` samples into the stream, so every filter
    history and the observation delay are settled. The fixed-point DPD
    output always saturates at the DAC code range, and the floating-point
    output does so when ``saturate`` is set.
    """
    u_stream = apply_dpd(x_stream, coefs, fixed)
    if fixed or saturate:
        u_stream = dac_saturate(u_stream)
    y_stream, clipped = observation_stream(amp, u_stream)
    length = settings.cap_len
    first = lead + settings.coarse_delay - Y_LEAD
    y = y_stream[first:first + length + Y_EXTRA]
    clip_count = int(np.count_nonzero(clipped[first:first + length + Y_EXTRA]))
    return Capture(x_stream[lead:lead + length], u_stream[lead:lead + length], y, clip_count)


# =============================================================================
# Spectrum
# =============================================================================

def aclr_db(signal, occupied, oversampling=8, segment=4096):
    """Adjacent-channel power over in-channel power, both sides together.

    The channel is the occupied band at the input rate, centred on DC. Each
    adjacent channel has the same width and starts 5% of that width above
    the channel edge, which keeps the window's skirt out of it.
    """
    window = np.blackman(segment)
    psd = np.zeros(segment)
    for start in range(0, len(signal) - segment + 1, segment // 2):
        psd += np.abs(np.fft.fft(signal[start:start + segment] * window)) ** 2
    freq = np.abs(np.fft.fftfreq(segment))
    width = occupied / oversampling
    channel = freq <= width / 2.0
    adjacent = (freq >= 0.55 * width) & (freq <= 1.55 * width)
    return 10.0 * math.log10(np.sum(psd[adjacent]) / np.sum(psd[channel]))


# =============================================================================
# Measurement windows
# =============================================================================

WINDOW = 16384
WINDOW_SETTLE = 64


def delayed(x, delay):
    """x delayed by whole and fractional samples with the amplifier's Lagrange taps."""
    whole = int(math.floor(delay))
    frac = delay - whole
    out = np.zeros(len(x), dtype=np.complex128)
    for k, coef in enumerate(lagrange_taps(frac)):
        out += coef * tm._delayed(np.asarray(x, dtype=np.complex128), whole - 1 + k)
    return out


@dataclass
class WindowFigure:
    nmse_db: float
    aclr_db: float
    gain: complex


def measure_window(out, x, delay, occupied, settle=WINDOW_SETTLE):
    """Output NMSE and ACLR of one window (verification plan, section 2.4).

    out is the amplifier output before the observation noise and x the DPD
    input of the same DAC samples. The first ``settle`` samples only fill
    filter histories and are left out of both figures.
    """
    reference = delayed(x, delay)[settle:]
    observed = np.asarray(out)[settle:]
    power = float(np.sum(np.abs(reference) ** 2))
    gain = complex(np.sum(observed * np.conj(reference)) / power)
    error = float(np.sum(np.abs(observed / gain - reference) ** 2))
    nmse = 10.0 * math.log10(max(error / power, 1e-30))
    return WindowFigure(nmse, aclr_db(observed, occupied), gain)


def dac_stream(x, bank):
    """DAC samples of one bank over x through the fixed-point DPD, zero history."""
    x_i = np.round(x.real * FULL_SCALE).astype(np.int64)
    x_q = np.round(x.imag * FULL_SCALE).astype(np.int64)
    u_i, u_q = tm.dpd(x_i, x_q, 0, False, [bank], fixed=True)
    u = (u_i + 1j * u_q) / FULL_SCALE
    return np.clip(u.real, CODE_MIN / FULL_SCALE, CODE_MAX / FULL_SCALE) + 1j * \
        np.clip(u.imag, CODE_MIN / FULL_SCALE, CODE_MAX / FULL_SCALE)


# =============================================================================
# Closed loop
# =============================================================================

@dataclass
class LoopResult:
    nmse_db: list
    final_nmse_db: float
    events: list
    banks: list
    active: int
    aclr_bypass_db: float
    aclr_final_db: float
    aclr_input_db: float
    bypass_nmse_db: float
    solutions: list


def simulate_loop(config, verbose=False):
    """Closed loop with the model amplifier, from identity banks."""
    settings = config.adapt
    stimulus = Stimulus(config)
    amp = Amplifier(config.amp)
    identity = Coefs.identity(config.knot_range)
    if config.fixed:
        identity = identity.quantized()
    solutions = []
    captures = []

    def capture_fn(coefs, bank):
        x_stream = stimulus.segment(settings.cap_len + 512)
        capture = make_capture(x_stream, coefs, amp, settings, config.fixed,
                               saturate=config.dac_saturation)
        captures.append(capture)
        if capture.clipped > settings.clip_limit:
            return CaptureOutcome(True, capture=capture)
        alignment = align(capture, settings.corr_len)
        if verbose:
            unsaturated = apply_dpd(capture.x, coefs, config.fixed)
            print(f"  capture bank {bank}: E/P {alignment.nmse_db:7.2f} dB, d0 {alignment.delay}"
                  f" delta {alignment.frac:+.4f}, DPD output peak"
                  f" {np.max(np.abs(unsaturated)):.3f}, {saturated_count(capture.u)} samples at full scale")
        return CaptureOutcome(False, alignment.err, alignment.pwr, alignment, capture)

    def round_fn(outcome, coefs):
        new, log = adapt_round(outcome.alignment.z, outcome.capture.u, coefs, settings,
                               config.fixed, config.per_problem, config.exact_clamp)
        solutions.append(log)
        if new is None:
            last = log[-1][1]
            return None, EVT_KNOT_REJECT if last.knot_rejected else EVT_SOLVER_REJECT
        return new, None

    # Bypass reference
    x_stream = stimulus.segment(settings.cap_len + 512)
    bypass = make_capture(x_stream, Coefs.identity(config.knot_range), amp, settings, False)
    bypass_alignment = align(bypass, settings.corr_len)
    aclr_bypass = aclr_db(bypass.y, config.occupied)
    aclr_input = aclr_db(bypass.x, config.occupied)

    sequencer = Sequencer(settings, [identity, identity])
    final = sequencer.run(capture_fn, round_fn)
    nmse = [o.alignment.nmse_db for _, o in sequencer.history if not o.rejected]

    # The figures belong to the bank in use at the end. After a rollback that
    # is the previous bank, so its last accepted capture is used.
    final = next(o for bank, o in reversed(sequencer.history)
                 if bank == sequencer.active and not o.rejected)
    final_db = final.alignment.nmse_db
    aclr_final = aclr_db(final.capture.y, config.occupied)
    return LoopResult(nmse, final_db, sequencer.events, sequencer.banks, sequencer.active,
                      aclr_bypass, aclr_final, aclr_input, bypass_alignment.nmse_db, solutions)


def evaluate_bank(x, coefs, amp_settings, settings, fixed=False, seed=7, saturate=None):
    """E/P of a bank through the model amplifier on the DPD input x.

    x is extended cyclically on both sides so that every filter and the
    observation delay see settled history, and aligned by section 2. The
    error and power are then summed over the interior only, 64 samples in
    from each end, because the Farrow filter smears the joins. The DPD output
    saturates at the DAC code range in fixed point or with ``saturate``.
    """
    lead = 256
    edge = 64
    stream = np.concatenate([x[-lead:], x, x[:lead]])
    amp = Amplifier(replace(amp_settings, seed=seed))
    local = replace(settings, cap_len=len(x))
    capture = make_capture(stream, coefs, amp, local, fixed, lead, saturate)
    alignment = align(capture, min(settings.corr_len, len(x)))
    inner = slice(edge, len(x) - edge)
    alignment.err = float(np.sum(np.abs(alignment.z[inner] - x[inner]) ** 2))
    alignment.pwr = float(np.sum(np.abs(x[inner]) ** 2))
    return alignment


# =============================================================================
# Command line
# =============================================================================

def _parse_overrides(pairs):
    values = {}
    for pair in pairs:
        key, _, text = pair.partition("=")
        values[key] = float(text) if any(c in text for c in ".e") else int(text, 0)
    return values


def config_from(values, fixed=False, seed=1):
    adapt_keys = set(AdaptSettings.__dataclass_fields__)
    amp_keys = set(AmplifierSettings.__dataclass_fields__)
    loop_keys = set(LoopConfig.__dataclass_fields__) - {"adapt", "amp"}
    adapt = AdaptSettings(**{k: int(v) for k, v in values.items() if k in adapt_keys})
    amp = AmplifierSettings(**{k: v for k, v in values.items() if k in amp_keys})
    loop = {k: v for k, v in values.items() if k in loop_keys}
    unknown = set(values) - adapt_keys - amp_keys - loop_keys
    if unknown:
        raise SystemExit(f"unknown settings: {sorted(unknown)}")
    return LoopConfig(adapt=adapt, amp=amp, fixed=fixed, seed=seed, **loop)


def main(argv):
    parser = argparse.ArgumentParser(description="Closed-loop adaptation in the model")
    parser.add_argument("--fixed", action="store_true", help="coefficients in the bank format")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("settings", nargs="*", help="key=value overrides")
    args = parser.parse_args(argv)
    config = config_from(_parse_overrides(args.settings), args.fixed, args.seed)
    if config.amp.reference_rms == AmplifierSettings.reference_rms:
        config.amp.reference_rms = output_rms(config)
    result = simulate_loop(config, verbose=True)
    print(f"events      {' '.join(result.events)}")
    print(f"bypass E/P  {result.bypass_nmse_db:7.2f} dB")
    print(f"final E/P   {result.final_nmse_db:7.2f} dB")
    print(f"ACLR        input {result.aclr_input_db:7.2f} dB, bypass {result.aclr_bypass_db:7.2f} dB,"
          f" final {result.aclr_final_db:7.2f} dB,"
          f" improvement {result.aclr_bypass_db - result.aclr_final_db:5.2f} dB")
    return 0


def output_rms(config):
    """rms of the noiseless amplifier output in bypass, for the noise level."""
    stimulus = Stimulus(replace(config, seed=config.seed + 1000))
    x = stimulus.segment(config.adapt.cap_len)
    amp = Amplifier(replace(config.amp, noise_db=-300.0))
    return float(np.sqrt(np.mean(np.abs(amp.noiseless(x)[64:]) ** 2)))


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
