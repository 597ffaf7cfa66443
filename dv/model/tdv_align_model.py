#!/usr/bin/env python3
# =============================================================================
# tdv_align_model.py : capture alignment reference in double precision
# =============================================================================
"""Alignment of a dumped capture, evaluated from the adaptation specification.

Usage: tdv_align_model.py CAPTURE.txt

Reads a ``capture_<tag>.txt`` file written by the testbench, computes the
integer delay, fractional delay, complex gain, error and power sums and the
clip count, and compares them with the registers read in the same dump. The
reference is the one that the accuracy bounds name: the equations in double
precision, with the Farrow taps, yr and z held in their internal formats. The
fractional delay is also held against the delay that minimizes the capture's
error, found without those roundings on a grid of 0.002 samples over the
whole delta range and refined to 5e-5.
"""

import sys
from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Formats
# =============================================================================

Y_LEAD = 4
Y_EXTRA = 72
NUM_LAGS = 64
CORR_SHIFT = 16
DELTA_FRAC = 16
DELTA_MIN = -0.5
DELTA_MAX = 0.5 - 2.0 ** -DELTA_FRAC
GAIN_FRAC = 14
TRIAL_STEP = 0.5
FINE_STEP = 1.0 / 16.0
FINE_LIMIT = 1.0 / 8.0
DIFF_MIN = -(1 << 16)
DIFF_MAX = (1 << 16) - 1
TAP_FRAC = 16
TAP_ONE = 1 << TAP_FRAC
TAP_BITS = 18
SIXTH = 43691
SIXTH_SHIFT = 18
YR_BITS = 18
SAMPLE_SHIFT = 16
ZSAMPLE_BITS = 18
CODE_MIN = -32768
CODE_MAX = 32767

CAUSE_NAMES = ("GAP", "STALL", "CLIP", "BANK")
CAUSE_GAP = 1
CAUSE_STALL = 2
CAUSE_CLIP = 4
CAUSE_BANK = 8
CAP_STATUS_BUSY = 1 << 7
CAP_STATUS_BANK_SHIFT = 8
CAP_STATUS_CLIP_SHIFT = 16
CAP_STATUS_CLIP_MASK = 0x7FFF

# Bounds of the accuracy table and where they apply. Every bound needs a
# reference gain in the stated range, and the delta bounds an E/P of
# DELTA_NMSE_DB or lower at the final delta. Above that level G and E are held
# against the reference at the reported delta. The bound against the delay of
# least error also needs E/P of BEST_DELAY_NMSE_DB or lower there and delta_f
# within BEST_DELAY_REACH of it.
DELTA_BOUND = 2.0 ** -10
GAIN_BOUND = 2.0 ** -12
ERR_RELATIVE = 0.02
ERR_POWER = 2.0 ** -22
GAIN_RANGE_LOW = 0.25
GAIN_RANGE_HIGH = 2.0
GAIN_PART_LIMIT = 2.0
DELTA_NMSE_DB = -20.0
BEST_DELAY_BOUND = 0.003
BEST_DELAY_NMSE_DB = -20.0
BEST_DELAY_REACH = 0.5

# Search for the delay of least error: a grid over the whole delta range,
# then golden sections down to the stated width
SEARCH_GRID = 0.002
SEARCH_WIDTH = 5e-5


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack(word):
    return signed(word, 16), signed(word >> 16, 16)


# =============================================================================
# Capture file
# =============================================================================

@dataclass
class Capture:
    tag: str = ""
    begin: int = -1
    end: int = -1
    registers: dict = field(default_factory=dict)
    addr_error: bool = False
    length: int = 0
    x: np.ndarray = None
    u: np.ndarray = None
    y: np.ndarray = None
    read_errors: int = 0

    def register(self, name):
        return self.registers.get(name)


def read_capture(path, tag=""):
    """Capture dump as complex integer arrays; y index k holds y_c(k - 4)."""
    capture = Capture(tag=tag)
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "begin":
                capture.begin = int(fields[1])
            elif fields[0] == "end":
                capture.end = int(fields[1])
            elif fields[0] == "reg":
                capture.registers[fields[1]] = None if fields[2] == "err" else int(fields[2], 16)
            elif fields[0] == "write":
                capture.addr_error = fields[3] != "0"
            elif fields[0] == "row":
                rows.append(fields[2:5])
    length = capture.registers.get("CAP_LEN") or 0
    capture.length = length if len(rows) == length + Y_EXTRA else 0
    x = np.zeros(capture.length, dtype=np.complex128)
    u = np.zeros(capture.length, dtype=np.complex128)
    y = np.zeros(len(rows), dtype=np.complex128)
    for k, (x_text, u_text, y_text) in enumerate(rows):
        for array, text, limit in ((x, x_text, capture.length), (u, u_text, capture.length),
                                   (y, y_text, len(rows))):
            if k >= limit or text == "-":
                continue
            if text == "err":
                capture.read_errors += 1
                continue
            i, q = unpack(int(text, 16))
            array[k] = complex(i, q)
    capture.x, capture.u, capture.y = x, u, y
    return capture


def integer_parts(values):
    return values.real.astype(np.int64), values.imag.astype(np.int64)


# =============================================================================
# Alignment
# =============================================================================

def correlation(u, y, corr_len, lags):
    """Exact R(d) for each lag, as integer I and Q parts."""
    u_i, u_q = integer_parts(u[:corr_len])
    y_i, y_q = integer_parts(y)
    r_i = np.zeros(len(lags), dtype=np.int64)
    r_q = np.zeros(len(lags), dtype=np.int64)
    for index, lag in enumerate(lags):
        start = lag + Y_LEAD
        seg_i = y_i[start:start + corr_len]
        seg_q = y_q[start:start + corr_len]
        r_i[index] = int(np.sum(seg_i * u_i + seg_q * u_q))
        r_q[index] = int(np.sum(seg_q * u_i - seg_i * u_q))
    return r_i, r_q


def farrow_taps(mu):
    """Cubic Lagrange taps h_-1 to h_2."""
    return np.array([
        -mu * (mu - 1.0) * (mu - 2.0) / 6.0,
        (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
        -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
        (mu + 1.0) * mu * (mu - 1.0) / 6.0,
    ])


def clip_count(y):
    y_i, y_q = integer_parts(y)
    clipped = (y_i == CODE_MIN) | (y_i == CODE_MAX) | (y_q == CODE_MIN) | (y_q == CODE_MAX)
    return int(np.count_nonzero(clipped))


def resample(capture, total):
    """Farrow output yr(n) at the total delay D = m + mu."""
    m = int(np.floor(total))
    taps = farrow_taps(total - m)
    base = np.arange(capture.length) + m + Y_LEAD
    resampled = np.zeros(capture.length, dtype=np.complex128)
    for k, tap in zip(range(-1, 3), taps):
        resampled += tap * capture.y[base + k]
    return resampled


def error_at(capture, total):
    """Least-squares gain, z and E at the total delay D."""
    x = capture.x
    resampled = resample(capture, total)
    x_power = float(np.sum(np.abs(x) ** 2))
    gain = complex(np.sum(resampled * np.conj(x)) / x_power) if x_power > 0 else complex(0.0)
    z = resampled / gain if gain != 0 else np.zeros(capture.length, dtype=np.complex128)
    diff_i = np.clip(z.real - x.real, DIFF_MIN, DIFF_MAX)
    diff_q = np.clip(z.imag - x.imag, DIFF_MIN, DIFF_MAX)
    return gain, z, float(np.sum(diff_i ** 2 + diff_q ** 2))


def saturate(values, width):
    return np.clip(values, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def farrow_taps_fixed(mu_code):
    """Taps h_-1 to h_2 in units of 2^-16, from mu in units of 2^-16.

    mu^2 is truncated to 16 fraction bits and the three factors are exact
    from it. The inner taps are halved products, and the outer taps take
    43,691 / 2^18 for the sixth. Every truncation is toward minus infinity.
    """
    mu = int(mu_code)
    one = TAP_ONE

    # Factors
    square = (mu * mu) >> TAP_FRAC
    square_less_mu = square - mu
    one_less_square = one - square
    twice_mu_less_square = 2 * mu - square
    two_less_mu = 2 * one - mu
    one_plus_mu = one + mu

    # Products
    taps = [
        (((square_less_mu * two_less_mu) >> TAP_FRAC) * SIXTH) >> SIXTH_SHIFT,
        (one_less_square * two_less_mu) >> (TAP_FRAC + 1),
        (twice_mu_less_square * one_plus_mu) >> (TAP_FRAC + 1),
        (((square_less_mu * one_plus_mu) >> TAP_FRAC) * SIXTH) >> SIXTH_SHIFT,
    ]
    return [int(saturate(tap, TAP_BITS)) for tap in taps]


def resample_fixed(capture, total):
    """yr(n) as integers of 2^-15, rounded to nearest and saturated to 18 bits."""
    m = int(np.floor(total))
    mu_code = int(round((total - m) * TAP_ONE))
    base = np.arange(capture.length) + m + Y_LEAD
    y_i, y_q = integer_parts(capture.y)
    sum_i = np.zeros(capture.length, dtype=np.int64)
    sum_q = np.zeros(capture.length, dtype=np.int64)
    for k, tap in zip(range(-1, 3), farrow_taps_fixed(mu_code)):
        sum_i += tap * y_i[base + k]
        sum_q += tap * y_q[base + k]
    half = 1 << (SAMPLE_SHIFT - 1)
    return (saturate((sum_i + half) >> SAMPLE_SHIFT, YR_BITS),
            saturate((sum_q + half) >> SAMPLE_SHIFT, YR_BITS))


def reference_error_at(capture, total):
    """Gain, z and E at the total delay D, with yr and z in their own formats.

    G is left in double precision. z is an integer of 2^-15, rounded to
    nearest and saturated to 18 bits, and E is exact on the saturated
    differences.
    """
    yr_i, yr_q = resample_fixed(capture, total)
    x_i, x_q = integer_parts(capture.x)
    cross_i = int(np.sum(yr_i * x_i + yr_q * x_q))
    cross_q = int(np.sum(yr_q * x_i - yr_i * x_q))
    power_sum = int(np.sum(x_i * x_i + x_q * x_q))
    if cross_i == 0 and cross_q == 0:
        gain = complex(0.0)
        z_i = np.zeros(capture.length, dtype=np.int64)
        z_q = np.zeros(capture.length, dtype=np.int64)
    else:
        gain = complex(cross_i, cross_q) / float(power_sum)
        ratio = (yr_i + 1j * yr_q) / gain
        z_i = saturate(np.floor(ratio.real + 0.5).astype(np.int64), ZSAMPLE_BITS)
        z_q = saturate(np.floor(ratio.imag + 0.5).astype(np.int64), ZSAMPLE_BITS)
    diff_i = np.clip(z_i - x_i, DIFF_MIN, DIFF_MAX)
    diff_q = np.clip(z_q - x_q, DIFF_MIN, DIFF_MAX)
    error = int(np.sum(diff_i * diff_i + diff_q * diff_q))
    return gain, z_i + 1j * z_q, error


def quantize_delta(delta, low=DELTA_MIN, high=DELTA_MAX):
    """Rounded to nearest at 2^-16, then limited."""
    delta = np.round(delta * float(1 << DELTA_FRAC)) / float(1 << DELTA_FRAC)
    return float(min(max(delta, low), high))


def vertex(minus, zero, plus, step):
    """Offset of the vertex of the parabola through errors at -step, 0 and +step.

    Zero when the curvature is not positive, so a flat or concave error
    leaves the delay where it is.
    """
    curvature = minus + plus - 2.0 * zero
    if curvature <= 0.0:
        return 0.0
    return step * (minus - plus) / (2.0 * curvature)


def refine_delta(error_of, d0, fitted):
    """The two vertex refinements of delta_f on the capture's own error.

    error_of(D) is E at the total delay D. Each offset is rounded to 2^-16
    and limited before it is added, and each sum is limited to the delta range.
    """
    coarse = [error_of(d0 + fitted + step) for step in (-TRIAL_STEP, 0.0, TRIAL_STEP)]
    first = quantize_delta(fitted + quantize_delta(vertex(*coarse, TRIAL_STEP)))

    fine = [error_of(d0 + first + step) for step in (-FINE_STEP, 0.0, FINE_STEP)]
    second = quantize_delta(vertex(*fine, FINE_STEP), -FINE_LIMIT, FINE_LIMIT)
    return {
        "first": first,
        "delta": quantize_delta(first + second),
        "coarse": coarse,
        "fine": fine,
    }


def golden_minimum(function, low, high, width):
    """Minimum of a unimodal function on [low, high], to a bracket of width."""
    ratio = (np.sqrt(5.0) - 1.0) / 2.0
    left = high - ratio * (high - low)
    right = low + ratio * (high - low)
    value_left, value_right = function(left), function(right)
    while high - low > width:
        if value_left < value_right:
            high, right, value_right = right, left, value_left
            left = high - ratio * (high - low)
            value_left = function(left)
        else:
            low, left, value_left = left, right, value_right
            right = low + ratio * (high - low)
            value_right = function(right)
    return 0.5 * (low + high)


def best_delta(capture, d0):
    """Fractional delay of least E within the delta range.

    Every grid point is evaluated, so the search settles in the basin of the
    least error and not of a nearer local minimum, and the bracket around the
    best point is then narrowed.
    """
    count = int(np.floor((DELTA_MAX - DELTA_MIN) / SEARCH_GRID)) + 1
    grid = np.append(DELTA_MIN + SEARCH_GRID * np.arange(count), DELTA_MAX)
    errors = [error_at(capture, d0 + delta)[2] for delta in grid]
    index = int(np.argmin(errors))
    low = grid[max(index - 1, 0)]
    high = grid[min(index + 1, len(grid) - 1)]
    return golden_minimum(lambda delta: error_at(capture, d0 + delta)[2], low, high, SEARCH_WIDTH)


def best_nmse_db(error, power_sum):
    """E/P at the best delay; not a number without signal, where no delay is best."""
    if power_sum <= 0:
        return float("nan")
    return 10.0 * np.log10(error / power_sum) if error > 0 else float("-inf")


def align(capture, corr_len, clip_limit, search=True):
    """Expected results of a capture, in the units of the registers."""
    x, u, y = capture.x, capture.u, capture.y
    lags = list(range(-1, NUM_LAGS + 1))
    r_i, r_q = correlation(u, y, corr_len, lags)

    # Integer delay on the truncated correlation, lowest lag wins a tie
    t_i = r_i >> CORR_SHIFT
    t_q = r_q >> CORR_SHIFT
    power = t_i * t_i + t_q * t_q
    d0 = int(np.argmax(power[1:NUM_LAGS + 1]))

    # Parabolic fit on the magnitudes
    magnitude = np.sqrt(power.astype(np.float64))
    a, b, c = magnitude[d0], magnitude[d0 + 1], magnitude[d0 + 2]
    denominator = a - 2.0 * b + c
    fitted = quantize_delta((a - c) / (2.0 * denominator) if denominator < 0.0 else 0.0)

    # Trials half a sample apart, then 1/16 apart around the first vertex
    refined = refine_delta(lambda total: reference_error_at(capture, total)[2], d0, fitted)
    delta = refined["delta"]
    total = d0 + delta

    # Gain, normalized observation, error and power at the final delay
    gain, z, error = reference_error_at(capture, total)
    x_i, x_q = integer_parts(x)
    power_sum = int(np.sum(x_i * x_i + x_q * x_q))
    clips = clip_count(y)
    best = best_delta(capture, d0) if search else None
    best_error = error_at(capture, d0 + best)[2] if search else 0.0
    return {
        "d0": d0,
        "fitted": fitted,
        "first": refined["first"],
        "delta": delta,
        "best": best,
        "best_nmse_db": best_nmse_db(best_error, power_sum),
        "mu": total - int(np.floor(total)),
        "m": int(np.floor(total)),
        "gain": gain,
        "z": z,
        "err": error,
        "pwr": power_sum,
        "clip_count": clips,
        "clip_cause": clips > clip_limit,
        "nmse_db": 10.0 * np.log10(error / power_sum) if error > 0 and power_sum > 0 else float("-inf"),
        "correlation_db": 10.0 * np.log10(power[1:NUM_LAGS + 1].max() + 1.0),
    }


# =============================================================================
# Registers
# =============================================================================

def decode(capture):
    """Results as read back in the dump, None where a read failed."""
    regs = capture.registers
    result = {}
    status = regs.get("CAP_STATUS")
    if status is not None:
        result["causes"] = status & 0xF
        result["busy"] = bool(status & CAP_STATUS_BUSY)
        result["bank"] = (status >> CAP_STATUS_BANK_SHIFT) & 1
        result["clip_count"] = (status >> CAP_STATUS_CLIP_SHIFT) & CAP_STATUS_CLIP_MASK
    align_word = regs.get("ALIGN")
    if align_word is not None:
        result["d0"] = align_word & 0x3F
        result["delta"] = signed(align_word >> 16, 16) / float(1 << DELTA_FRAC)
    gain_word = regs.get("GAIN")
    if gain_word is not None:
        gain_i, gain_q = unpack(gain_word)
        result["gain"] = complex(gain_i, gain_q) / float(1 << GAIN_FRAC)
    for name, low, high in (("err", "ERR_LO", "ERR_HI"), ("pwr", "PWR_LO", "PWR_HI")):
        if regs.get(low) is not None and regs.get(high) is not None:
            result[name] = regs[low] | ((regs[high] & 0xFFFF) << 32)
    return result


def gain_in_range(gain):
    return GAIN_RANGE_LOW <= abs(gain) <= GAIN_RANGE_HIGH and \
        abs(gain.real) < GAIN_PART_LIMIT and abs(gain.imag) < GAIN_PART_LIMIT


def bounds_apply(reference):
    """True where the accuracy table holds.

    A zero gain is taken with the range, because G and every z(n) are then
    zero by rule and the bounds reduce to the exact values.
    """
    return reference["gain"] == 0 or gain_in_range(reference["gain"])


def delta_bounds_apply(reference):
    return bounds_apply(reference) and reference["nmse_db"] <= DELTA_NMSE_DB


def best_bound_applies(reference):
    """True where the bound against the delay of least error is given."""
    if reference.get("best") is None or not delta_bounds_apply(reference):
        return False
    return reference["best_nmse_db"] <= BEST_DELAY_NMSE_DB and \
        abs(reference["fitted"] - reference["best"]) <= BEST_DELAY_REACH


def at_reported_delta(capture, reference, delta):
    """The reference evaluated at the reported delta, for G, z and E."""
    gain, z, error = reference_error_at(capture, reference["d0"] + delta)
    result = dict(reference, delta=delta, gain=gain, z=z, err=error)
    result["nmse_db"] = 10.0 * np.log10(error / reference["pwr"]) \
        if error > 0 and reference["pwr"] > 0 else float("-inf")
    return result


def scope_text(reference):
    """Bounds that the capture is not held to, and why."""
    if reference["nmse_db"] > DELTA_NMSE_DB:
        return f"E/P {reference['nmse_db']:.2f} dB above {DELTA_NMSE_DB:.0f} dB, no delta bounds, " \
               f"G and E at the reported delta where its gain is in range"
    if not bounds_apply(reference):
        return f"abs(G) {abs(reference['gain']):.4f} outside the range, no bounds on delta, G and E"
    if reference.get("best") is not None and not best_bound_applies(reference):
        return "no bound against the delay of least error"
    return ""


def cause_text(causes):
    names = [name for bit, name in enumerate(CAUSE_NAMES) if causes >> bit & 1]
    return "+".join(names) if names else "none"


def compare_results(reference, observed, capture):
    """Differences beyond the accuracy table, as text lines."""
    errors = []
    if observed.get("d0") != reference["d0"]:
        errors.append(f"d0 {observed.get('d0')}, expected {reference['d0']}")
    if observed.get("pwr") != reference["pwr"]:
        errors.append(f"P {observed.get('pwr')}, expected {reference['pwr']}")

    # Delta bounds, or an unbounded delta that G and E follow
    if reference["nmse_db"] > DELTA_NMSE_DB:
        if "delta" not in observed:
            errors.append("delta not read, so G and E have no reference")
            return errors
        reference = at_reported_delta(capture, reference, observed["delta"])
    elif delta_bounds_apply(reference):
        if "delta" in observed and abs(observed["delta"] - reference["delta"]) > DELTA_BOUND:
            errors.append(f"delta {observed['delta']:+.6f}, expected {reference['delta']:+.6f} "
                          f"within 2^-10")
        if "delta" in observed and best_bound_applies(reference) and \
                abs(observed["delta"] - reference["best"]) > BEST_DELAY_BOUND:
            errors.append(f"delta {observed['delta']:+.6f}, the delay of least error is "
                          f"{reference['best']:+.6f}, bound {BEST_DELAY_BOUND}")
    if not bounds_apply(reference):
        return errors

    if "gain" in observed:
        bound = GAIN_BOUND * abs(reference["gain"])
        if abs(observed["gain"] - reference["gain"]) > bound:
            errors.append(f"G {observed['gain']:.5f}, expected {reference['gain']:.5f} "
                          f"within {bound:.2e}")
    if "err" in observed:
        bound = ERR_RELATIVE * reference["err"] + ERR_POWER * reference["pwr"]
        if abs(observed["err"] - reference["err"]) > bound:
            errors.append(f"E {observed['err']}, expected {reference['err']} within {bound:.0f}")
    return errors


def main(argv):
    if len(argv) != 2:
        print("usage: tdv_align_model.py CAPTURE.txt", file=sys.stderr)
        return 2
    capture = read_capture(argv[1])
    if not capture.length:
        print(f"{argv[1]}: no complete capture (CAP_LEN {capture.register('CAP_LEN')})")
        return 1
    corr_len = capture.register("CORR_LEN") or 4096
    reference = align(capture, corr_len, capture.register("CLIP_LIMIT") or 0)
    observed = decode(capture)
    print(f"reference: d0 {reference['d0']} delta {reference['delta']:+.6f} (least error "
          f"{reference['best']:+.6f}) G {reference['gain']:.5f} "
          f"E {reference['err']:.0f} P {reference['pwr']} NMSE {reference['nmse_db']:.2f} dB "
          f"clips {reference['clip_count']}")
    scope = scope_text(reference)
    if scope:
        print(f"scope:     {scope}")
    print(f"observed:  {observed}")
    errors = compare_results(reference, observed, capture)
    for line in errors:
        print(f"  error: {line}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
