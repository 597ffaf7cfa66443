# =============================================================================
# tdv_regress_model.py : fixed-point regression accumulator model
# =============================================================================
"""Bit-exact model of the regression accumulator of the adaptation
specification, sections 3.1 to 3.5.

``regress`` returns the counts, the trained mask, the rejection, the block
exponents, the column and target mantissas of every summed sample and the
integer sums M and m. ``records`` and ``lane_touches`` give the column
records and the per-lane step sequence of section 3.5.
"""

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

import tdv_model as model

# =============================================================================
# Formats
# =============================================================================

PROB_KNOTS = 0
PROB_HOUT = 1
PROB_HIN = 2
PROBLEM_NAMES = {PROB_KNOTS: "knots", PROB_HOUT: "hout", PROB_HIN: "hin"}

HISTORY = 14
NUM_KNOTS = 32
TAPS = 8
REC_SLOTS = 16
MAX_UNKNOWNS = 32

Z_W = 18
Z_FRAC = 15
COEF_FRAC = 16
COL_FRAC = 34
MANT_W = 16
HAT_SHIFT = 13
HAT_W = 21
NU_FRAC = 16
POS_SHIFT = 16
POS_MAX = (1 << 18) - 1
PN_SHIFT = 15
G_SHIFT = 14
G_W = 20
RHO_SHIFT = 14
RHO_W = 20
D_SHIFT = 13
D_W = 21
LAMBDA_G_WEIGHT = 6
LAMBDA_SHIFT = 13
D_BOUND_MAX = 1 << 20
GRAM_W = 48

CROSS_WORD_BASE = 528
SCAN_T = 16
ACCUM_T = {PROB_KNOTS: 76, PROB_HOUT: 22, PROB_HIN: 76}
SLOTS = {PROB_KNOTS: 16, PROB_HOUT: 8, PROB_HIN: 16}
STEPS_PER_CYCLE = {PROB_KNOTS: 1, PROB_HOUT: 1, PROB_HIN: 1}


# =============================================================================
# Helpers
# =============================================================================

def _delayed(x, t):
    """x(n - t) with zero history, same length as x."""
    if t == 0:
        return x.copy()
    out = np.zeros_like(x)
    if t < len(x):
        out[t:] = x[:len(x) - t]
    return out


def _trunc_div(numerator, denominator):
    """Quotient rounded toward zero, zero where the denominator is zero."""
    safe = np.where(denominator == 0, 1, denominator)
    quotient = np.abs(numerator) // safe
    return np.where(denominator == 0, 0, np.sign(numerator) * quotient)


def h_out_filter(col_i, col_q, bank):
    """sum over t of h_out(t) col(n - t), exact, zero history."""
    acc_i = np.zeros(len(col_i), dtype=np.int64)
    acc_q = np.zeros(len(col_i), dtype=np.int64)
    for t in range(TAPS):
        h_i, h_q = int(bank.h_out[t, 0]), int(bank.h_out[t, 1])
        d_i = _delayed(col_i, t)
        d_q = _delayed(col_q, t)
        acc_i += h_i * d_i - h_q * d_q
        acc_q += h_i * d_q + h_q * d_i
    return acc_i, acc_q


def h_out_norm(bank):
    """H1, the sum of |h_out,I| + |h_out,Q| in units of 2^-16."""
    return int(np.sum(np.abs(bank.h_out)))


def block_exponent(bound):
    """Shift and exponent c of a bound in units of 2^-34."""
    shift = max(0, int(bound).bit_length() - (MANT_W - 1))
    return shift, shift - COL_FRAC


def mantissa(value, shift):
    """rnd(value, shift) clamped to a signed 16-bit mantissa."""
    return model.sat(model.rnd(value, shift), MANT_W)


def _abs_max(*arrays):
    best = 0
    for array in arrays:
        if len(array):
            best = max(best, int(np.max(np.abs(array))))
    return best


# =============================================================================
# Post-inverse
# =============================================================================

@dataclass
class Front:
    """Post-inverse values of one pass, every sample from n = 0."""

    z_i: np.ndarray
    z_q: np.ndarray
    v_i: np.ndarray
    v_q: np.ndarray
    r: np.ndarray
    seg: np.ndarray
    frac: np.ndarray
    gain_i: np.ndarray
    gain_q: np.ndarray
    w_i: np.ndarray
    w_q: np.ndarray
    p_i: np.ndarray
    p_q: np.ndarray
    e_i: np.ndarray
    e_q: np.ndarray


def post_inverse(z_i, z_q, u_i, u_q, bank):
    """v, r, s, f, G, w, p and e of section 3.1, histories zero at n = 0.

    p and e are in units of 2^-34.
    """
    z_i = np.asarray(z_i, dtype=np.int64)
    z_q = np.asarray(z_q, dtype=np.int64)
    u_i = np.asarray(u_i, dtype=np.int64)
    u_q = np.asarray(u_q, dtype=np.int64)
    v_i, v_q = model.dpd_input_filter(z_i, z_q, bank)
    r, seg, frac, gain_i, gain_q = model.dpd_gain(v_i, v_q, bank)
    w_i = model.sat(model.rnd(v_i * gain_i - v_q * gain_q, COEF_FRAC), model.DPD_INT_W)
    w_q = model.sat(model.rnd(v_i * gain_q + v_q * gain_i, COEF_FRAC), model.DPD_INT_W)

    # p has 31 fraction bits before the move to 34
    p_i, p_q = h_out_filter(w_i, w_q, bank)
    p_i = p_i << 3
    p_q = p_q << 3
    e_i = (u_i << (COL_FRAC - model.SAMPLE_FRAC)) - p_i
    e_q = (u_q << (COL_FRAC - model.SAMPLE_FRAC)) - p_q
    return Front(z_i, z_q, v_i, v_q, r, seg, frac, gain_i, gain_q, w_i, w_q, p_i, p_q, e_i, e_q)


# =============================================================================
# Knot classing
# =============================================================================

def knot_counts(seg):
    """Samples n >= HISTORY that place weight on each knot."""
    counts = np.zeros(NUM_KNOTS, dtype=np.int64)
    window = np.asarray(seg[HISTORY:], dtype=np.int64)
    np.add.at(counts, window, 1)
    np.add.at(counts, window + 1, 1)
    return counts


def classify(counts, min_count, min_occupied):
    trained = counts >= min_count
    return trained, int(np.sum(trained)) < min_occupied


def mask_word(trained):
    return sum(1 << k for k in range(NUM_KNOTS) if trained[k])


# =============================================================================
# Columns
# =============================================================================

def hat_parts(front):
    """a_lo and a_hi of section 3.2, 18 fraction bits."""
    low = (1 << 16) - front.frac
    a_lo_i = model.rnd(front.v_i * low, HAT_SHIFT)
    a_lo_q = model.rnd(front.v_q * low, HAT_SHIFT)
    a_hi_i = model.rnd(front.v_i * front.frac, HAT_SHIFT)
    a_hi_q = model.rnd(front.v_q * front.frac, HAT_SHIFT)
    return a_lo_i, a_lo_q, a_hi_i, a_hi_q


def knot_hat(front, hat, knot):
    """a_k(m) of knot k: a_lo on knot s, a_hi on knot s + 1, zero elsewhere."""
    a_lo_i, a_lo_q, a_hi_i, a_hi_q = hat
    on_low = front.seg == knot
    on_high = front.seg + 1 == knot
    a_i = np.where(on_low, a_lo_i, np.where(on_high, a_hi_i, 0))
    a_q = np.where(on_low, a_lo_q, np.where(on_high, a_hi_q, 0))
    return a_i, a_q


@dataclass
class Jacobian:
    """Gain slope terms of the input-filter problem, per sample."""

    nu_i: np.ndarray
    nu_q: np.ndarray
    pos: np.ndarray
    g_i: np.ndarray
    g_q: np.ndarray
    d_i: list = field(default_factory=list)
    d_q: list = field(default_factory=list)


def jacobian(front, bank):
    """nu, pos, g and D(m) of every unknown u = 2t + part."""
    r = front.r.astype(np.int64)
    nu_i = _trunc_div(front.v_i << NU_FRAC, r)
    nu_q = _trunc_div(front.v_q << NU_FRAC, r)
    pos = np.minimum((r * int(bank.knot_scale)) >> POS_SHIFT, POS_MAX)

    seg = front.seg
    slope_i = bank.knots[seg + 1, 0] - bank.knots[seg, 0]
    slope_q = bank.knots[seg + 1, 1] - bank.knots[seg, 1]
    pn_i = model.rnd(pos * nu_i, PN_SHIFT)
    pn_q = model.rnd(pos * nu_q, PN_SHIFT)
    g_i = model.sat(model.rnd(slope_i * pn_i - slope_q * pn_q, G_SHIFT), G_W)
    g_q = model.sat(model.rnd(slope_i * pn_q + slope_q * pn_i, G_SHIFT), G_W)

    result = Jacobian(nu_i, nu_q, pos, g_i, g_q)
    for t in range(TAPS):
        zt_i = _delayed(front.z_i, t)
        zt_q = _delayed(front.z_q, t)
        for part in range(2):
            # dv is z(m - t) for the real part of h_in(t), j z(m - t) for the imaginary one
            if part == 0:
                dv_i, dv_q = zt_i, zt_q
            else:
                dv_i, dv_q = -zt_q, zt_i
            rho = model.sat(model.rnd(nu_i * dv_i + nu_q * dv_q, RHO_SHIFT), RHO_W)
            col_i = front.gain_i * dv_i - front.gain_q * dv_q + g_i * rho
            col_q = front.gain_i * dv_q + front.gain_q * dv_i + g_q * rho
            result.d_i.append(model.sat(model.rnd(col_i, D_SHIFT), D_W))
            result.d_q.append(model.sat(model.rnd(col_q, D_SHIFT), D_W))
    return result


# =============================================================================
# Problem
# =============================================================================

@dataclass
class Result:
    """Everything the unit reports for one problem, exactly."""

    problem: int
    cap_len: int
    counts: np.ndarray
    trained: np.ndarray
    reject: bool
    size: int
    col_exp: list
    rhs_exp: int
    col_bound: list
    rhs_bound: int
    knots: list
    mant_i: np.ndarray = None
    mant_q: np.ndarray = None
    target_i: np.ndarray = None
    target_q: np.ndarray = None
    gram_i: np.ndarray = None
    gram_q: np.ndarray = None
    cross_i: np.ndarray = None
    cross_q: np.ndarray = None
    front: Front = None
    hat: tuple = None

    def mask(self):
        return mask_word(self.trained)

    def loads(self):
        """Expected solver loads as {(rhs, row, col): (I, Q)}."""
        expected = {}
        if self.reject:
            return expected
        for row in range(self.size):
            for col in range(row, self.size):
                expected[(0, row, col)] = (int(self.gram_i[row, col]), int(self.gram_q[row, col]))
            expected[(1, row, 0)] = (int(self.cross_i[row]), int(self.cross_q[row]))
        return expected


def regress(problem, z_i, z_q, u_i, u_q, bank, min_count, min_occupied):
    """The regression of one problem over one capture, sections 3.1 to 3.5."""
    cap_len = len(z_i)
    if cap_len <= HISTORY:
        raise ValueError("a pass needs more than HISTORY samples")
    front = post_inverse(z_i, z_q, u_i, u_q, bank)
    counts = knot_counts(front.seg)
    trained, reject = classify(counts, min_count, min_occupied)
    knots = [k for k in range(NUM_KNOTS) if trained[k]]
    h1 = h_out_norm(bank)

    # Columns in units of 2^-34, every sample of the pass
    hat = None
    if problem == PROB_KNOTS:
        hat = hat_parts(front)
        a_lo_i, a_lo_q, a_hi_i, a_hi_q = hat
        columns = []
        bounds = []
        for k in knots:
            on_low = front.seg == k
            on_high = front.seg + 1 == k
            peak = _abs_max(a_lo_i[on_low], a_lo_q[on_low], a_hi_i[on_high], a_hi_q[on_high])
            bounds.append(h1 * peak)
            columns.append(h_out_filter(*knot_hat(front, hat, k), bank))
        size = len(knots)
    elif problem == PROB_HOUT:
        shared = _abs_max(front.w_i, front.w_q) << (COL_FRAC - model.SAMPLE_FRAC)
        columns = []
        for t in range(TAPS):
            columns.append((_delayed(front.w_i, t) << (COL_FRAC - model.SAMPLE_FRAC),
                            _delayed(front.w_q, t) << (COL_FRAC - model.SAMPLE_FRAC)))
        bounds = [shared] * TAPS
        size = TAPS
    elif problem == PROB_HIN:
        jac = jacobian(front, bank)
        z_peak = _abs_max(front.z_i, front.z_q)
        spread = (np.abs(front.gain_i) + np.abs(front.gain_q)
                  + LAMBDA_G_WEIGHT * np.maximum(np.abs(jac.g_i), np.abs(jac.g_q)))
        lam = int(np.max(spread))
        shared = h1 * min(D_BOUND_MAX, ((lam * z_peak) >> LAMBDA_SHIFT) + 1)
        columns = [h_out_filter(jac.d_i[u], jac.d_q[u], bank) for u in range(2 * TAPS)]
        bounds = [shared] * (2 * TAPS)
        size = 2 * TAPS
    else:
        raise ValueError(f"unknown problem {problem}")

    rhs_bound = _abs_max(front.e_i[HISTORY:], front.e_q[HISTORY:])
    rhs_shift, rhs_exp = block_exponent(rhs_bound)
    shifts = [block_exponent(bound)[0] for bound in bounds]
    col_exp = [block_exponent(bound)[1] for bound in bounds]

    result = Result(problem, cap_len, counts, trained, reject, size, col_exp, rhs_exp,
                    bounds, rhs_bound, knots, front=front, hat=hat)

    # Mantissas of the summed samples, one row per unknown
    summed = cap_len - HISTORY
    result.mant_i = np.zeros((size, summed), dtype=np.int64)
    result.mant_q = np.zeros((size, summed), dtype=np.int64)
    for j, (col_i, col_q) in enumerate(columns):
        result.mant_i[j] = mantissa(col_i[HISTORY:], shifts[j])
        result.mant_q[j] = mantissa(col_q[HISTORY:], shifts[j])
    result.target_i = mantissa(front.e_i[HISTORY:], rhs_shift)
    result.target_q = mantissa(front.e_q[HISTORY:], rhs_shift)

    # M = sum conj(mant_i) mant_j and m = sum conj(mant_i) mant_t
    xi, xq = result.mant_i, result.mant_q
    result.gram_i = xi @ xi.T + xq @ xq.T
    result.gram_q = xi @ xq.T - xq @ xi.T
    result.cross_i = xi @ result.target_i + xq @ result.target_q
    result.cross_q = xi @ result.target_q - xq @ result.target_i
    if problem == PROB_HIN:
        result.gram_q = np.zeros_like(result.gram_q)
        result.cross_q = np.zeros_like(result.cross_q)
    limit = 1 << (GRAM_W - 1)
    for array in (result.gram_i, result.gram_q, result.cross_i, result.cross_q):
        if array.size and (array.min() < -limit or array.max() >= limit):
            raise OverflowError("a sum leaves the 48-bit accumulator")
    return result


# =============================================================================
# Column records
# =============================================================================

@dataclass
class Record:
    """One column record: sample n, lane, slots and target mantissa."""

    n: int
    lane: int
    valid: list
    unknown: list
    knot: list
    mant_i: list
    mant_q: list
    target_i: int
    target_q: int


def records(result):
    """The column record of every summed sample, in sample order."""
    size = SLOTS[result.problem]
    index_of = {k: j for j, k in enumerate(result.knots)}
    seg = result.front.seg
    for n in range(HISTORY, result.cap_len):
        column = n - HISTORY
        valid = [False] * REC_SLOTS
        unknown = [0] * REC_SLOTS
        knot = [None] * REC_SLOTS
        mant_i = [0] * REC_SLOTS
        mant_q = [0] * REC_SLOTS
        if result.problem == PROB_KNOTS:
            seen = set()
            for slot in range(REC_SLOTS):
                k = int(seg[n - slot // 2]) + (slot % 2)
                knot[slot] = k
                if k in seen:
                    continue
                seen.add(k)
                if k in index_of:
                    j = index_of[k]
                    valid[slot] = True
                    unknown[slot] = j
                    mant_i[slot] = int(result.mant_i[j, column])
                    mant_q[slot] = int(result.mant_q[j, column])
        else:
            for slot in range(size):
                valid[slot] = True
                unknown[slot] = slot
                mant_i[slot] = int(result.mant_i[slot, column])
                mant_q[slot] = int(result.mant_q[slot, column])
        yield Record(n, n % 2, valid, unknown, knot, mant_i, mant_q,
                     int(result.target_i[column]), int(result.target_q[column]))


# =============================================================================
# Step sequence
# =============================================================================

def step_sequence(slots):
    """Steps of one record: ('gram', i, k) row by row, each row closed by ('cross', i)."""
    steps = []
    for i in range(slots):
        for k in range(i, slots):
            steps.append(("gram", i, k))
        steps.append(("cross", i, i))
    return steps


def gram_word(row, col):
    return col * (col + 1) // 2 + row


def step_entry(step, record):
    """(kind, row, col) of the entry a step updates, or None for an idle step."""
    kind, i, k = step
    if kind == "cross":
        if not record.valid[i]:
            return None
        return ("cross", record.unknown[i], 0)
    if not (record.valid[i] and record.valid[k]):
        return None
    row, col = sorted((record.unknown[i], record.unknown[k]))
    return ("gram", row, col)


def step_word(problem, position, entry):
    """RAM word of a step at a position of the sequence."""
    if problem == PROB_HIN:
        return position // 2
    kind, row, col = entry
    if kind == "cross":
        return CROSS_WORD_BASE + row
    return gram_word(row, col)


def step_product(step, record):
    """The product a step adds, as (I, Q), before PROB_HIN drops Q."""
    kind, i, k = step
    a_i, a_q = record.mant_i[i], record.mant_q[i]
    if kind == "cross":
        b_i, b_q = record.target_i, record.target_q
    else:
        b_i, b_q = record.mant_i[k], record.mant_q[k]
        if record.unknown[i] > record.unknown[k]:
            a_i, a_q, b_i, b_q = b_i, b_q, a_i, a_q
    return a_i * b_i + a_q * b_q, a_i * b_q - a_q * b_i


def accumulate(result, record_list=None):
    """M and m by walking every record through its lane's step sequence."""
    problem = result.problem
    steps = step_sequence(SLOTS[problem])
    lanes = [dict(), dict()]
    for record in record_list if record_list is not None else records(result):
        entries = lanes[record.lane]
        for step in steps:
            entry = step_entry(step, record)
            if entry is None:
                continue
            prod_i, prod_q = step_product(step, record)
            if problem == PROB_HIN:
                prod_q = 0
            old_i, old_q = entries.get(entry, (0, 0))
            entries[entry] = (old_i + prod_i, old_q + prod_q)
    total = {}
    for entries in lanes:
        for entry, (value_i, value_q) in entries.items():
            old_i, old_q = total.get(entry, (0, 0))
            total[entry] = (old_i + value_i, old_q + value_q)
    return total


def lane_touches(problem, record_list, start_cycles):
    """Per lane, the (cycle, word, step) of every step that updates an entry.

    ``start_cycles`` maps sample n to the cycle its record's first step takes,
    up to a constant offset that is the same for every sample.
    """
    steps = step_sequence(SLOTS[problem])
    per_cycle = STEPS_PER_CYCLE[problem]
    touches = ([], [])
    for record in record_list:
        start = start_cycles[record.n]
        last_word = None
        for position, step in enumerate(steps):
            entry = step_entry(step, record)
            if entry is None:
                continue
            word = step_word(problem, position, entry)
            cycle = start + position // per_cycle
            # Two steps of one cycle share a word at PROB_HIN, one update
            if per_cycle == 2 and word == last_word:
                continue
            last_word = word
            touches[record.lane].append((cycle, word, step))
    return touches


def recurrence_gaps(touches):
    """Counter of cycles between successive updates of one word in a lane."""
    gaps = Counter()
    for lane in touches:
        last = {}
        for cycle, word, _ in lane:
            if word in last:
                gaps[cycle - last[word]] += 1
            last[word] = cycle
    return gaps


def reachable_gaps(problem, highest, max_delay=None):
    """Gaps up to ``highest`` that the step sequence allows between two updates
    of one entry in a lane, with replay gaps of up to ``max_delay`` cycles
    (unbounded by default) between a lane's records.

    A diagonal entry can only recur at a diagonal step, an off-diagonal one at
    an off-diagonal step and a cross entry at a cross step. Only the knot
    problem maps slots to entries by data, so the others recur once a record.
    """
    steps = step_sequence(SLOTS[problem])
    per_cycle = STEPS_PER_CYCLE[problem]
    period = 2 * ACCUM_T[problem]

    def kind(step):
        if step[0] == "cross":
            return "cross"
        return "diagonal" if step[1] == step[2] else "gram"

    reach = set()
    if problem != PROB_KNOTS:
        base = {period}
    else:
        base = set()
        for first, step_a in enumerate(steps):
            for second, step_b in enumerate(steps):
                if kind(step_a) == kind(step_b):
                    base.add(period - first // per_cycle + second // per_cycle)
    for gap in base:
        top = highest if max_delay is None else min(highest, gap + max_delay)
        for value in range(gap, top + 1):
            reach.add(value)
    return {gap for gap in reach if gap <= highest}
