#!/usr/bin/env python3
# =============================================================================
# solver_vectors.py : solver cases, double-precision references and checks
# =============================================================================
"""Writes the solver unit cases and checks the testbench's results.

  solver_vectors.py gen DIR SEED    writes DIR/cases.txt and DIR/expected.json
  solver_vectors.py check DIR       reads DIR/results.txt and prints PASS/FAIL

References come from scipy.linalg.solve in double precision on the regularized
system built from the exact integer mantissas, and the expected rejections
from a double-precision Cholesky factor of the same system.
"""

import json
import math
import os
import sys

import numpy as np
import scipy.linalg

MAX_UNKNOWNS = 32
GRAM_MAX = 2**47 - 1
PIVOT_DEFAULT = 0x40
TARGET_ERROR = 2.0**-18
TARGET_CYCLES = 50_000
COND_MAX = 1e4
SWEEP_COUNT = 240


# -----------------------------------------------------------------------------
# Matrices
# -----------------------------------------------------------------------------
def unitary(rng, n, real):
    if real:
        z = rng.normal(size=(n, n))
    else:
        z = rng.normal(size=(n, n)) + 1j * rng.normal(size=(n, n))
    q, r = np.linalg.qr(z)
    d = np.diag(r)
    return q * (d / np.abs(d))


def to_mantissas(a, top_bits):
    """Round a Hermitian matrix to integers with the largest diagonal near 2^top_bits."""
    scale = 2.0**top_bits / np.max(np.real(np.diag(a)))
    m = np.round(np.real(a) * scale) + 1j * np.round(np.imag(a) * scale)
    m = np.triu(m) + np.conj(np.triu(m, 1)).T
    m[np.diag_indices_from(m)] = np.real(np.diag(m))
    return m


def hermitian(rng, n, cond, top_bits, real=False, column_spread=0):
    q = unitary(rng, n, real)
    if n == 1:
        eig = np.array([1.0])
    else:
        eig = cond ** (-rng.uniform(0.0, 1.0, n))
        eig[0] = 1.0
        eig[-1] = 1.0 / cond
    a = (q * eig) @ np.conj(q).T
    if column_spread:
        d = 2.0 ** rng.integers(-column_spread, column_spread + 1, n)
        a = a * np.outer(d, d)
    return to_mantissas(a, top_bits)


def regularized(m, lam_code, eps_code):
    lam = lam_code / 65536.0
    eps = eps_code / 65536.0
    d = np.real(np.diag(m))
    return m + lam * (np.diag(d) + eps * np.mean(d) * np.eye(len(d)))


def pivot_ratio(a):
    """Smallest over largest L_jj^2, or 0 when the factor does not exist."""
    try:
        ell = np.linalg.cholesky(a)
    except np.linalg.LinAlgError:
        return 0.0
    piv = np.abs(np.diag(ell)) ** 2
    return float(np.min(piv) / np.max(piv))


def random_rhs(rng, n, top_bits, real=False):
    scale = 2.0**top_bits
    b = np.round(rng.uniform(-1, 1, n) * scale)
    if not real:
        b = b + 1j * np.round(rng.uniform(-1, 1, n) * scale)
    return b


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def make_case(name, kind, m, b, lam=0, eps=0, pivot=PIVOT_DEFAULT, reset_at=0, expect_reject=None):
    n = m.shape[0]
    assert np.all(np.abs(np.real(m)) <= GRAM_MAX) and np.all(np.abs(np.imag(m)) <= GRAM_MAX)
    assert np.all(np.abs(np.real(b)) <= GRAM_MAX) and np.all(np.abs(np.imag(b)) <= GRAM_MAX)
    a = regularized(m, lam, eps)
    ratio = pivot_ratio(a)
    threshold = pivot * 2.0**-32
    if expect_reject is None:
        expect_reject = ratio < threshold
        margin = abs(ratio - threshold) / threshold if threshold > 0 else 1.0
        assert margin > 1e-3, f"{name}: pivot ratio too close to the threshold to judge"
    elif abs(ratio - threshold) > 1e-9 * threshold:
        # A ratio exactly at the threshold is set by construction, because the
        # double-precision factor rounds it either way.
        assert expect_reject == (ratio < threshold), f"{name}: double-precision ratio disagrees"
    case = {
        "name": name,
        "kind": kind,
        "n": n,
        "lambda": lam,
        "epsilon": eps,
        "pivot": pivot,
        "reset_at": reset_at,
        "reject": bool(expect_reject),
        "ratio": ratio,
        "m": [[int(np.real(m[r, c])), int(np.imag(m[r, c]))] for c in range(n) for r in range(c + 1)],
        "b": [[int(np.real(v)), int(np.imag(v))] for v in b],
    }
    if not expect_reject:
        x = scipy.linalg.solve(a, b.astype(complex), assume_a="her")
        case["x"] = [[float(np.real(v)), float(np.imag(v))] for v in x]
        case["cond"] = float(np.linalg.cond(a))
    return case


def sweep_cases(rng):
    cases = []
    for index in range(SWEEP_COUNT):
        n = 1 + index % MAX_UNKNOWNS if index < 64 else int(rng.integers(1, MAX_UNKNOWNS + 1))
        cond = 10.0 ** rng.uniform(0.0, 4.0)
        top_bits = int(rng.integers(20, 47))
        spread = int(rng.integers(1, 4)) if index % 5 == 4 else 0
        if index % 2 == 0:
            lam, eps = 0, int(rng.integers(0, 65536))
        else:
            lam, eps = int(rng.integers(1, 4096)), int(rng.integers(0, 65536))
        while True:
            m = hermitian(rng, n, cond, top_bits, column_spread=spread)
            a = regularized(m, lam, eps)
            if np.linalg.cond(a) <= COND_MAX:
                break
            cond = max(1.0, cond / 2)
        b = random_rhs(rng, n, int(rng.integers(16, 47)))
        cases.append(make_case(f"sweep_{index:03d}", "sweep", m, b, lam, eps))
    return cases


def constant_envelope_gram(rng, taps=8, samples=4096):
    """Gram of delayed copies of a quantized constant-envelope tone."""
    omega = rng.uniform(0.1, 1.0)
    t = np.arange(samples + taps)
    w = np.round(2**14 * np.cos(omega * t)) + 1j * np.round(2**14 * np.sin(omega * t))
    e = np.round(rng.normal(0, 2**12, samples)) + 1j * np.round(rng.normal(0, 2**12, samples))
    phi = np.array([w[taps - k: taps - k + samples] for k in range(taps)]).T
    m = np.conj(phi).T @ phi
    b = np.conj(phi).T @ e
    return np.round(m), np.round(b)


def special_cases(rng):
    cases = []

    # Sizes at both ends
    m = hermitian(rng, 1, 1.0, 45)
    cases.append(make_case("single_unknown", "boundary", m, random_rhs(rng, 1, 40)))
    m = hermitian(rng, 32, 1e4, 45)
    cases.append(make_case("full_size_cond_1e4", "boundary", m, random_rhs(rng, 32, 44)))
    m = hermitian(rng, 32, 1e4, 46)
    cases.append(make_case("full_size_regularized", "boundary", m, random_rhs(rng, 32, 46), 16, 256))

    # Zero cross vector gives an exactly zero solution
    m = hermitian(rng, 20, 300.0, 44)
    cases.append(make_case("zero_cross_vector", "zero", m, np.zeros(20, dtype=complex)))

    # Diagonal matrix
    d = np.round(2.0 ** rng.uniform(26, 46, 12))
    cases.append(make_case("diagonal", "boundary", np.diag(d).astype(complex), random_rhs(rng, 12, 40)))

    # Real 16-unknown problem: the imaginary parts of the solution stay zero
    m = hermitian(rng, 16, 2000.0, 45, real=True)
    cases.append(make_case("real_16", "real", m, random_rhs(rng, 16, 44, real=True)))

    # Pivot ratio exactly at the threshold passes, one step below is rejected
    for pivot, big, small in ((0x40, 2**40, 2**14), (0x60, 2**38, 6144)):
        d = np.array([big, 2**30, small], dtype=float)
        cases.append(make_case(f"pivot_at_threshold_{pivot:x}", "boundary", np.diag(d).astype(complex),
                               random_rhs(rng, 3, 30), pivot=pivot, expect_reject=False))
        d[2] = small - 1
        cases.append(make_case(f"pivot_below_threshold_{pivot:x}", "reject", np.diag(d).astype(complex),
                               random_rhs(rng, 3, 30), pivot=pivot, expect_reject=True))

    # Near-singular matrices are rejected and leave the solution unchanged
    v = rng.normal(size=(12, 6)) + 1j * rng.normal(size=(12, 6))
    cases.append(make_case("rank_deficient", "reject", to_mantissas(v @ np.conj(v).T, 40),
                           random_rhs(rng, 12, 40), expect_reject=True))
    m, b = constant_envelope_gram(rng)
    cases.append(make_case("constant_envelope", "reject", m, b, expect_reject=True))
    m = hermitian(rng, 6, 10.0, 40)
    m[3, 3] = -m[3, 3]
    cases.append(make_case("negative_diagonal", "reject", m, random_rhs(rng, 6, 40), 16, 256,
                           expect_reject=True))

    # A good solve after the rejections, then a reset in mid-solve and a
    # start in the first cycle after it on the same loaded system
    m = hermitian(rng, 32, 5000.0, 45)
    cases.append(make_case("before_reset", "boundary", m, random_rhs(rng, 32, 44), 100, 1000))
    m = hermitian(rng, 32, 3000.0, 45)
    cases.append(make_case("reset_mid_solve", "reset", m, random_rhs(rng, 32, 44), 100, 1000, reset_at=4000))
    return cases


def write_cases(directory, seed):
    rng = np.random.default_rng(seed)
    cases = sweep_cases(rng) + special_cases(rng)
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "cases.txt"), "w") as f:
        f.write(f"{len(cases)}\n")
        for index, case in enumerate(cases):
            f.write(f"{index} {case['n']} {case['lambda']} {case['epsilon']} {case['pivot']} {case['reset_at']}\n")
            n = case["n"]
            entry = 0
            for c in range(n):
                for r in range(c + 1):
                    re, im = case["m"][entry]
                    f.write(f"{r} {c} {re} {im}\n")
                    entry += 1
            for r, (re, im) in enumerate(case["b"]):
                f.write(f"{r} {re} {im}\n")
    with open(os.path.join(directory, "expected.json"), "w") as f:
        json.dump(cases, f)
    print(f"{len(cases)} cases written to {directory}")


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def read_results(directory):
    results = {}
    with open(os.path.join(directory, "results.txt")) as f:
        lines = iter(f.read().split("\n"))
        for line in lines:
            if not line.startswith("case"):
                continue
            _, index, reject, cycles, after_reset_zero = line.split()
            sol = []
            for _ in range(MAX_UNKNOWNS):
                i, q, e = (int(v) for v in next(lines).split())
                sol.append((i, q, e))
            results[int(index)] = {
                "reject": int(reject),
                "cycles": int(cycles),
                "after_reset_zero": int(after_reset_zero),
                "sol": sol,
            }
    return results


def solution_values(sol, n):
    return np.array([(i + 1j * q) * 2.0**e for i, q, e in sol[:n]])


def check(directory):
    cases = json.load(open(os.path.join(directory, "expected.json")))
    results = read_results(directory)
    failures = 0
    worst_error = 0.0
    worst_case = ""
    worst_cycles = 0
    sweep_count = 0
    previous = None

    def report(ok, name, detail):
        nonlocal failures
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
        if not ok:
            failures += 1

    for index, case in enumerate(cases):
        name = case["name"]
        if index not in results:
            report(False, name, "no result from the testbench")
            continue
        res = results[index]
        n = case["n"]
        worst_cycles = max(worst_cycles, res["cycles"])
        if res["reject"] != int(case["reject"]):
            report(False, name, f"reject {res['reject']}, expected {int(case['reject'])}")
            previous = res["sol"]
            continue
        if case["reject"]:
            unchanged = previous is not None and res["sol"] == previous
            report(unchanged, name, "rejected, solution port " + ("unchanged" if unchanged else "changed"))
            continue
        x = solution_values(res["sol"], n)
        x_ref = np.array([complex(re, im) for re, im in case["x"]])
        tail_clear = all(s == (0, 0, 0) or (s[0] == 0 and s[1] == 0) for s in res["sol"][n:])
        previous = res["sol"]
        if case["kind"] == "zero":
            exact = all(s[0] == 0 and s[1] == 0 for s in res["sol"])
            report(exact, name, "solution exactly zero" if exact else "non-zero solution for a zero cross vector")
            continue
        error = float(np.linalg.norm(x - x_ref) / np.linalg.norm(x_ref))
        error_text = f"relative error 2^{math.log2(error):.1f}" if error > 0 else "relative error 0"
        ok = error <= TARGET_ERROR and tail_clear
        if case["kind"] == "sweep":
            sweep_count += 1
            if error > worst_error:
                worst_error, worst_case = error, name
            if not ok:
                report(False, name, f"{error_text}, cond {case['cond']:.3g}, n {n}")
            continue
        detail = f"{error_text}, cond {case['cond']:.3g}, {res['cycles']} cycles"
        if case["kind"] == "real":
            real_only = all(s[1] == 0 for s in res["sol"][:n])
            ok = ok and real_only
            detail += ", imaginary parts " + ("zero" if real_only else "not zero")
        if case["kind"] == "reset":
            ok = ok and res["after_reset_zero"] == 1
            detail += ", read port " + ("cleared" if res["after_reset_zero"] else "not cleared") + " by reset"
        if error > worst_error:
            worst_error, worst_case = error, name
        report(ok, name, detail)

    worst_log = math.log2(worst_error) if worst_error > 0 else float("-inf")
    report(worst_error <= TARGET_ERROR and sweep_count >= 200, "sweep_error",
           f"worst relative error 2^{worst_log:.1f} ({worst_case}) over {sweep_count} swept matrices, target 2^-18")
    report(worst_cycles <= TARGET_CYCLES, "cycles", f"worst cycle count {worst_cycles}, target {TARGET_CYCLES}")
    print(f"worst relative error: 2^{worst_log:.1f} ({worst_error:.3g})")
    print(f"worst cycle count: {worst_cycles}")
    return failures == 0


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "gen":
        write_cases(sys.argv[2], int(sys.argv[3]) if len(sys.argv) > 3 else 1)
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "check":
        return 0 if check(sys.argv[2]) else 1
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
