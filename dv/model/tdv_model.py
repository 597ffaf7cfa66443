# =============================================================================
# tdv_model.py : transaction-level reference model of the transmit path
# =============================================================================
"""Reference model of the Turtledove-DFE transmit path.

Every function has a fixed-point mode (``fixed=True``), bit-exact to the
Turtledove-DFE Datapath Specification, and a floating-point mode
(``fixed=False``) that evaluates the same equations in double precision with
no rounding or saturation.

Fixed-point samples are integer codes (16-bit I and Q with 15 fraction bits).
Floating-point samples are real values in full-scale units, which is the code
divided by 2^15 (see ``to_real``). Coefficients are always held as integer
codes in their own formats and converted for the floating-point mode.
"""

import math
from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Formats
# =============================================================================

SAMPLE_W = 16
SAMPLE_FRAC = 15
KERNEL_W = 16
KERNEL_FRAC = 14
COEF_W = 18
COEF_FRAC = 16
DPD_INT_W = 18
MAG_W = 18
KNOT_SCALE_W = 20
KNOT_SCALE_FRAC = 12
HB_COEF_FRAC = 17
LIM_ONE = 1 << 15

FIR_TAPS = 8
NUM_KNOTS = 32
BANK_WORDS = 97
BANK_HIN_BASE = 0
BANK_KNOT_BASE = 16
BANK_HOUT_BASE = 80
BANK_SCALE_IDX = 96
COEF_ONE = 1 << COEF_FRAC
KNOT_SCALE_RESET = 31 << KNOT_SCALE_FRAC

# Half-band odd-phase coefficients, first half only
HALFBAND_HALF = (
    (-6, 16, -35, 69, -125, 211, -339, 522, -776, 1121,
     -1580, 2186, -2982, 4034, -5453, 7443, -10443, 15603, -27150, 83220),
    (196, -1482, 6139, -19646, 80329),
    (1764, -13448, 77220),
)

# Limiter window w(k) for k = 0 to 7
LIMITER_WINDOW_HALF = (32768, 31521, 27969, 22654, 16384, 10114, 4799, 1247)
LIMITER_SPAN = 7


def halfband_taps(stage):
    """Full symmetric odd-phase coefficient set of a stage (0, 1 or 2)."""
    half = list(HALFBAND_HALF[stage])
    return half + half[::-1]


def halfband_delay(stage):
    """Delay D of the direct path of a stage, in input samples."""
    return len(HALFBAND_HALF[stage]) - 1


def limiter_window():
    """Window w(k) for k = -7 to 7."""
    half = list(LIMITER_WINDOW_HALF)
    return half[:0:-1] + half


# Direct image of input-rate sample m is output sample 8 m + INTERP_IMAGE_OFFSET
INTERP_IMAGE_OFFSET = 8 * halfband_delay(0) + 4 * halfband_delay(1) + 2 * halfband_delay(2) + 7

# Slots of history, rounded up, that one interpolator output depends on
INTERP_REACH = (8 * len(halfband_taps(0)) + 4 * len(halfband_taps(1)) + 2 * len(halfband_taps(2)) + 7) // 8


# =============================================================================
# Integer operators
# =============================================================================

def rnd(a, s):
    """Round half up by an arithmetic shift, for ints or int64 arrays."""
    if s == 0:
        return a
    return (a + (1 << (s - 1))) >> s


def sat(a, width):
    """Clamp to the signed width-bit range."""
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(a, np.ndarray):
        return np.clip(a, low, high)
    return min(max(a, low), high)


def isqrt(a):
    """floor(sqrt(a)) of a non-negative int or int64 array below 2^52."""
    if not isinstance(a, np.ndarray):
        return math.isqrt(int(a))
    a = a.astype(np.int64)
    if a.size and (a.min() < 0 or a.max() >= (1 << 52)):
        raise ValueError("isqrt operand out of range")
    root = np.sqrt(a.astype(np.float64)).astype(np.int64)

    # Correct the float estimate by one either way
    for _ in range(2):
        root = root - (root * root > a)
        root = root + ((root + 1) * (root + 1) <= a)
    return root


def div(a, b):
    """floor(a / b) for non-negative a and positive b."""
    if isinstance(a, np.ndarray) or isinstance(b, np.ndarray):
        return np.floor_divide(a, b)
    return a // b


def to_real(code, frac=SAMPLE_FRAC):
    """Integer code to real value."""
    return np.asarray(code, dtype=np.float64) / float(1 << frac)


def to_signed(value, width):
    """Reinterpret the low width bits of value as two's complement."""
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


def pack_sample(i, q):
    """Pack one I, Q pair into the 32-bit port word."""
    return ((int(q) & 0xFFFF) << 16) | (int(i) & 0xFFFF)


def unpack_sample(word):
    """Split a 32-bit port word into signed I and Q."""
    return to_signed(word & 0xFFFF, 16), to_signed((word >> 16) & 0xFFFF, 16)


def unpack_words(words):
    """Signed I and Q of an array of 32-bit port words, as 16-bit views."""
    halves = np.ascontiguousarray(words, dtype="<u4").view("<i2")
    return halves[0::2], halves[1::2]


def nmse_db(ref, test):
    """NMSE of test against ref in dB.

    Each argument is a complex array or a pair of real arrays (I, Q).
    """
    ref = _as_complex(ref)
    test = _as_complex(test)
    error = np.sum(np.abs(test - ref) ** 2)
    power = np.sum(np.abs(ref) ** 2)
    if power == 0:
        return 0.0 if error == 0 else float("inf")
    if error == 0:
        return float("-inf")
    return float(10.0 * np.log10(error / power))


def _as_complex(value):
    if isinstance(value, tuple) and len(value) == 2:
        return np.asarray(value[0], dtype=np.float64) + 1j * np.asarray(value[1], dtype=np.float64)
    return np.asarray(value, dtype=np.complex128)


def _delayed(x, t):
    """x(n - t) with zero history, same length as x."""
    if t == 0:
        return x
    out = np.zeros_like(x)
    if t < len(x):
        out[t:] = x[:len(x) - t]
    return out


def _int_array(x):
    array = np.asarray(x)
    if array.dtype.kind not in "iu":
        if not np.all(np.equal(np.mod(array, 1), 0)):
            raise ValueError("fixed-point input must hold integer codes")
    return array.astype(np.int64)


def _per_sample(value, length, dtype):
    array = np.asarray(value, dtype=dtype)
    if array.ndim == 0:
        return np.full(length, array, dtype=dtype)
    if len(array) != length:
        raise ValueError("per-sample array length differs from the samples")
    return array


# =============================================================================
# DPD coefficient bank
# =============================================================================

@dataclass
class DpdBank:
    """One DPD coefficient bank as integer codes.

    ``h_in``, ``knots`` and ``h_out`` are int64 arrays of shape (taps, 2), with
    column 0 the I part and column 1 the Q part of each complex coefficient,
    signed 18-bit with 16 fraction bits. ``knot_scale`` is S = 31 / R as an
    unsigned 20-bit int with 12 fraction bits.
    """

    h_in: np.ndarray = field(default_factory=lambda: _identity_taps())
    knots: np.ndarray = field(default_factory=lambda: _unity_knots())
    h_out: np.ndarray = field(default_factory=lambda: _identity_taps())
    knot_scale: int = KNOT_SCALE_RESET

    def __post_init__(self):
        self.h_in = np.asarray(self.h_in, dtype=np.int64).reshape(FIR_TAPS, 2)
        self.knots = np.asarray(self.knots, dtype=np.int64).reshape(NUM_KNOTS, 2)
        self.h_out = np.asarray(self.h_out, dtype=np.int64).reshape(FIR_TAPS, 2)
        self.knot_scale = int(self.knot_scale)
        self.check()

    # Construction
    @classmethod
    def identity(cls, knot_scale=KNOT_SCALE_RESET):
        return cls(_identity_taps(), _unity_knots(), _identity_taps(), knot_scale)

    @classmethod
    def random(cls, rng, tap_spread=0.1, knot_spread=0.2, range_low=0.6,
               range_high=1.5, full_range=False):
        """A random bank inside the formats.

        By default the filters are near identity (tap 0 near one, later taps
        falling off), the knots follow a smooth random gain curve near one and
        the knot range R is uniform in [range_low, range_high]. With
        ``full_range`` every coefficient and the scale are uniform over their
        whole format.
        """
        low = -(1 << (COEF_W - 1))
        high = (1 << (COEF_W - 1)) - 1
        if full_range:
            h_in = rng.integers(low, high + 1, size=(FIR_TAPS, 2))
            knots = rng.integers(low, high + 1, size=(NUM_KNOTS, 2))
            h_out = rng.integers(low, high + 1, size=(FIR_TAPS, 2))
            scale = int(rng.integers(0, 1 << KNOT_SCALE_W))
            return cls(h_in, knots, h_out, scale)

        def taps():
            decay = 1.0 / (1.0 + np.arange(FIR_TAPS))[:, None]
            values = tap_spread * decay * rng.uniform(-1.0, 1.0, size=(FIR_TAPS, 2))
            values[0, 0] += 1.0
            return _quantize_coef(values)

        walk = np.cumsum(rng.uniform(-1.0, 1.0, size=(NUM_KNOTS, 2)), axis=0)
        walk /= max(1.0, float(np.max(np.abs(walk))))
        curve = knot_spread * walk
        curve[:, 0] += 1.0
        knot_range = rng.uniform(range_low, range_high)
        scale = int(round(31.0 / knot_range * (1 << KNOT_SCALE_FRAC)))
        scale = min(scale, (1 << KNOT_SCALE_W) - 1)
        return cls(taps(), _quantize_coef(curve), taps(), scale)

    # Register words
    def to_words(self):
        """The 97 bank window words as written (fields zero-extended)."""
        mask = (1 << COEF_W) - 1
        words = []
        for part in (self.h_in, self.knots, self.h_out):
            for tap in part:
                words.append(int(tap[0]) & mask)
                words.append(int(tap[1]) & mask)
        words.append(self.knot_scale & ((1 << KNOT_SCALE_W) - 1))
        return words

    def to_read_words(self):
        """The 97 words as read back (coefficients sign-extended)."""
        words = self.to_words()
        for index in range(BANK_SCALE_IDX):
            words[index] = to_signed(words[index], COEF_W) & 0xFFFFFFFF
        return words

    @classmethod
    def from_words(cls, words):
        """Bank from 97 window words, either written or read form."""
        if len(words) != BANK_WORDS:
            raise ValueError("a bank has 97 words")
        coef = [to_signed(int(word), COEF_W) for word in words[:BANK_SCALE_IDX]]
        pairs = np.array(coef, dtype=np.int64).reshape(-1, 2)
        scale = int(words[BANK_SCALE_IDX]) & ((1 << KNOT_SCALE_W) - 1)
        return cls(pairs[0:8], pairs[8:40], pairs[40:48], scale)

    def write_word(self, index, value):
        """Apply one window write (bits above the field are ignored)."""
        if index == BANK_SCALE_IDX:
            self.knot_scale = int(value) & ((1 << KNOT_SCALE_W) - 1)
            return
        coef = to_signed(int(value), COEF_W)
        if index < BANK_KNOT_BASE:
            self.h_in[index // 2, index % 2] = coef
        elif index < BANK_HOUT_BASE:
            offset = index - BANK_KNOT_BASE
            self.knots[offset // 2, offset % 2] = coef
        else:
            offset = index - BANK_HOUT_BASE
            self.h_out[offset // 2, offset % 2] = coef

    def read_word(self, index):
        return self.to_read_words()[index]

    def copy(self):
        return DpdBank(self.h_in.copy(), self.knots.copy(), self.h_out.copy(), self.knot_scale)

    # Real-valued views for the floating-point mode
    def h_in_complex(self):
        return (self.h_in[:, 0] + 1j * self.h_in[:, 1]) / COEF_ONE

    def knots_complex(self):
        return (self.knots[:, 0] + 1j * self.knots[:, 1]) / COEF_ONE

    def h_out_complex(self):
        return (self.h_out[:, 0] + 1j * self.h_out[:, 1]) / COEF_ONE

    def scale_real(self):
        return self.knot_scale / float(1 << KNOT_SCALE_FRAC)

    def check(self):
        low = -(1 << (COEF_W - 1))
        high = (1 << (COEF_W - 1)) - 1
        for name in ("h_in", "knots", "h_out"):
            values = getattr(self, name)
            if values.min() < low or values.max() > high:
                raise ValueError(f"{name} outside the 18-bit coefficient format")
        if not 0 <= self.knot_scale < (1 << KNOT_SCALE_W):
            raise ValueError("knot scale outside the 20-bit format")


def _identity_taps():
    taps = np.zeros((FIR_TAPS, 2), dtype=np.int64)
    taps[0, 0] = COEF_ONE
    return taps


def _unity_knots():
    knots = np.zeros((NUM_KNOTS, 2), dtype=np.int64)
    knots[:, 0] = COEF_ONE
    return knots


def _quantize_coef(values):
    codes = np.round(np.asarray(values) * COEF_ONE).astype(np.int64)
    return sat(codes, COEF_W)


# =============================================================================
# Predistorter
# =============================================================================

def dpd(x_i, x_q, bank_sel, bypass, banks, fixed=True):
    """Wiener-Hammerstein DPD, one output per input sample.

    ``bank_sel`` and ``bypass`` are per-sample arrays or scalars, and
    ``bank_sel`` indexes ``banks``, a list of DpdBank. Two entries are the
    two hardware banks. A longer list can hold successive contents of the
    banks over a stream, one entry per content. Histories start at zero and
    always hold the x and w of every sample, whatever its mode. Returns
    (u_i, u_q).
    """
    if fixed:
        x_i = _int_array(x_i)
        x_q = _int_array(x_q)
    else:
        x_i = np.asarray(x_i, dtype=np.float64)
        x_q = np.asarray(x_q, dtype=np.float64)
    length = len(x_i)
    bank_sel = _per_sample(bank_sel, length, np.int64)
    bypass = _per_sample(bypass, length, bool)
    if fixed:
        return _dpd_fixed(x_i, x_q, bank_sel, bypass, banks)
    return _dpd_float(x_i, x_q, bank_sel, bypass, banks)


def dpd_input_filter(x_i, x_q, bank):
    """v = sat(rnd(h_in * x, 16), 18) for one bank over the whole stream."""
    acc_i = np.zeros(len(x_i), dtype=np.int64)
    acc_q = np.zeros(len(x_i), dtype=np.int64)
    for t in range(FIR_TAPS):
        h_i, h_q = int(bank.h_in[t, 0]), int(bank.h_in[t, 1])
        d_i = _delayed(x_i, t)
        d_q = _delayed(x_q, t)
        acc_i += h_i * d_i - h_q * d_q
        acc_q += h_i * d_q + h_q * d_i
    return sat(rnd(acc_i, COEF_FRAC), DPD_INT_W), sat(rnd(acc_q, COEF_FRAC), DPD_INT_W)


def dpd_knot_position(r, knot_scale):
    """Segment index s and 16-bit fraction f from r and S."""
    product = r.astype(np.int64) * int(knot_scale)
    segment = product >> 27
    fraction = (product >> 11) & 0xFFFF
    top = segment >= NUM_KNOTS - 1
    segment = np.where(top, NUM_KNOTS - 2, segment)
    fraction = np.where(top, 1 << 16, fraction)
    return segment, fraction


def dpd_gain(v_i, v_q, bank):
    """Magnitude, knot position and interpolated gain G for one bank."""
    r = isqrt(v_i * v_i + v_q * v_q)
    segment, fraction = dpd_knot_position(r, bank.knot_scale)
    low_i = bank.knots[segment, 0]
    low_q = bank.knots[segment, 1]
    delta_i = bank.knots[segment + 1, 0] - low_i
    delta_q = bank.knots[segment + 1, 1] - low_q
    gain_i = low_i + rnd(delta_i * fraction, 16)
    gain_q = low_q + rnd(delta_q * fraction, 16)
    return r, segment, fraction, gain_i, gain_q


def _dpd_fixed(x_i, x_q, bank_sel, bypass, banks):
    # Input filter and gain, both banks
    v_i = np.zeros(len(x_i), dtype=np.int64)
    v_q = np.zeros(len(x_i), dtype=np.int64)
    w_i = np.zeros(len(x_i), dtype=np.int64)
    w_q = np.zeros(len(x_i), dtype=np.int64)
    for index, bank in enumerate(banks):
        select = bank_sel == index
        if not np.any(select):
            continue
        bank_v_i, bank_v_q = dpd_input_filter(x_i, x_q, bank)
        _, _, _, gain_i, gain_q = dpd_gain(bank_v_i, bank_v_q, bank)
        prod_i = bank_v_i * gain_i - bank_v_q * gain_q
        prod_q = bank_v_i * gain_q + bank_v_q * gain_i
        v_i = np.where(select, bank_v_i, v_i)
        v_q = np.where(select, bank_v_q, v_q)
        w_i = np.where(select, sat(rnd(prod_i, COEF_FRAC), DPD_INT_W), w_i)
        w_q = np.where(select, sat(rnd(prod_q, COEF_FRAC), DPD_INT_W), w_q)

    # Output filter over the mixed w history
    u_i = np.zeros(len(x_i), dtype=np.int64)
    u_q = np.zeros(len(x_i), dtype=np.int64)
    for index, bank in enumerate(banks):
        select = bank_sel == index
        if not np.any(select):
            continue
        acc_i = np.zeros(len(x_i), dtype=np.int64)
        acc_q = np.zeros(len(x_i), dtype=np.int64)
        for t in range(FIR_TAPS):
            h_i, h_q = int(bank.h_out[t, 0]), int(bank.h_out[t, 1])
            d_i = _delayed(w_i, t)
            d_q = _delayed(w_q, t)
            acc_i += h_i * d_i - h_q * d_q
            acc_q += h_i * d_q + h_q * d_i
        u_i = np.where(select, sat(rnd(acc_i, COEF_FRAC), SAMPLE_W), u_i)
        u_q = np.where(select, sat(rnd(acc_q, COEF_FRAC), SAMPLE_W), u_q)

    # Bypass
    u_i = np.where(bypass, x_i, u_i)
    u_q = np.where(bypass, x_q, u_q)
    return u_i, u_q


def _dpd_float(x_i, x_q, bank_sel, bypass, banks):
    x = x_i + 1j * x_q
    w = np.zeros(len(x), dtype=np.complex128)
    for index, bank in enumerate(banks):
        select = bank_sel == index
        if not np.any(select):
            continue
        h_in = bank.h_in_complex()
        v = np.zeros(len(x), dtype=np.complex128)
        for t in range(FIR_TAPS):
            v += h_in[t] * _delayed(x, t)
        position = np.abs(v) * bank.scale_real()
        segment = np.floor(position).astype(np.int64)
        fraction = position - segment
        top = segment >= NUM_KNOTS - 1
        segment = np.where(top, NUM_KNOTS - 2, segment)
        fraction = np.where(top, 1.0, fraction)
        knots = bank.knots_complex()
        gain = knots[segment] + (knots[segment + 1] - knots[segment]) * fraction
        w = np.where(select, v * gain, w)

    u = np.zeros(len(x), dtype=np.complex128)
    for index, bank in enumerate(banks):
        select = bank_sel == index
        if not np.any(select):
            continue
        h_out = bank.h_out_complex()
        acc = np.zeros(len(x), dtype=np.complex128)
        for t in range(FIR_TAPS):
            acc += h_out[t] * _delayed(w, t)
        u = np.where(select, acc, u)

    u = np.where(bypass, x, u)
    return u.real.copy(), u.imag.copy()


# =============================================================================
# Interpolator
# =============================================================================

def halfband(x, stage, fixed=True):
    """One half-band stage on a real stream, output twice as long."""
    taps = halfband_taps(stage)
    delay = halfband_delay(stage)
    if fixed:
        x = _int_array(x)
        acc = np.zeros(len(x), dtype=np.int64)
        for j, coef in enumerate(taps):
            acc += coef * _delayed(x, j)
        filtered = sat(rnd(acc, HB_COEF_FRAC), SAMPLE_W)
        out = np.zeros(2 * len(x), dtype=np.int64)
    else:
        x = np.asarray(x, dtype=np.float64)
        filtered = np.zeros(len(x), dtype=np.float64)
        for j, coef in enumerate(taps):
            filtered += (coef / float(1 << HB_COEF_FRAC)) * _delayed(x, j)
        out = np.zeros(2 * len(x), dtype=np.float64)
    out[0::2] = filtered
    out[1::2] = _delayed(x, delay)
    return out


def interp_marked(x_i, x_q, marker, fixed=True):
    """8x interpolation with a marker carried to each direct image.

    Returns (y_i, y_q, y_marker), eight output samples per input sample.
    """
    y_i, y_q = x_i, x_q
    y_marker = np.asarray(marker, dtype=bool)
    for stage in range(3):
        y_i = halfband(y_i, stage, fixed)
        y_q = halfband(y_q, stage, fixed)
        carried = np.zeros(2 * len(y_marker), dtype=bool)
        carried[1::2] = _delayed(y_marker, halfband_delay(stage))
        y_marker = carried
    return y_i, y_q, y_marker


def interp(x_i, x_q, fixed=True):
    """8x interpolation by the three half-band stages, zero history."""
    y_i, y_q, _ = interp_marked(x_i, x_q, np.zeros(len(x_i), dtype=bool), fixed)
    return y_i, y_q


# =============================================================================
# Peak limiter
# =============================================================================

def limiter(x_i, x_q, clip, bypass, fixed=True):
    """Windowed peak limiter with per-sample clip level and bypass.

    In the fixed-point mode clip is the LIM_CLIP code. In the floating-point
    mode clip is a real magnitude in full-scale units. Samples before the
    first and after the last are taken as zero.
    """
    length = len(x_i)
    bypass = _per_sample(bypass, length, bool)
    window = limiter_window()
    if fixed:
        x_i = _int_array(x_i)
        x_q = _int_array(x_q)
        clip = _per_sample(clip, length, np.int64)
        r = isqrt(x_i * x_i + x_q * x_q)
        over = r > clip
        gain = np.where(over, div(clip << 15, np.maximum(r, 1)), LIM_ONE)
        reduction = LIM_ONE - gain
        weighted = _window_max(reduction, window, lambda a, w: (a * w) >> 15)
        scale = LIM_ONE - weighted
        y_i = rnd(x_i * scale, 15)
        y_q = rnd(x_q * scale, 15)
    else:
        x_i = np.asarray(x_i, dtype=np.float64)
        x_q = np.asarray(x_q, dtype=np.float64)
        clip = _per_sample(clip, length, np.float64)
        r = np.hypot(x_i, x_q)
        over = r > clip
        gain = np.where(over, clip / np.where(over, r, 1.0), 1.0)
        reduction = 1.0 - gain
        weighted = _window_max(reduction, window, lambda a, w: a * (w / float(LIM_ONE)))
        scale = 1.0 - weighted
        y_i = x_i * scale
        y_q = x_q * scale
    y_i = np.where(bypass, x_i, y_i)
    y_q = np.where(bypass, x_q, y_q)
    return y_i, y_q


def _window_max(reduction, window, weight):
    """max over k of weight(a(n + k), w(k)), zero outside the stream."""
    best = np.zeros_like(reduction)
    length = len(reduction)
    for k in range(-LIMITER_SPAN, LIMITER_SPAN + 1):
        shifted = np.zeros_like(reduction)
        if k >= 0:
            shifted[:length - k] = reduction[k:]
        else:
            shifted[-k:] = reduction[:length + k]
        best = np.maximum(best, weight(shifted, window[k + LIMITER_SPAN]))
    return best


# =============================================================================
# Tone reservation
# =============================================================================

TR_EXIT_COUNT = 0
TR_EXIT_CLEAR = 1
TR_EXIT_DEADLINE = 2
TR_EXIT_SKIPPED = 3


def tone_reservation(x_i, x_q, kernel_i, kernel_q, passes, clip, step_gain, fixed=True):
    """TR passes on one symbol with its kernel, no deadline.

    In the fixed-point mode the samples are 16-bit codes, the kernel is Q2.14
    codes, clip is TR_CLIP and step_gain is TR_CFG.STEP_GAIN. In the
    floating-point mode all are real values (clip and step gain in their own
    units, kernel with p(0) = 1). Returns (y_i, y_q, stats) with stats a dict
    of passes, exit, peak_before and peak_after (fixed-point peaks are
    floor(sqrt(I^2 + Q^2)) codes), plus the peak indices and steps used and
    the count of saturated sample updates.
    """
    n = len(x_i)
    if fixed:
        y_i = _int_array(x_i).copy()
        y_q = _int_array(x_q).copy()
        kernel_i = _int_array(kernel_i)
        kernel_q = _int_array(kernel_q)
    else:
        y_i = np.asarray(x_i, dtype=np.float64).copy()
        y_q = np.asarray(x_q, dtype=np.float64).copy()
        kernel_i = np.asarray(kernel_i, dtype=np.float64)
        kernel_q = np.asarray(kernel_q, dtype=np.float64)
    index = np.arange(n)
    power = y_i * y_i + y_q * y_q
    peak = int(np.argmax(power))
    stats = {"passes": 0, "exit": TR_EXIT_COUNT, "peaks": [], "steps": [], "saturated": 0}
    stats["peak_before"] = isqrt(int(power[peak])) if fixed else math.sqrt(power[peak])

    for _ in range(passes):
        peak_i, peak_q = y_i[peak], y_q[peak]

        # Early exit on the rounded-down magnitude, not on the power, so a
        # peak with A^2 < P < (A + 1)^2 also ends the symbol.
        root = isqrt(int(power[peak])) if fixed else math.sqrt(power[peak])
        if root <= clip:
            stats["exit"] = TR_EXIT_CLEAR
            break

        # Step from the excess over the clip level
        if fixed:
            ratio = div(int(clip) << 15, root)
            gain = rnd(int(step_gain) * ((1 << 15) - ratio), 15)
            step_i = rnd(gain * int(peak_i), 15)
            step_q = rnd(gain * int(peak_q), 15)
        else:
            gain = step_gain * (1.0 - clip / math.sqrt(power[peak]))
            step_i, step_q = gain * peak_i, gain * peak_q
        stats["peaks"].append(peak)
        stats["steps"].append((step_i, step_q))

        # Kernel subtraction, circular over the symbol
        shifted = (index - peak) % n
        p_i, p_q = kernel_i[shifted], kernel_q[shifted]
        if fixed:
            wide_i = y_i - rnd(step_i * p_i - step_q * p_q, KERNEL_FRAC)
            wide_q = y_q - rnd(step_i * p_q + step_q * p_i, KERNEL_FRAC)
            y_i = sat(wide_i, SAMPLE_W)
            y_q = sat(wide_q, SAMPLE_W)
            stats["saturated"] += int(np.count_nonzero((y_i != wide_i) | (y_q != wide_q)))
        else:
            y_i = y_i - (step_i * p_i - step_q * p_q)
            y_q = y_q - (step_i * p_q + step_q * p_i)
        stats["passes"] += 1
        power = y_i * y_i + y_q * y_q
        peak = int(np.argmax(power))

    stats["peak_after"] = isqrt(int(power[peak])) if fixed else math.sqrt(power[peak])
    return y_i, y_q, stats


def reserved_tones(rng, carriers, fraction=0.01):
    """A sorted random subset of the given carriers, at least one tone."""
    carriers = np.asarray(carriers, dtype=np.int64)
    count = max(1, int(round(fraction * len(carriers))))
    return np.sort(rng.choice(carriers, size=count, replace=False))


def tr_kernel(n, reserved, fixed=True):
    """Kernel p(n) of a reserved-tone set, with p(0) = 1.

    p is the inverse DFT of the indicator of the set, scaled so that p(0) is
    exactly one. The fixed-point mode returns Q2.14 codes (I, Q), the
    floating-point mode the exact kernel as real arrays.
    """
    reserved = np.asarray(reserved, dtype=np.int64) % n
    if len(np.unique(reserved)) != len(reserved) or not len(reserved):
        raise ValueError("a reserved set holds distinct tones, at least one")
    indicator = np.zeros(n, dtype=np.complex128)
    indicator[reserved] = 1.0
    kernel = np.fft.ifft(indicator) * (n / len(reserved))
    if not fixed:
        return kernel.real.copy(), kernel.imag.copy()
    scale = float(1 << KERNEL_FRAC)
    codes_i = sat(np.round(kernel.real * scale).astype(np.int64), KERNEL_W)
    codes_q = sat(np.round(kernel.imag * scale).astype(np.int64), KERNEL_W)
    return codes_i, codes_q


def tr_error_bound(steps):
    """Bound delta of section 2.3 on the sample error, in full-scale units.

    steps holds the fixed-point (c_I, c_Q) codes of every pass run.
    """
    total = 0.0
    for step_i, step_q in steps:
        magnitude = math.hypot(int(step_i), int(step_q)) / float(1 << SAMPLE_FRAC)
        total += math.sqrt(2.0) * (magnitude * 2.0 ** -15 + 2.0 ** -16)
    return total


def papr_at_ccdf(symbols, probability=1e-3):
    """PAPR in dB exceeded by the given fraction of samples.

    Each symbol is a complex array and is normalized to its own mean power.
    """
    ratios = []
    for samples in symbols:
        power = np.abs(np.asarray(samples)) ** 2
        mean = float(np.mean(power))
        if mean > 0:
            ratios.append(power / mean)
    if not ratios:
        return float("nan")
    ratios = np.sort(np.concatenate(ratios))
    return float(10.0 * np.log10(np.quantile(ratios, 1.0 - probability)))


# =============================================================================
# Transmit chain
# =============================================================================

def per_marker(marker, values, initial):
    """Per-sample values that change only at marked samples.

    ``values[k]`` takes effect at the k-th marked sample and holds up to the
    next, and ``initial`` holds before the first marker.
    """
    count = np.cumsum(np.asarray(marker, dtype=bool))
    needed = int(count[-1]) if len(count) else 0
    if len(values) < needed:
        raise ValueError("fewer values than markers")
    table = np.asarray([initial] + list(values[:needed]))
    return table[count]


def transmit(slot_i, slot_q, slot_marker, lim_clip, lim_bypass, bank_sel,
             dpd_bypass, banks, fixed=True):
    """Slot stream through interpolator, limiter and DPD.

    The four control arguments are per-sample arrays at the DAC rate (or
    scalars). Returns (u_i, u_q, marker) at the DAC rate, where output sample
    8 m + INTERP_IMAGE_OFFSET is the direct image of slot m.
    """
    y_i, y_q, marker = interp_marked(slot_i, slot_q, slot_marker, fixed)
    l_i, l_q = limiter(y_i, y_q, lim_clip, lim_bypass, fixed)
    u_i, u_q = dpd(l_i, l_q, bank_sel, dpd_bypass, banks, fixed)
    return u_i, u_q, marker


# =============================================================================
# Symbol content
# =============================================================================

def ofdm_carriers(n, occupied=0.8):
    """Active carriers of the occupied band centred on DC, less DC."""
    half = int(round(occupied * n / 2))
    return np.concatenate([np.arange(1, half + 1), np.arange(n - half, n)])


def ofdm_symbol(rng, n, occupied=0.8, rms=0.25, qam=64, reserved=None):
    """Useful part of one OFDM symbol as 16-bit codes.

    Data carriers are the occupied fraction of the band centred on DC, less
    DC itself, each with a random square-QAM point. Tones in ``reserved`` are
    left at zero, as the modulator leaves them for TR, and the random draws
    do not depend on it. The time signal is scaled to the given complex rms
    in full-scale units, rounded and saturated. Returns (i, q, carriers) with
    carriers the FFT bin indices in use.
    """
    carriers = ofdm_carriers(n, occupied)
    side = int(round(math.sqrt(qam)))
    levels = 2 * np.arange(side) - (side - 1)
    points = rng.choice(levels, size=len(carriers)) + 1j * rng.choice(levels, size=len(carriers))
    spectrum = np.zeros(n, dtype=np.complex128)
    spectrum[carriers] = points
    if reserved is not None and len(reserved):
        spectrum[np.asarray(reserved, dtype=np.int64) % n] = 0
        carriers = np.setdiff1d(carriers, np.asarray(reserved, dtype=np.int64) % n)
    time = np.fft.ifft(spectrum)
    time *= rms / math.sqrt(np.mean(np.abs(time) ** 2))
    codes_i = sat(np.round(time.real * (1 << SAMPLE_FRAC)).astype(np.int64), SAMPLE_W)
    codes_q = sat(np.round(time.imag * (1 << SAMPLE_FRAC)).astype(np.int64), SAMPLE_W)
    return codes_i, codes_q, carriers


def random_symbol(rng, n, amplitude=1.0):
    """Uniform random I and Q codes scaled by amplitude."""
    limit = int(amplitude * (1 << SAMPLE_FRAC))
    low = max(-(1 << SAMPLE_FRAC), -limit)
    high = min((1 << SAMPLE_FRAC) - 1, limit)
    return rng.integers(low, high + 1, size=n), rng.integers(low, high + 1, size=n)


def ramp_symbol(n, start=0):
    """I counts up from start and Q counts down, both wrapping in 16 bits."""
    index = start + np.arange(n, dtype=np.int64)
    codes_i = ((index + 0x8000) & 0xFFFF) - 0x8000
    codes_q = ((-index + 0x8000) & 0xFFFF) - 0x8000
    return codes_i, codes_q


# =============================================================================
# Register map
# =============================================================================

ID_VALUE = 0x54445631

# Register       offset  access  reset        writable mask
REGISTERS = {
    "ID":                 (0x000, "RO",  ID_VALUE,    0x00000000),
    "CTRL":               (0x004, "RW",  0x00000004,  0x0000001F),
    "FRAME":              (0x008, "RW",  0x00000043,  0x00000077),
    "TR_CFG":             (0x00C, "RW",  0x80000810,  0xFFFF1F3F),
    "TR_CLIP":            (0x010, "RW",  0x00004000,  0x0000FFFF),
    "LIM_CLIP":           (0x014, "RW",  0x00007FFF,  0x0000FFFF),
    "DPD_SWITCH":         (0x018, "W1",  0x00001000,  0x00000001),
    "SWITCH_TIMEOUT":     (0x01C, "RW",  0x00080000,  0xFFFFFFFF),
    "STATUS":             (0x020, "W1C", 0x00000000,  0x01FF03FF),
    "IRQ_MASK":           (0x024, "RW",  0x00000000,  0xFFFFFFFF),
    "IRQ_STATUS":         (0x028, "RO",  0x00000000,  0x00000000),
    "BUF_STATE":          (0x02C, "RO",  0x00000000,  0x00000000),
    "TIMESTAMP":          (0x030, "RO",  0x00000000,  0x00000000),
    "CNT_SYM_IN":         (0x040, "RO",  0x00000000,  0x00000000),
    "CNT_SYM_OUT":        (0x044, "RO",  0x00000000,  0x00000000),
    "CNT_EARLY_LAST":     (0x048, "RO",  0x00000000,  0x00000000),
    "CNT_LATE_BEATS":     (0x04C, "RO",  0x00000000,  0x00000000),
    "CNT_BAD_CODE":       (0x050, "RO",  0x00000000,  0x00000000),
    "CNT_UNDERFLOW":      (0x054, "RO",  0x00000000,  0x00000000),
    "CNT_SWITCH":         (0x058, "RO",  0x00000000,  0x00000000),
    "TR_STAT0":           (0x060, "RO",  0x00000000,  0x00000000),
    "TR_STAT1":           (0x064, "RO",  0x00000000,  0x00000000),
    "KADDR":              (0x080, "RW",  0x00000000,  0x0000FFFF),
    "KDATA":              (0x084, "W",   None,        0xFFFFFFFF),
    "KSTATUS":            (0x088, "RO",  0x00000001,  0x00000000),
    "ADAPT_CTRL":         (0x200, "W1",  0x00000000,  0x00000007),
    "ADAPT_STATUS":       (0x204, "RO",  0x00000000,  0x00000000),
    "ADAPT_ROUNDS":       (0x208, "RW",  8,           None),
    "ADAPT_ITERS":        (0x20C, "RW",  1,           None),
    "ADAPT_DAMPING":      (0x210, "RW",  0x6000,      None),
    "ADAPT_LAMBDA":       (0x214, "RW",  0x0010,      None),
    "ADAPT_EPSILON":      (0x218, "RW",  0x0100,      None),
    "PIVOT_MIN":          (0x21C, "RW",  0x00000040,  None),
    "NMSE_MARGIN":        (0x220, "RW",  0xA000,      None),
    "CAP_LEN":            (0x224, "RW",  16384,       None),
    "CORR_LEN":           (0x228, "RW",  4096,        None),
    "COARSE_DELAY":       (0x22C, "RW",  16,          None),
    "CLIP_LIMIT":         (0x230, "RW",  0,           None),
    "KNOT_MIN_COUNT":     (0x234, "RW",  16,          None),
    "KNOT_MIN_OCCUPIED":  (0x238, "RW",  8,           None),
    "CHECK_REJECT_LIMIT": (0x23C, "RW",  2,           None),
    "SETTLE":             (0x240, "RW",  0,           None),
    "ERR_LO":             (0x244, "RO",  0,           0x00000000),
    "ERR_HI":             (0x248, "RO",  0,           0x00000000),
    "PWR_LO":             (0x24C, "RO",  0,           0x00000000),
    "PWR_HI":             (0x250, "RO",  0,           0x00000000),
    "ALIGN":              (0x254, "RO",  0,           0x00000000),
    "GAIN":               (0x258, "RO",  0,           0x00000000),
    "CAP_STATUS":         (0x25C, "RO",  0,           0x00000000),
    "CAP_ADDR":           (0x260, "RW",  0,           None),
    "CAP_X":              (0x264, "RO",  0,           0x00000000),
    "CAP_U":              (0x268, "RO",  0,           0x00000000),
    "CAP_Y":              (0x26C, "RO",  0,           0x00000000),
}

SLOT_BASE = 0x100
NUM_SLOTS = 24
BANK_WINDOW_BASE = 0x400
BANK_WINDOW_STRIDE = 0x200

# Legal ranges of written fields, as (shift, width, low, high)
FIELD_RANGES = {
    "CTRL":               [(0, 2, 0, 2)],
    "FRAME":              [(0, 3, 0, 5), (4, 3, 0, 6)],
    "TR_CFG":             [(0, 6, 1, 32), (8, 5, 0, 16)],
    "ADAPT_ROUNDS":       [(0, 32, 1, 255)],
    "ADAPT_ITERS":        [(0, 32, 1, 15)],
    "ADAPT_DAMPING":      [(0, 32, 0, 0x8000)],
    "CAP_LEN":            [(0, 32, 64, 16384)],
    "COARSE_DELAY":       [(0, 32, 4, 65535)],
    "KADDR":              [(0, 32, 0, 65535)],
    "KNOT_MIN_OCCUPIED":  [(0, 32, 2, 32)],
    "CHECK_REJECT_LIMIT": [(0, 32, 1, 15)],
}

REGISTER_BY_OFFSET = {entry[0]: name for name, entry in REGISTERS.items()}


def register_name(addr):
    """Name of a mapped word address, or None."""
    if addr in REGISTER_BY_OFFSET:
        return REGISTER_BY_OFFSET[addr]
    if SLOT_BASE <= addr < SLOT_BASE + 4 * NUM_SLOTS:
        return f"SLOT[{(addr - SLOT_BASE) // 4}]"
    for bank in range(2):
        base = BANK_WINDOW_BASE + bank * BANK_WINDOW_STRIDE
        if base <= addr < base + 4 * BANK_WORDS:
            return f"BANK{bank}[{(addr - base) // 4}]"
    return None


def register_address(name):
    """Byte address of a register name such as CTRL, SLOT[3] or BANK1[96]."""
    name = name.strip().upper()
    if name in REGISTERS:
        return REGISTERS[name][0]
    if name.startswith("SLOT[") and name.endswith("]"):
        return SLOT_BASE + 4 * int(name[5:-1])
    if name.startswith("BANK") and name[5:6] == "[" and name.endswith("]"):
        bank = int(name[4])
        return BANK_WINDOW_BASE + bank * BANK_WINDOW_STRIDE + 4 * int(name[6:-1])
    raise KeyError(f"unknown register {name}")


def static_write_error(addr, data, corr_limit=None):
    """PSLVERR of a write decided by address and value alone.

    Returns True or False, or None where the outcome depends on block state
    (bank locks, switch state, kernel slots, capture state).
    """
    if addr & 3:
        return True
    name = register_name(addr)
    if name is None:
        return True
    if name.startswith("BANK") or name == "KDATA" or name == "DPD_SWITCH":
        return None
    if name.startswith("SLOT["):
        return None
    access = REGISTERS[name][1]
    if access == "RO":
        return True
    for shift, width, low, high in FIELD_RANGES.get(name, []):
        value = (data >> shift) & ((1 << width) - 1)
        if value < low or value > high:
            return True
    if name == "CORR_LEN":
        limit = corr_limit if corr_limit is not None else 16384
        return not 64 <= data <= limit
    return False
