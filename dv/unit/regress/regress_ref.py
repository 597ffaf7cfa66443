#!/usr/bin/env python3
# =============================================================================
# regress_ref.py : regression accumulator stimulus and reference check
# =============================================================================
"""Stimulus, records and checks of the regression accumulator unit test.

``gen`` writes the replay stream, working bank and settings of each case for
the testbench. ``check`` compares what the testbench captured with the
fixed-point model of the regression (bit-exact) and with a double-precision
evaluation (the accuracy bound). ``records`` writes the column records of a
case, and ``overhead`` compares the measured cycle counts with the cycle
formula.
"""

import argparse
import math
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import tdv_model as model  # noqa: E402
import tdv_regress_model as rm  # noqa: E402

PROB_KNOTS, PROB_HOUT, PROB_HIN = rm.PROB_KNOTS, rm.PROB_HOUT, rm.PROB_HIN
HISTORY = rm.HISTORY
NUM_KNOTS = rm.NUM_KNOTS
TAPS = rm.TAPS
Z_W = rm.Z_W
Z_FRAC = rm.Z_FRAC
TOLERANCE = 2.0 ** -12
GAP_LOW = 2
GAP_HIGH = 8
SPEC = os.path.join(ROOT, "doc", "adaptation.rst")

# Settings of each case:
#   problem, cap_len      problem and triples per pass
#   shape                 replay content (ofdm, limiter, extrap, constant, six_knots,
#                         recurrence, window16)
#   min_count, min_occ    knot classing limits
#   knot_range            knot range R of the working bank
#   gap                   percentage of cycles with replay valid low (default 20)
#   reset_at              reset at this triple of the accumulation pass
#   abort                 aborts in the scan pass, the accumulation pass and the load
#   reject                the rejection the case is built for
#   cycles                the case times the cycle formula (no gap, abort or reset)
CASES = {
    "knots_16k":       dict(problem=PROB_KNOTS, cap_len=16384, shape="ofdm", min_count=16,
                            min_occ=8, knot_range=0.6, gap=0, cycles=True),
    "hout_16k":        dict(problem=PROB_HOUT, cap_len=16384, shape="ofdm", min_count=16,
                            min_occ=8, gap=0, cycles=True),
    "hin_16k":         dict(problem=PROB_HIN, cap_len=16384, shape="ofdm", min_count=16,
                            min_occ=8, gap=0, cycles=True),
    "knots_64":        dict(problem=PROB_KNOTS, cap_len=64, shape="ofdm", min_count=3,
                            min_occ=2, gap=0, cycles=True),
    "hout_64":         dict(problem=PROB_HOUT, cap_len=64, shape="ofdm", min_count=1,
                            min_occ=2, gap=0, cycles=True),
    "hin_64":          dict(problem=PROB_HIN, cap_len=64, shape="ofdm", min_count=1,
                            min_occ=2, gap=0, cycles=True),
    "knots_2k":        dict(problem=PROB_KNOTS, cap_len=2048, shape="ofdm", min_count=16,
                            min_occ=8),
    "hout_2k":         dict(problem=PROB_HOUT, cap_len=2048, shape="ofdm", min_count=16,
                            min_occ=8),
    "hin_2k":          dict(problem=PROB_HIN, cap_len=2048, shape="ofdm", min_count=16,
                            min_occ=8),
    "knots_limiter":   dict(problem=PROB_KNOTS, cap_len=4096, shape="limiter", min_count=16,
                            min_occ=8, knot_range=1.0),
    "knots_extrap":    dict(problem=PROB_KNOTS, cap_len=4096, shape="extrap", min_count=16,
                            min_occ=8, knot_range=1.0),
    "hin_clamp":       dict(problem=PROB_HIN, cap_len=2048, shape="ofdm", min_count=16,
                            min_occ=8, knot_range=0.6),
    "knots_reset_ram": dict(problem=PROB_KNOTS, cap_len=1024, shape="ofdm", min_count=16,
                            min_occ=2, knot_range=1.5),
    "knots_abort":     dict(problem=PROB_KNOTS, cap_len=1024, shape="ofdm", min_count=16,
                            min_occ=2, knot_range=1.5, abort=1),
    "hout_reset_pass": dict(problem=PROB_HOUT, cap_len=256, shape="ofdm", min_count=4,
                            min_occ=4, reset_at=100),
    "knots_six_sparse": dict(problem=PROB_KNOTS, cap_len=1034, shape="six_knots", min_count=512,
                             min_occ=2, gap=0, reject=True, cycles=True),
    "const_envelope":  dict(problem=PROB_KNOTS, cap_len=1024, shape="constant", min_count=16,
                            min_occ=8, reject=True),
    "const_env_hin":   dict(problem=PROB_HIN, cap_len=1024, shape="constant", min_count=16,
                            min_occ=8, reject=True),
    "knots_recurrence": dict(problem=PROB_KNOTS, cap_len=512, shape="recurrence", min_count=1,
                             min_occ=2, gap=0),
    "knots_window16":  dict(problem=PROB_KNOTS, cap_len=512, shape="window16", min_count=1,
                            min_occ=2, gap=0),
}


# =============================================================================
# Stimulus
# =============================================================================

def band_limited(rng, length, rms):
    """Complex Gaussian noise low-passed to about 0.4 of the rate."""
    white = rng.standard_normal(length + 64) + 1j * rng.standard_normal(length + 64)
    taps = np.sinc(0.8 * (np.arange(33) - 16)) * np.hamming(33)
    shaped = np.convolve(white, taps, mode="same")[32:32 + length]
    return shaped * rms / np.sqrt(np.mean(np.abs(shaped) ** 2))


def amplifier(u, rng, noise_db=-55.0):
    """Wiener-Hammerstein amplifier with soft compression and noise."""
    pre = np.array([1.0, 0.08 - 0.05j, -0.02j])
    post = np.array([1.0, -0.05 + 0.03j, 0.01])
    a = np.convolve(u, pre)[:len(u)]
    mag = np.abs(a)
    b = a * (1.0 - 0.15 * mag ** 2) * np.exp(0.2j * mag ** 2)
    y = np.convolve(b, post)[:len(u)]
    power = np.mean(np.abs(y) ** 2)
    noise = np.sqrt(power * 10 ** (noise_db / 10) / 2)
    y = y + noise * (rng.standard_normal(len(u)) + 1j * rng.standard_normal(len(u)))
    return y / (np.vdot(u, y) / np.vdot(u, u)).conjugate()


def quantize(values, width, frac):
    codes = np.round(values * (1 << frac)).astype(np.int64)
    return model.sat(codes, width)


# Segments of the recurrence case. Each block places one knot entry in a lane
# at steps of two records of that lane (samples n and n + 2) and delays the
# triples after n by the replay gaps given. Offsets are relative to n.
FILLER = (25, 28)
RECURRENCE_BLOCKS = (
    # (15,15) then (0,0): 2 cycles plus the replay gap
    ({-7: -1, 2: 0}, {}),
    ({-7: -1, 2: 0}, {2: 1}),
    ({-7: -1, 2: 0}, {2: 2}),
    ({-7: -1, 2: 0}, {1: 1, 2: 1}),
    ({-7: -1, 2: 0}, {1: 3}),
    ({-7: -1, 2: 0}, {2: 4}),
    ({-7: -1, 2: 0}, {2: 5}),
    ({-7: -1, 2: 0}, {1: 6}),
    # (14,14) then (0,0) and (14,15) then (0,1): 5 cycles
    ({-7: 0, 2: 0}, {}),
    ({-7: 0, 2: 0}, {2: 1}),
    ({-7: 0, 2: 0}, {2: 3}),
    # (14,15) then (0,2): 6 cycles
    ({-7: 0, 1: 0, 2: 1}, {}),
    # (14,15) then (0,3): 7 cycles
    ({-7: 0, 1: -1, 2: 1}, {}),
    # (13,15) then (0,1): 8 cycles
    ({-7: 0, -6: -1, 2: 0}, {}),
)
BLOCK_SPAN = 11


def recurrence_segments(length, rng):
    """Segment and replay-gap sequences of the recurrence case."""
    segments = np.array([FILLER[n % 2] for n in range(length)], dtype=np.int64)
    delays = np.zeros(length, dtype=np.int64)
    n = HISTORY + 8
    base = 3
    for parity in (0, 1):
        for pattern, gaps in RECURRENCE_BLOCKS:
            if n % 2 != parity:
                n += 1
            if n + BLOCK_SPAN >= length:
                raise ValueError("recurrence case too short")
            for offset, knot in pattern.items():
                segments[n + offset] = base + knot
            for offset, gap in gaps.items():
                delays[n + offset] = gap
            base = 3 + (base + 2) % 18
            n += BLOCK_SPAN
    tail = n + 8
    segments[tail:] = rng.integers(0, 31, size=length - tail)
    return segments, delays


def window16_segments(length):
    """Segments 0, 2, ..., 30 in turn, so every window of eight names 16 knots."""
    return np.array([2 * (n % 16) for n in range(length)], dtype=np.int64)


def six_knot_segments(length):
    """Segments 0, 2 and 4 in turn: knots 0 to 5 each get a third of the samples."""
    return np.array([2 * (n % 3) for n in range(length)], dtype=np.int64)


def from_segments(segments, rng):
    """z on the middle part of each segment with a random phase, for h_in of
    identity and a knot range of 1.0, so that v = z and s(n) is the segment."""
    width = (1 << Z_FRAC) / 31.0
    radius = (segments + rng.uniform(0.3, 0.7, size=len(segments))) * width
    phase = rng.uniform(0.0, 2.0 * np.pi, size=len(segments))
    z = radius * np.exp(1j * phase) / (1 << Z_FRAC)
    return z


def make_case(name, spec, seed):
    rng = np.random.default_rng(seed)
    length = spec["cap_len"]
    shape = spec["shape"]
    delays = np.zeros(length, dtype=np.int64)
    planned = None
    if shape == "constant":
        u = 0.5 * np.exp(2j * np.pi * rng.uniform(size=length))
        z = u.copy()
    elif shape in ("six_knots", "recurrence", "window16"):
        if shape == "six_knots":
            planned = six_knot_segments(length)
        elif shape == "window16":
            planned = window16_segments(length)
        else:
            planned, delays = recurrence_segments(length, rng)
        z = from_segments(planned, rng)
        u = 0.9 * z + 0.01 * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        u = np.clip(u.real, -0.999, 0.999) + 1j * np.clip(u.imag, -0.999, 0.999)
    else:
        u = band_limited(rng, length, 0.25)
        if shape in ("limiter", "extrap"):
            mag = np.abs(u)
            u = np.where(mag > 0.7, u * 0.7 / np.maximum(mag, 1e-12), u)
        if shape == "extrap":
            peaks = rng.choice(np.arange(HISTORY + 8, length), size=6, replace=False)
            u[peaks] = u[peaks] / np.maximum(np.abs(u[peaks]), 1e-12) * rng.uniform(0.85, 0.95, 6)
        u = np.clip(u.real, -0.999, 0.999) + 1j * np.clip(u.imag, -0.999, 0.999)
        z = amplifier(u, rng)

    if planned is not None:
        bank = model.DpdBank.random(rng, range_low=1.0, range_high=1.0)
        bank.h_in[:] = 0
        bank.h_in[0, 0] = model.COEF_ONE
        bank.knot_scale = model.KNOT_SCALE_RESET
    elif "knot_range" in spec:
        bank = model.DpdBank.random(rng, range_low=spec["knot_range"],
                                    range_high=spec["knot_range"])
    else:
        bank = model.DpdBank.random(rng, range_low=1.2, range_high=1.5)

    data = dict(z_i=quantize(z.real, Z_W, Z_FRAC), z_q=quantize(z.imag, Z_W, Z_FRAC),
                u_i=quantize(u.real, 16, 15), u_q=quantize(u.imag, 16, 15), bank=bank,
                delays=delays)
    data["x_i"] = data["u_i"].copy()
    data["x_q"] = data["u_q"].copy()
    if planned is not None:
        front = rm.post_inverse(data["z_i"], data["z_q"], data["u_i"], data["u_q"], bank)
        if not np.array_equal(front.seg, planned):
            raise ValueError(f"{name}: the replay does not place the planned segments")
    return data


def write_case(directory, name, spec, data, seed, gap=None):
    base = os.path.join(directory, name)
    with open(base + ".replay", "w") as handle:
        for n in range(spec["cap_len"]):
            handle.write(f"{data['z_i'][n]} {data['z_q'][n]} {data['x_i'][n]} {data['x_q'][n]} "
                         f"{data['u_i'][n]} {data['u_q'][n]} {data['delays'][n]}\n")
    with open(base + ".bank", "w") as handle:
        for word in data["bank"].to_words():
            handle.write(f"{word}\n")
    with open(base + ".cfg", "w") as handle:
        handle.write(f"{spec['problem']} {spec['cap_len']} {spec['min_count']} {spec['min_occ']} "
                     f"{spec.get('gap', 20) if gap is None else gap} {spec.get('reset_at', 0)} "
                     f"{seed} {spec.get('abort', 0)}\n")


def case_seed(name, seed):
    return seed * 1000 + list(CASES).index(name)


def fixed_reference(spec, data):
    return rm.regress(spec["problem"], data["z_i"], data["z_q"], data["u_i"], data["u_q"],
                      data["bank"], spec["min_count"], spec["min_occ"])


# =============================================================================
# Double-precision reference
# =============================================================================

def delayed(x, t):
    out = np.zeros_like(x)
    out[t:] = x[:len(x) - t]
    return out


def float_reference(spec, data, exact):
    """A, b and E in double precision from the fixed-point post-inverse."""
    bank = data["bank"]
    front = exact.front
    length = spec["cap_len"]
    scale = 2.0 ** -15
    z = (front.z_i + 1j * front.z_q) * scale
    v = (front.v_i + 1j * front.v_q) * scale
    w = (front.w_i + 1j * front.w_q) * scale
    u = (data["u_i"] + 1j * data["u_q"]) * scale
    gain = (front.gain_i + 1j * front.gain_q) / 2.0 ** 16
    weight = front.frac / 2.0 ** 16
    seg = front.seg
    h_out = bank.h_out_complex()
    knots = bank.knots_complex()

    def through_h_out(column):
        return sum(h_out[t] * delayed(column, t) for t in range(TAPS))

    e = u - through_h_out(w)
    window = np.arange(length) >= HISTORY
    problem = spec["problem"]
    if problem == PROB_KNOTS:
        columns = []
        for k in exact.knots:
            hat = np.where(seg == k, 1.0 - weight, 0.0) + np.where(seg + 1 == k, weight, 0.0)
            columns.append(through_h_out(v * hat))
    elif problem == PROB_HOUT:
        columns = [delayed(w, t) for t in range(TAPS)]
    else:
        slope = (knots[seg + 1] - knots[seg]) * bank.scale_real()
        mag = np.abs(v)
        unit = np.where(mag > 0, v / np.where(mag > 0, mag, 1.0), 0.0)
        columns = []
        for t in range(TAPS):
            for direction in (1.0, 1j):
                dv = direction * delayed(z, t)
                d = gain * dv + slope * v * np.real(np.conj(unit) * dv)
                columns.append(through_h_out(d))

    phi = np.array(columns)[:, window] if columns else np.zeros((0, int(np.sum(window))))
    target = e[window]
    gram = np.conj(phi) @ phi.T
    cross = np.conj(phi) @ target
    if problem == PROB_HIN:
        gram = gram.real.astype(np.complex128)
        cross = cross.real.astype(np.complex128)
    return dict(gram=gram, cross=cross, energy=float(np.sum(np.abs(target) ** 2)))


# =============================================================================
# Testbench result
# =============================================================================

def read_result(path):
    result = dict(loads=[], col_exp={}, xfers=[])
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if fields[0] == "done":
                    result["reject"] = int(fields[1])
                    result["size"] = int(fields[2])
                    result["trained"] = int(fields[3], 16)
                    result["rhs_exp"] = int(fields[4])
                    result["passes"] = int(fields[5])
                    result["cycles"] = int(fields[6])
                elif fields[0] == "exp":
                    result["col_exp"][int(fields[1])] = int(fields[2])
                elif fields[0] == "load":
                    result["loads"].append(tuple(int(field) for field in fields[1:6]))
                elif fields[0] == "xfer":
                    result["xfers"].append(tuple(int(field) for field in fields[1:5]))
                else:
                    raise ValueError(fields[0])
            except (ValueError, IndexError):
                raise ValueError(f"{path}:{number}: unparsed line {line.strip()!r}")
    return result


def check_pacing(name, spec, got, failures):
    """Triples of a pass are T plus the replay gap apart; returns the
    accumulation pass's transfer cycles by sample."""
    start_cycles = {}
    per_pass = {}
    for pass_number, n, cycle, lost in got["xfers"]:
        per_pass.setdefault(pass_number, []).append((n, cycle, lost))
    accumulation_t = rm.ACCUM_T[spec["problem"]]
    for pass_number, transfers in sorted(per_pass.items()):
        period = rm.SCAN_T if pass_number == 1 else accumulation_t
        bad = 0
        for (n_prev, cycle_prev, _), (n, cycle, lost) in zip(transfers, transfers[1:]):
            if n != n_prev + 1:
                failures.append(f"pass {pass_number}: triple {n} follows triple {n_prev}")
                break
            if cycle - cycle_prev != period + lost:
                bad += 1
                if bad <= 3:
                    failures.append(f"pass {pass_number}: triple {n} taken {cycle - cycle_prev} "
                                    f"cycles after the one before with a replay gap of {lost}, "
                                    f"expected {period + lost}")
        if len(transfers) != spec["cap_len"]:
            failures.append(f"pass {pass_number}: {len(transfers)} triples, expected "
                            f"{spec['cap_len']}")
        if pass_number == 2:
            start_cycles = {n: cycle for n, cycle, _ in transfers}
    return start_cycles


def check(name, spec, data, directory):
    exact = fixed_reference(spec, data)
    path = os.path.join(directory, name + ".result")
    failures = []
    if not os.path.exists(path):
        print(f"FAIL {name}: no result file")
        return False
    try:
        got = read_result(path)
    except ValueError as error:
        print(f"FAIL {name}: {error}")
        return False
    if "reject" not in got:
        print(f"FAIL {name}: run ended without done")
        return False

    # Classing, size and exponents
    if "reject" in spec and exact.reject != spec["reject"]:
        failures.append(f"stimulus gives reject {int(exact.reject)}, built for {int(spec['reject'])}")
    if got["trained"] != exact.mask():
        failures.append(f"trained mask {got['trained']:08x}, expected {exact.mask():08x}")
    if got["reject"] != int(exact.reject):
        failures.append(f"knot reject {got['reject']}, expected {int(exact.reject)}")
    if got["size"] != exact.size:
        failures.append(f"size {got['size']}, expected {exact.size}")
    passes = 1 if exact.reject else 2
    if got["passes"] != passes:
        failures.append(f"{got['passes']} replay passes, expected {passes}")
    if not exact.reject:
        if got["rhs_exp"] != exact.rhs_exp:
            failures.append(f"rhs exponent {got['rhs_exp']}, expected {exact.rhs_exp}")
        for j in range(exact.size):
            if got["col_exp"].get(j) != exact.col_exp[j]:
                failures.append(f"column exponent {j}: {got['col_exp'].get(j)}, "
                                f"expected {exact.col_exp[j]}")

    # Loaded entries, bit-exact and against the accuracy bound
    worst = 0.0
    expected = exact.loads()
    seen = set()
    wrong = 0
    if exact.reject:
        if got["loads"]:
            failures.append(f"{len(got['loads'])} loads after a rejection")
    else:
        approx = float_reference(spec, data, exact)
        col_exp = exact.col_exp
        for rhs, row, col, mant_i, mant_q in got["loads"]:
            key = (rhs, row, 0 if rhs else col)
            if rhs and col != 0:
                failures.append(f"entry {key} loaded with column {col}, expected 0")
            if key in seen:
                failures.append(f"entry {key} loaded twice")
            seen.add(key)
            if key not in expected:
                failures.append(f"entry {key} outside the problem")
                continue
            if (mant_i, mant_q) != expected[key]:
                wrong += 1
                if wrong <= 5:
                    failures.append(f"entry {key}: ({mant_i}, {mant_q}), expected "
                                    f"{expected[key]}")
            value = complex(mant_i, mant_q)
            if rhs:
                value *= 2.0 ** (col_exp[row] + exact.rhs_exp)
                reference = approx["cross"][row]
                allowed = TOLERANCE * math.sqrt(approx["gram"][row, row].real * approx["energy"])
            else:
                value *= 2.0 ** (col_exp[row] + col_exp[col])
                reference = approx["gram"][row, col]
                allowed = TOLERANCE * math.sqrt(approx["gram"][row, row].real
                                                * approx["gram"][col, col].real)
            error = abs(value - reference)
            ratio = error / allowed if allowed > 0 else (0.0 if error == 0 else math.inf)
            worst = max(worst, ratio)
            if ratio > 1.0:
                failures.append(f"entry {key}: {value:.6g} against {reference:.6g}, "
                                f"{ratio:.3f} of the bound")
        if wrong > 5:
            failures.append(f"{wrong} entries differ from the model in all")
        missing = len(expected) - len(seen & set(expected))
        if missing:
            failures.append(f"{missing} entries never loaded")

    # Pacing, recurrence gaps and wide windows
    start_cycles = check_pacing(name, spec, got, failures)
    extra = ""
    if spec["problem"] == PROB_KNOTS and not exact.reject:
        record_list = list(rm.records(exact))
        wide = sum(1 for record in record_list if sum(record.valid) == rm.REC_SLOTS)
        if spec["shape"] == "window16" and wide == 0:
            failures.append("no record has 16 valid slots")
        extra += f" records with 16 valid slots {wide}"
        if spec["shape"] == "recurrence":
            if len(start_cycles) != spec["cap_len"]:
                failures.append("accumulation pass incomplete, gaps not measured")
            else:
                touches = rm.lane_touches(spec["problem"], record_list, start_cycles)
                gaps = rm.recurrence_gaps(touches)
                reached = sorted(gap for gap in gaps if gap <= GAP_HIGH)
                reachable = rm.reachable_gaps(spec["problem"], GAP_HIGH)
                needed = sorted(gap for gap in reachable if gap >= GAP_LOW)
                missing_gaps = [gap for gap in needed if gaps[gap] == 0]
                print(f"  {name}: recurrence gaps reached "
                      + " ".join(f"{gap}:{gaps[gap]}" for gap in reached)
                      + f", reachable {GAP_LOW} to {GAP_HIGH}: {needed}")
                if missing_gaps:
                    failures.append(f"recurrence gaps {missing_gaps} not reached")

    if spec.get("cycles") and "cycles" in got:
        per_sample = rm.SCAN_T + (0 if exact.reject else rm.ACCUM_T[spec["problem"]])
        overhead = got["cycles"] - per_sample * spec["cap_len"]
        with open(os.path.join(directory, name + ".cycles"), "w") as handle:
            handle.write(f"{spec['problem']} {spec['cap_len']} {got['cycles']} {overhead} "
                         f"{exact.size} {int(exact.reject)}\n")
        extra += f" cycles={got['cycles']} O={overhead}"

    detail = (f"passes={got['passes']} n={got['size']} trained={int(np.sum(exact.trained))} "
              f"reject={got['reject']} loads={len(got['loads'])} "
              f"worst error {worst:.3f} of the bound{extra}")
    if failures:
        for line in failures[:12]:
            print(f"  {name}: {line}")
        print(f"FAIL {name}: {detail}")
        return False
    print(f"PASS {name}: exact, {detail}")
    return True


# =============================================================================
# Cycle formula
# =============================================================================

def spec_overheads():
    """(n, O) of each problem from the cycle table, O None where not yet given."""
    names = {"PROB_KNOTS": PROB_KNOTS, "PROB_HOUT": PROB_HOUT, "PROB_HIN": PROB_HIN}
    sizes = {PROB_KNOTS: None, PROB_HOUT: TAPS, PROB_HIN: 2 * TAPS}
    with open(SPEC) as handle:
        text = handle.read()
    table = text.split("Cycles per problem", 1)[1].split("\n\n", 2)[1]
    overheads = {}
    for block in re.split(r"\n\s*\* - ", "\n" + table)[1:]:
        cells = [" ".join(cell.split()) for cell in re.split(r"\n\s*- ", block)]
        problem = re.match(r"``(PROB_\w+)``(?:, (\d+) knots)?", cells[0])
        if not problem or len(cells) != 4:
            continue
        index = names[problem.group(1)]
        size = int(problem.group(2)) if problem.group(2) else sizes[index]
        value = cells[3].replace(",", "")
        overheads[index] = (size, int(value) if value.isdigit() else None)
    if len(overheads) != 3 or overheads[PROB_KNOTS][0] is None:
        raise ValueError("cycle table of the adaptation specification not parsed")
    rejected = re.search(r"A rejected problem takes\s+``16 CAP_LEN \+ (\d+)``", text)
    overheads["reject"] = int(rejected.group(1)) if rejected else None
    return overheads


def load_cycles(size):
    """Entries loaded for n unknowns, one a cycle."""
    return size * (size + 3) // 2


def overhead(names, directory):
    """O less the load must not depend on CAP_LEN and must match the table."""
    try:
        table = spec_overheads()
    except (OSError, IndexError, ValueError) as error:
        print(f"FAIL regress_cycles: {error}")
        return False
    measured = {}
    status = True
    for name in names:
        if not CASES[name].get("cycles"):
            continue
        path = os.path.join(directory, name + ".cycles")
        if not os.path.exists(path):
            print(f"FAIL regress_cycles: no cycle count of {name}")
            status = False
            continue
        with open(path) as handle:
            problem, cap_len, cycles, fixed, size, reject = (
                int(field) for field in handle.read().split())
        if reject:
            if table["reject"] is None:
                print(f"PASS regress_cycles reject: {name} {cycles} cycles (16 CAP_LEN + "
                      f"{fixed}); not yet in the specification")
            elif fixed != table["reject"]:
                print(f"FAIL regress_cycles reject: {name} {cycles} cycles (16 CAP_LEN + "
                      f"{fixed}); the specification gives 16 CAP_LEN + {table['reject']}")
                status = False
            else:
                print(f"PASS regress_cycles reject: {name} {cycles} cycles (16 CAP_LEN + "
                      f"{fixed}) as specified")
            continue
        measured.setdefault(problem, []).append((name, cycles, fixed, size))
    for problem, rows in sorted(measured.items()):
        label = rm.PROBLEM_NAMES[problem]
        bases = {fixed - load_cycles(size) for _, _, fixed, size in rows}
        text = ", ".join(f"{name} {cycles} cycles (n {size}, O {fixed})"
                         for name, cycles, fixed, size in rows)
        table_size, table_value = table[problem]
        if len(bases) != 1:
            print(f"FAIL regress_cycles {label}: O less the load depends on CAP_LEN: {text}")
            status = False
        elif min(bases) < 0:
            print(f"FAIL regress_cycles {label}: fewer cycles than the formula: {text}")
            status = False
        elif table_value is None:
            print(f"PASS regress_cycles {label}: {text}; O is not yet in the specification")
        elif table_value - load_cycles(table_size) not in bases:
            print(f"FAIL regress_cycles {label}: {text}; the specification gives O "
                  f"{table_value} at n {table_size}")
            status = False
        else:
            print(f"PASS regress_cycles {label}: {text}; O as specified ({table_value} at n "
                  f"{table_size})")
    return status


# =============================================================================
# Records
# =============================================================================

def write_records(name, spec, data, seed, directory, first, count, steps):
    exact = fixed_reference(spec, data)
    problem = spec["problem"]
    path = os.path.join(directory, name + ".records")
    last = spec["cap_len"] if count is None else min(spec["cap_len"], first + count)
    record_list = [record for record in rm.records(exact) if first <= record.n < last]
    with open(path, "w") as handle:
        handle.write(f"# case {name} seed {seed} problem {rm.PROBLEM_NAMES[problem]} "
                     f"cap_len {spec['cap_len']} min_count {spec['min_count']} "
                     f"min_occupied {spec['min_occ']}\n")
        handle.write("counts " + " ".join(str(int(c)) for c in exact.counts) + "\n")
        handle.write(f"trained {exact.mask():08x}\n")
        handle.write(f"reject {int(exact.reject)}\n")
        handle.write(f"size {exact.size}\n")
        handle.write("col_exp " + " ".join(str(c) for c in exact.col_exp) + "\n")
        handle.write(f"rhs_exp {exact.rhs_exp}\n")
        handle.write("col_bound " + " ".join(str(b) for b in exact.col_bound) + "\n")
        handle.write(f"rhs_bound {exact.rhs_bound}\n")
        handle.write("# rec n lane target_i target_q, then slots 0 to 15 as "
                     "valid:unknown:mant_i:mant_q (0:-:-:- when invalid)\n")
        for record in record_list:
            slots = []
            for slot in range(rm.REC_SLOTS):
                if record.valid[slot]:
                    slots.append(f"1:{record.unknown[slot]}:{record.mant_i[slot]}:"
                                 f"{record.mant_q[slot]}")
                else:
                    slots.append("0:-:-:-")
            handle.write(f"rec {record.n} {record.lane} {record.target_i} {record.target_q} "
                         + " ".join(slots) + "\n")
        if not exact.reject:
            handle.write("# sum rhs row col value_i value_q\n")
            for (rhs, row, col), (value_i, value_q) in sorted(exact.loads().items()):
                handle.write(f"sum {rhs} {row} {col} {value_i} {value_q}\n")
    print(f"{path}: {len(record_list)} records")

    if steps:
        period = rm.ACCUM_T[problem]
        start_cycles = {}
        cycle = 0
        for n in range(spec["cap_len"]):
            cycle += period + int(data["delays"][n])
            start_cycles[n] = cycle
        touches = rm.lane_touches(problem, record_list, start_cycles)
        path = os.path.join(directory, name + ".steps")
        with open(path, "w") as handle:
            handle.write("# lane cycle word step, cycle counted from the record of n = 0 "
                         "with no replay gap beyond the case's own\n")
            for lane, lane_touches in enumerate(touches):
                for cycle, word, step in lane_touches:
                    handle.write(f"{lane} {cycle} {word} {step[0]} {step[1]} {step[2]}\n")
        print(f"{path}: {sum(len(t) for t in touches)} updates")


# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("gen", "check", "list", "records", "overhead"))
    parser.add_argument("cases", nargs="*")
    parser.add_argument("--dir", default="build/unit_regress")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap", type=int, default=None,
                        help="replay gap percentage for every case")
    parser.add_argument("--first", type=int, default=HISTORY, help="first record to write")
    parser.add_argument("--count", type=int, default=None, help="records to write")
    parser.add_argument("--steps", action="store_true", help="also write the lane steps")
    args = parser.parse_args()
    if args.mode == "list":
        print(" ".join(CASES))
        return 0
    names = args.cases or list(CASES)
    for name in names:
        if name not in CASES:
            print(f"FAIL regress_ref: no case {name}")
            return 1
    os.makedirs(args.dir, exist_ok=True)
    if args.mode == "overhead":
        return 0 if overhead(names, args.dir) else 1
    status = 0
    for name in names:
        spec = CASES[name]
        seed = case_seed(name, args.seed)
        data = make_case(name, spec, seed)
        if args.mode == "gen":
            write_case(args.dir, name, spec, data, seed, args.gap)
        elif args.mode == "records":
            write_records(name, spec, data, seed, args.dir, args.first, args.count, args.steps)
        elif not check(name, spec, data, args.dir):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
