#!/usr/bin/env python3
# =============================================================================
# regress_ref.py : regression accumulator stimulus and reference check
# =============================================================================
"""Replay data, working banks and reference Gram matrices for tdv_regress.

``gen`` writes, per case, the replay stream, the working bank and the run
settings that the testbench reads. ``check`` rebuilds A and b from the
mantissas and exponents the testbench captured at the load port and compares
them with A and b evaluated here in double precision from the adaptation
specification, section 3. The post-inverse front end (v, r, s, f, G and w) is
taken from the project model, which is bit-exact to the datapath
specification, and everything after it is computed without rounding.
"""

import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import tdv_model as model  # noqa: E402

PROB_KNOTS, PROB_HOUT, PROB_HIN = 0, 1, 2
HISTORY = 14
Z_W = 18
Z_FRAC = 15
NUM_KNOTS = 32
TAPS = 8
TOLERANCE = 2.0 ** -12

# name: problem, capture length, replay shape, knot minimum count and
# occupied minimum, bank seed, gap percentage, reset cycle (0 for none), and
# whether the run is aborted in the scan pass, an accumulation pass and the load
# before its final start
CASES = {
    "knots_64":       dict(problem=PROB_KNOTS, cap_len=64, shape="ofdm", min_count=3, min_occ=2),
    "hout_64":        dict(problem=PROB_HOUT, cap_len=64, shape="ofdm", min_count=1, min_occ=2),
    "hin_64":         dict(problem=PROB_HIN, cap_len=64, shape="ofdm", min_count=1, min_occ=2),
    "knots_2k":       dict(problem=PROB_KNOTS, cap_len=2048, shape="ofdm", min_count=16, min_occ=8),
    "hout_2k":        dict(problem=PROB_HOUT, cap_len=2048, shape="ofdm", min_count=16, min_occ=8),
    "hin_2k":         dict(problem=PROB_HIN, cap_len=2048, shape="ofdm", min_count=16, min_occ=8),
    "knots_limiter":  dict(problem=PROB_KNOTS, cap_len=4096, shape="limiter", min_count=16,
                           min_occ=8, knot_range=1.0),
    "knots_extrap":   dict(problem=PROB_KNOTS, cap_len=4096, shape="extrap", min_count=16,
                           min_occ=8, knot_range=1.0),
    "const_envelope": dict(problem=PROB_KNOTS, cap_len=1024, shape="constant", min_count=16,
                           min_occ=8),
    "const_env_hin":  dict(problem=PROB_HIN, cap_len=1024, shape="constant", min_count=16,
                           min_occ=8),
    "hin_clamp":      dict(problem=PROB_HIN, cap_len=2048, shape="ofdm", min_count=16, min_occ=8,
                           knot_range=0.6),
    "reset_mid_pass": dict(problem=PROB_HOUT, cap_len=256, shape="ofdm", min_count=4, min_occ=4,
                           reset_at=1500),
    "knots_32_16k":   dict(problem=PROB_KNOTS, cap_len=16384, shape="ofdm", min_count=16,
                           min_occ=8, knot_range=0.6),
    "hout_16k":       dict(problem=PROB_HOUT, cap_len=16384, shape="ofdm", min_count=16,
                           min_occ=8),
    "hin_16k":        dict(problem=PROB_HIN, cap_len=16384, shape="ofdm", min_count=16,
                           min_occ=8),
    "abort_restart":  dict(problem=PROB_KNOTS, cap_len=1024, shape="ofdm", min_count=16,
                           min_occ=8, abort=1),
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


def make_case(name, spec, seed):
    rng = np.random.default_rng(seed)
    length = spec["cap_len"]
    shape = spec["shape"]
    if shape == "constant":
        u = 0.5 * np.exp(2j * np.pi * rng.uniform(size=length))
        z = u.copy()
    else:
        u = band_limited(rng, length, 0.25)
        if shape == "limiter":
            mag = np.abs(u)
            u = np.where(mag > 0.7, u * 0.7 / np.maximum(mag, 1e-12), u)
        if shape == "extrap":
            mag = np.abs(u)
            u = np.where(mag > 0.7, u * 0.7 / np.maximum(mag, 1e-12), u)
            peaks = rng.choice(np.arange(HISTORY + 8, length), size=6, replace=False)
            u[peaks] = u[peaks] / np.maximum(np.abs(u[peaks]), 1e-12) * rng.uniform(0.85, 0.95, 6)
        u = np.clip(u.real, -0.999, 0.999) + 1j * np.clip(u.imag, -0.999, 0.999)
        z = amplifier(u, rng)

    if "knot_range" in spec:
        bank = model.DpdBank.random(rng, range_low=spec["knot_range"],
                                    range_high=spec["knot_range"])
    else:
        bank = model.DpdBank.random(rng, range_low=1.2, range_high=1.5)

    u_i = quantize(u.real, 16, 15)
    u_q = quantize(u.imag, 16, 15)
    z_i = quantize(z.real, Z_W, Z_FRAC)
    z_q = quantize(z.imag, Z_W, Z_FRAC)
    x_i = u_i.copy()
    x_q = u_q.copy()
    return dict(z_i=z_i, z_q=z_q, x_i=x_i, x_q=x_q, u_i=u_i, u_q=u_q, bank=bank)


def write_case(directory, name, spec, data, seed, gap=None):
    base = os.path.join(directory, name)
    with open(base + ".replay", "w") as handle:
        for n in range(spec["cap_len"]):
            handle.write(f"{data['z_i'][n]} {data['z_q'][n]} {data['x_i'][n]} {data['x_q'][n]} "
                         f"{data['u_i'][n]} {data['u_q'][n]}\n")
    with open(base + ".bank", "w") as handle:
        for word in data["bank"].to_words():
            handle.write(f"{word}\n")
    with open(base + ".cfg", "w") as handle:
        handle.write(f"{spec['problem']} {spec['cap_len']} {spec['min_count']} {spec['min_occ']} "
                     f"{spec.get('gap', 20) if gap is None else gap} {spec.get('reset_at', 0)} {seed} "
                     f"{spec.get('abort', 0)}\n")


# =============================================================================
# Reference
# =============================================================================

def delayed(x, t):
    out = np.zeros_like(x)
    out[t:] = x[:len(x) - t]
    return out


def reference(spec, data):
    bank = data["bank"]
    length = spec["cap_len"]
    z_i, z_q = data["z_i"], data["z_q"]

    # Fixed-point front end, as the datapath specification defines it
    v_i, v_q = model.dpd_input_filter(z_i, z_q, bank)
    r, seg, frac, g_i, g_q = model.dpd_gain(v_i, v_q, bank)
    w_i = model.sat(model.rnd(v_i * g_i - v_q * g_q, 16), 18)
    w_q = model.sat(model.rnd(v_i * g_q + v_q * g_i, 16), 18)

    # Everything after it in double precision
    scale = 2.0 ** -15
    z = (z_i + 1j * z_q) * scale
    v = (v_i + 1j * v_q) * scale
    w = (w_i + 1j * w_q) * scale
    u = (data["u_i"] + 1j * data["u_q"]) * scale
    gain = (g_i + 1j * g_q) / 2.0 ** 16
    weight = frac / 2.0 ** 16
    h_out = bank.h_out_complex()
    knots = bank.knots_complex()

    def through_h_out(column):
        return sum(h_out[t] * delayed(column, t) for t in range(TAPS))

    p = through_h_out(w)
    e = u - p

    # Knot classes
    window = np.arange(length) >= HISTORY
    counts = np.zeros(NUM_KNOTS, dtype=np.int64)
    for k in range(NUM_KNOTS):
        counts[k] = np.sum(window & ((seg == k) | (seg + 1 == k)))
    trained = counts >= spec["min_count"]
    reject = int(np.sum(trained)) < spec["min_occ"]

    problem = spec["problem"]
    if problem == PROB_KNOTS:
        columns = []
        for k in np.flatnonzero(trained):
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
    return dict(trained=trained, reject=reject, gram=gram, cross=cross,
                energy=float(np.sum(np.abs(target) ** 2)), counts=counts)


# =============================================================================
# Check
# =============================================================================

def read_result(path):
    result = dict(loads=[])
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "done":
                result["reject"] = int(fields[1])
                result["size"] = int(fields[2])
                result["trained"] = int(fields[3], 16)
                result["rhs_exp"] = int(fields[4])
                result["passes"] = int(fields[5])
            elif fields[0] == "exp":
                result.setdefault("col_exp", []).append(int(fields[2]))
            elif fields[0] == "load":
                result["loads"].append((int(fields[1]), int(fields[2]), int(fields[3]),
                                        int(fields[4]), int(fields[5])))
    return result


def check(name, spec, data, directory):
    ref = reference(spec, data)
    path = os.path.join(directory, name + ".result")
    failures = []
    if not os.path.exists(path):
        print(f"FAIL {name}: no result file")
        return False
    got = read_result(path)
    if "reject" not in got:
        print(f"FAIL {name}: run ended without done")
        return False

    mask = sum(1 << k for k in range(NUM_KNOTS) if ref["trained"][k])
    if got["trained"] != mask:
        failures.append(f"trained mask {got['trained']:08x}, expected {mask:08x}")
    if got["reject"] != int(ref["reject"]):
        failures.append(f"reject {got['reject']}, expected {int(ref['reject'])}")

    size = ref["gram"].shape[0]
    entries = size * (size + 1) // 2 + size
    if ref["reject"]:
        passes = 1
    elif spec["problem"] == PROB_HIN:
        passes = 1 + size * (size - 1) // 2
    else:
        passes = 1 + (entries + 7) // 8
    if got["passes"] != passes:
        failures.append(f"{got['passes']} replay passes, expected {passes}")
    worst = 0.0
    if ref["reject"]:
        if got["loads"]:
            failures.append(f"{len(got['loads'])} loads after a rejection")
    else:
        if got["size"] != size:
            failures.append(f"size {got['size']}, expected {size}")
        col_exp = got["col_exp"]
        seen = set()
        for rhs, row, col, mant_i, mant_q in got["loads"]:
            key = (rhs, row, col if not rhs else 0)
            if key in seen:
                failures.append(f"entry {key} loaded twice")
            seen.add(key)
            if row >= size or (not rhs and (col >= size or col < row)):
                failures.append(f"entry {key} outside the upper triangle")
                continue
            if spec["problem"] == PROB_HIN and mant_q != 0:
                failures.append(f"entry {key} has an imaginary part")
            value = complex(mant_i, mant_q)
            if rhs:
                value *= 2.0 ** (col_exp[row] + got["rhs_exp"])
                expected = ref["cross"][row]
                allowed = TOLERANCE * math.sqrt(ref["gram"][row, row].real * ref["energy"])
            else:
                value *= 2.0 ** (col_exp[row] + col_exp[col])
                expected = ref["gram"][row, col]
                allowed = TOLERANCE * math.sqrt(ref["gram"][row, row].real
                                                * ref["gram"][col, col].real)
            error = abs(value - expected)
            ratio = error / allowed if allowed > 0 else (0.0 if error == 0 else math.inf)
            worst = max(worst, ratio)
            if ratio > 1.0:
                failures.append(f"entry {key}: {value:.6g} against {expected:.6g}")
        missing = entries - len(seen)
        if missing:
            failures.append(f"{missing} entries never loaded")

    detail = (f"passes={got['passes']} n={size} trained={int(np.sum(ref['trained']))} reject={int(ref['reject'])} "
              f"loads={len(got['loads'])} worst error {worst:.3f} of the bound")
    if failures:
        for line in failures[:10]:
            print(f"  {name}: {line}")
        print(f"FAIL {name}: {detail}")
        return False
    print(f"PASS {name}: {detail}")
    return True


# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("gen", "check", "list"))
    parser.add_argument("cases", nargs="*")
    parser.add_argument("--dir", default="build/regress")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap", type=int, default=None,
                        help="replay gap percentage for every case, for cycle counts")
    args = parser.parse_args()
    if args.mode == "list":
        print(" ".join(CASES))
        return 0
    names = args.cases or list(CASES)
    os.makedirs(args.dir, exist_ok=True)
    status = 0
    for name in names:
        spec = CASES[name]
        seed = args.seed * 1000 + list(CASES).index(name)
        data = make_case(name, spec, seed)
        if args.mode == "gen":
            write_case(args.dir, name, spec, data, seed, args.gap)
        elif not check(name, spec, data, args.dir):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
