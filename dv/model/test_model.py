#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-tests of the reference model
# =============================================================================
import math
import sys

import numpy as np

import tdv_align_model as align
import tdv_model as model
import tdv_regress_model as regress

# =============================================================================
# Scalar references
# =============================================================================
# Straight per-sample loops over Python ints, written apart from the
# vectorized model so that the two can be compared.


def scalar_dpd(x_i, x_q, bank_sel, bypass, banks):
    w_hist = []
    x_hist = []
    out_i = []
    out_q = []
    for n in range(len(x_i)):
        bank = banks[int(bank_sel[n])]
        x_hist.insert(0, (int(x_i[n]), int(x_q[n])))
        acc_i = acc_q = 0
        for t in range(8):
            if t < len(x_hist):
                a_i, a_q = x_hist[t]
                h_i, h_q = int(bank.h_in[t, 0]), int(bank.h_in[t, 1])
                acc_i += h_i * a_i - h_q * a_q
                acc_q += h_i * a_q + h_q * a_i
        v_i = model.sat(model.rnd(acc_i, 16), 18)
        v_q = model.sat(model.rnd(acc_q, 16), 18)
        r = math.isqrt(v_i * v_i + v_q * v_q)
        product = r * bank.knot_scale
        s = product >> 27
        f = (product >> 11) % (1 << 16)
        if s >= 31:
            s, f = 30, 1 << 16
        k0 = bank.knots[s]
        k1 = bank.knots[s + 1]
        g_i = int(k0[0]) + model.rnd((int(k1[0]) - int(k0[0])) * f, 16)
        g_q = int(k0[1]) + model.rnd((int(k1[1]) - int(k0[1])) * f, 16)
        w_i = model.sat(model.rnd(v_i * g_i - v_q * g_q, 16), 18)
        w_q = model.sat(model.rnd(v_i * g_q + v_q * g_i, 16), 18)
        w_hist.insert(0, (w_i, w_q))
        acc_i = acc_q = 0
        for t in range(8):
            if t < len(w_hist):
                a_i, a_q = w_hist[t]
                h_i, h_q = int(bank.h_out[t, 0]), int(bank.h_out[t, 1])
                acc_i += h_i * a_i - h_q * a_q
                acc_q += h_i * a_q + h_q * a_i
        if bypass[n]:
            out_i.append(int(x_i[n]))
            out_q.append(int(x_q[n]))
        else:
            out_i.append(model.sat(model.rnd(acc_i, 16), 16))
            out_q.append(model.sat(model.rnd(acc_q, 16), 16))
    return np.array(out_i), np.array(out_q)


def scalar_halfband(x, stage):
    taps = model.halfband_taps(stage)
    delay = model.halfband_delay(stage)
    out = []
    for m in range(len(x)):
        acc = sum(taps[j] * int(x[m - j]) for j in range(len(taps)) if m - j >= 0)
        out.append(model.sat(model.rnd(acc, 17), 16))
        out.append(int(x[m - delay]) if m - delay >= 0 else 0)
    return np.array(out)


def scalar_limiter(x_i, x_q, clip, bypass):
    window = model.limiter_window()
    length = len(x_i)
    reduction = []
    for n in range(length):
        r = math.isqrt(int(x_i[n]) ** 2 + int(x_q[n]) ** 2)
        gain = (int(clip[n]) << 15) // r if r > clip[n] else 1 << 15
        reduction.append((1 << 15) - gain)
    out_i = []
    out_q = []
    for n in range(length):
        weighted = 0
        for k in range(-7, 8):
            if 0 <= n + k < length:
                weighted = max(weighted, (reduction[n + k] * window[k + 7]) >> 15)
        if bypass[n]:
            out_i.append(int(x_i[n]))
            out_q.append(int(x_q[n]))
        else:
            out_i.append(model.rnd(int(x_i[n]) * ((1 << 15) - weighted), 15))
            out_q.append(model.rnd(int(x_q[n]) * ((1 << 15) - weighted), 15))
    return np.array(out_i), np.array(out_q)


# =============================================================================
# Tests
# =============================================================================

def test_operators():
    assert model.rnd(3, 1) == 2 and model.rnd(-3, 1) == -1 and model.rnd(-1, 1) == 0
    assert model.rnd(np.array([5, -5, -6]), 2).tolist() == [1, -1, -1]
    assert model.sat(40000, 16) == 32767 and model.sat(-40000, 16) == -32768
    rng = np.random.default_rng(7)
    values = rng.integers(0, 1 << 50, size=20000)
    values[:4] = [0, 1, (1 << 50) - 1, (1 << 36) - 1]
    roots = model.isqrt(values)
    assert all(int(r) == math.isqrt(int(v)) for r, v in zip(roots, values))
    assert model.div(7, 2) == 3


def test_identity_dpd():
    rng = np.random.default_rng(1)
    x_i, x_q = model.random_symbol(rng, 4000)
    x_i[:4] = [-32768, 32767, -32768, 32767]
    x_q[:4] = [-32768, -32768, 32767, 32767]
    for scale in (0, 1, model.KNOT_SCALE_RESET, (1 << 20) - 1):
        bank = model.DpdBank.identity(scale)
        u_i, u_q = model.dpd(x_i, x_q, 0, False, [bank, bank])
        assert np.array_equal(u_i, x_i) and np.array_equal(u_q, x_q), scale


def test_dpd_against_scalar():
    rng = np.random.default_rng(2)
    length = 600
    x_i, x_q = model.random_symbol(rng, length)
    bank_sel = (np.arange(length) // 150) % 2
    bypass = (np.arange(length) // 100) % 3 == 2
    for full in (False, True):
        banks = [model.DpdBank.random(rng, full_range=full) for _ in range(2)]
        expected = scalar_dpd(x_i, x_q, bank_sel, bypass, banks)
        observed = model.dpd(x_i, x_q, bank_sel, bypass, banks)
        assert np.array_equal(expected[0], observed[0]) and np.array_equal(expected[1], observed[1])


def test_bank_words():
    rng = np.random.default_rng(3)
    bank = model.DpdBank.random(rng, full_range=True)
    words = bank.to_words()
    assert len(words) == model.BANK_WORDS
    for form in (words, bank.to_read_words()):
        again = model.DpdBank.from_words(form)
        assert np.array_equal(again.h_in, bank.h_in) and np.array_equal(again.knots, bank.knots)
        assert np.array_equal(again.h_out, bank.h_out) and again.knot_scale == bank.knot_scale
    identity = model.DpdBank.identity().to_words()
    assert identity[0] == 0x10000 and identity[16] == 0x10000 and identity[17] == 0
    assert identity[80] == 0x10000 and identity[96] == 0x1F000


def test_halfband():
    rng = np.random.default_rng(4)
    for stage in range(3):
        assert sum(model.halfband_taps(stage)) == 1 << 17
        x = rng.integers(-32768, 32768, size=300)
        assert np.array_equal(model.halfband(x, stage), scalar_halfband(x, stage))

    # DC gain of the cascade is exactly one once the histories fill
    settled = 8 * model.INTERP_REACH
    level = np.full(2 * model.INTERP_REACH, 12345, dtype=np.int64)
    y_i, y_q = model.interp(level, -level)
    assert np.all(y_i[settled:] == 12345) and np.all(y_q[settled:] == -12345)


def test_marker_image():
    rng = np.random.default_rng(5)
    x_i, x_q = model.random_symbol(rng, 40)
    marker = np.zeros(40, dtype=bool)
    marker[[3, 17]] = True
    y_i, y_q, y_marker = model.interp_marked(x_i, x_q, marker)
    positions = np.nonzero(y_marker)[0]
    assert positions.tolist() == [8 * 3 + model.INTERP_IMAGE_OFFSET, 8 * 17 + model.INTERP_IMAGE_OFFSET]
    assert y_i[positions[0]] == x_i[3] and y_q[positions[1]] == x_q[17]


def test_limiter():
    rng = np.random.default_rng(6)
    length = 3000
    x_i, x_q = model.random_symbol(rng, length)
    clip = np.where(np.arange(length) < 1500, 20000, 9000)
    bypass = (np.arange(length) // 250) % 5 == 4
    expected = scalar_limiter(x_i, x_q, clip, bypass)
    observed = model.limiter(x_i, x_q, clip, bypass)
    assert np.array_equal(expected[0], observed[0]) and np.array_equal(expected[1], observed[1])

    # Bound on the limited samples
    magnitude = np.hypot(observed[0], observed[1])
    assert np.all(magnitude[~bypass] <= clip[~bypass] + 2)
    assert np.array_equal(observed[0][bypass], x_i[bypass])

    # Bypass everywhere and a clip at full scale are both transparent
    same = model.limiter(x_i, x_q, 20000, True)
    assert np.array_equal(same[0], x_i)
    quiet = model.limiter(x_i // 2, x_q // 2, 0x7FFF, False)
    assert np.array_equal(quiet[0], x_i // 2)


def test_float_dpd_nmse():
    rng = np.random.default_rng(8)
    x_i, x_q, _ = model.ofdm_symbol(rng, 8192, occupied=0.8, rms=0.3)
    slot_i, slot_q = model.interp(x_i, x_q)
    lim_i, lim_q = model.limiter(slot_i, slot_q, 0x7000, False)
    # The fixed-point output saturates at full scale and the reference does
    # not, so the banks are kept mild enough that no output reaches it.
    for _ in range(4):
        bank = model.DpdBank.random(rng, knot_spread=0.05, range_low=0.9, range_high=1.1)
        fixed = model.dpd(lim_i, lim_q, 0, False, [bank, bank])
        real = model.dpd(model.to_real(lim_i), model.to_real(lim_q), 0, False, [bank, bank], fixed=False)
        assert max(np.max(np.abs(real[0])), np.max(np.abs(real[1]))) < 1.0
        nmse = model.nmse_db(real, (model.to_real(fixed[0]), model.to_real(fixed[1])))
        assert nmse <= -65.0, nmse


def test_float_identity():
    rng = np.random.default_rng(9)
    x = rng.uniform(-1, 1, size=500)
    bank = model.DpdBank.identity()
    u_i, u_q = model.dpd(x, -x, 0, False, [bank, bank], fixed=False)
    assert np.allclose(u_i, x) and np.allclose(u_q, -x)
    length = 2 * model.INTERP_REACH
    y_i, _ = model.interp(np.full(length, 0.5), np.zeros(length), fixed=False)
    assert np.allclose(y_i[8 * model.INTERP_REACH:], 0.5)


def test_tone_reservation():
    rng = np.random.default_rng(10)
    x_i, x_q, _ = model.ofdm_symbol(rng, 1024, occupied=0.8, rms=0.2)
    kernel_i = np.zeros(1024, dtype=np.int64)
    kernel_q = np.zeros(1024, dtype=np.int64)
    kernel_i[0] = 1 << model.KERNEL_FRAC
    clip = 16500
    y_i, y_q, stats = model.tone_reservation(x_i, x_q, kernel_i, kernel_q, 32, clip, 0x8000)
    # A peak left a code above the clip gets a step that rounds to zero, so
    # the pass count can be used up without a clear exit.
    assert stats["passes"] > 0 and stats["peak_after"] <= clip + 2
    changed = np.nonzero((y_i != x_i) | (y_q != x_q))[0]
    assert set(changed.tolist()) <= set(stats["peaks"])

    # Floating-point mode with the same unit kernel lands on the clip exactly
    f_i, f_q, f_stats = model.tone_reservation(
        model.to_real(x_i), model.to_real(x_q), kernel_i / 16384.0, kernel_q / 16384.0,
        32, clip / 32768.0, 1.0, fixed=False)
    assert f_stats["peak_after"] <= clip / 32768.0 + 1e-12


def test_tr_early_exit():
    # A peak whose power lies between A^2 and (A + 1)^2 has isqrt(P) = A, so
    # it exits at once. A peak one code higher runs the passes.
    clip = 16384
    kernel_i = np.zeros(64, dtype=np.int64)
    kernel_q = np.zeros(64, dtype=np.int64)
    kernel_i[0] = 1 << model.KERNEL_FRAC
    x_i = np.full(64, 100, dtype=np.int64)
    x_q = np.zeros(64, dtype=np.int64)
    x_i[5], x_q[5] = clip, 181
    assert clip ** 2 < x_i[5] ** 2 + x_q[5] ** 2 < (clip + 1) ** 2
    y_i, y_q, stats = model.tone_reservation(x_i, x_q, kernel_i, kernel_q, 8, clip, 0x8000)
    assert stats["passes"] == 0 and stats["exit"] == model.TR_EXIT_CLEAR
    assert stats["peak_before"] == clip and stats["peak_after"] == clip
    assert np.array_equal(y_i, x_i) and np.array_equal(y_q, x_q)

    x_i[5], x_q[5] = clip + 1, 0
    _, _, stats = model.tone_reservation(x_i, x_q, kernel_i, kernel_q, 8, clip, 0x8000)
    assert stats["passes"] >= 1 and stats["peaks"][0] == 5

    # Floating-point mode exits on a magnitude equal to the clip
    level = clip / 32768.0
    real_i = model.to_real(x_i)
    real_i[5] = level
    _, _, stats = model.tone_reservation(real_i, np.zeros(64), kernel_i / 16384.0, kernel_q / 16384.0,
                                         8, level, 1.0, fixed=False)
    assert stats["passes"] == 0 and stats["exit"] == model.TR_EXIT_CLEAR


def test_tr_kernel():
    rng = np.random.default_rng(11)
    for n, reserved in ((1024, [100]), (8192, None), (2048, [1, 2047])):
        if reserved is None:
            reserved = model.reserved_tones(rng, model.ofdm_carriers(n), 0.01)
            assert len(reserved) == round(0.01 * len(model.ofdm_carriers(n)))
        codes_i, codes_q = model.tr_kernel(n, reserved)
        exact_i, exact_q = model.tr_kernel(n, reserved, fixed=False)
        assert codes_i[0] == 0x4000 and codes_q[0] == 0
        assert np.max(np.abs(codes_i / 16384.0 - exact_i)) <= 2.0 ** -15 + 1e-12
        assert np.max(np.abs(codes_q / 16384.0 - exact_q)) <= 2.0 ** -15 + 1e-12
        spectrum = np.fft.fft(exact_i + 1j * exact_q)
        others = np.setdiff1d(np.arange(n), reserved)
        assert np.max(np.abs(spectrum[others])) < 1e-9

    # A single tone has a kernel of unit magnitude everywhere
    single_i, single_q = model.tr_kernel(1024, [100], fixed=False)
    assert np.allclose(np.hypot(single_i, single_q), 1.0)


def test_tr_data_carriers():
    # TR leaves the data carriers within the bound of the quantization rule
    rng = np.random.default_rng(12)
    n = 2048
    reserved = model.reserved_tones(rng, model.ofdm_carriers(n), 0.01)
    kernel_i, kernel_q = model.tr_kernel(n, reserved)
    x_i, x_q, data = model.ofdm_symbol(rng, n, rms=0.25, reserved=reserved)
    assert not set(data.tolist()) & set(reserved.tolist())
    y_i, y_q, stats = model.tone_reservation(x_i, x_q, kernel_i, kernel_q, 16, 16000, 0x8000)
    assert stats["passes"] > 0 and stats["peak_after"] < stats["peak_before"]
    change = (model.to_real(y_i - x_i) + 1j * model.to_real(y_q - x_q))
    spectrum = np.fft.fft(change) / math.sqrt(n)
    bound = math.sqrt(n) * model.tr_error_bound(stats["steps"])
    assert np.max(np.abs(spectrum[data])) <= bound
    assert np.sum(np.abs(spectrum[reserved]) ** 2) > 100 * np.sum(np.abs(spectrum[data]) ** 2)

    # The floating-point mode with the exact kernel is close in PAPR
    exact_i, exact_q = model.tr_kernel(n, reserved, fixed=False)
    f_i, f_q, _ = model.tone_reservation(model.to_real(x_i), model.to_real(x_q), exact_i, exact_q,
                                         16, 16000 / 32768.0, 1.0, fixed=False)
    fixed_papr = model.papr_at_ccdf([model.to_real(y_i) + 1j * model.to_real(y_q)], 1e-2)
    float_papr = model.papr_at_ccdf([f_i + 1j * f_q], 1e-2)
    assert abs(fixed_papr - float_papr) < 0.1, (fixed_papr, float_papr)


# =============================================================================
# Regression accumulator
# =============================================================================

def regress_capture(seed, length):
    rng = np.random.default_rng(seed)
    z = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) * 0.3
    z_i = model.sat(np.round(z.real * 2 ** 15).astype(np.int64), 18)
    z_q = model.sat(np.round(z.imag * 2 ** 15).astype(np.int64), 18)
    u_i = model.sat(np.round(z.real * 0.9 * 2 ** 15).astype(np.int64), 16)
    u_q = model.sat(np.round(z.imag * 0.9 * 2 ** 15).astype(np.int64), 16)
    bank = model.DpdBank.random(rng, range_low=1.2, range_high=1.5)
    return z_i, z_q, u_i, u_q, bank


def test_regress_step_sequence():
    # A record's steps fill the lane's 2T cycles exactly
    for problem in (regress.PROB_KNOTS, regress.PROB_HOUT, regress.PROB_HIN):
        slots = regress.SLOTS[problem]
        steps = regress.step_sequence(slots)
        assert len(steps) == slots * (slots + 3) // 2
        assert len(steps) == 2 * regress.ACCUM_T[problem] * regress.STEPS_PER_CYCLE[problem]
    gaps = regress.reachable_gaps(regress.PROB_KNOTS, 8, max_delay=0)
    assert gaps == {2, 5, 6, 7, 8}, gaps
    assert regress.reachable_gaps(regress.PROB_KNOTS, 8) == set(range(2, 9))
    assert not regress.reachable_gaps(regress.PROB_HOUT, 8)


def test_regress_walk_equals_sums():
    # Walking the records through both lanes gives the dense sums
    z_i, z_q, u_i, u_q, bank = regress_capture(31, 300)
    for problem in (regress.PROB_KNOTS, regress.PROB_HOUT, regress.PROB_HIN):
        result = regress.regress(problem, z_i, z_q, u_i, u_q, bank, 8, 2)
        walked = regress.accumulate(result)
        for (rhs, row, col), value in result.loads().items():
            key = ("cross", row, 0) if rhs else ("gram", row, col)
            assert walked.get(key, (0, 0)) == value, (problem, key)


def test_regress_knot_records_scalar():
    # Knot slots and primary columns by a per-sample loop over Python ints
    z_i, z_q, u_i, u_q, bank = regress_capture(32, 120)
    result = regress.regress(regress.PROB_KNOTS, z_i, z_q, u_i, u_q, bank, 4, 2)
    front = result.front
    shifts = {k: result.col_exp[j] + 34 for j, k in enumerate(result.knots)}
    for record in regress.records(result):
        n = record.n
        columns = {}
        order = []
        for t in range(8):
            s = int(front.seg[n - t])
            f = int(front.frac[n - t])
            v_i, v_q = int(front.v_i[n - t]), int(front.v_q[n - t])
            h_i, h_q = int(bank.h_out[t, 0]), int(bank.h_out[t, 1])
            for knot, weight in ((s, (1 << 16) - f), (s + 1, f)):
                a_i = model.rnd(v_i * weight, 13)
                a_q = model.rnd(v_q * weight, 13)
                old_i, old_q = columns.get(knot, (0, 0))
                columns[knot] = (old_i + h_i * a_i - h_q * a_q, old_q + h_i * a_q + h_q * a_i)
                order.append(knot)
        for slot, knot in enumerate(order):
            primary = order.index(knot) == slot and knot in shifts
            assert record.valid[slot] == primary, (n, slot)
            if primary:
                value_i, value_q = columns[knot]
                assert record.mant_i[slot] == model.sat(model.rnd(value_i, shifts[knot]), 16)
                assert record.mant_q[slot] == model.sat(model.rnd(value_q, shifts[knot]), 16)
                assert record.unknown[slot] == result.knots.index(knot)


# =============================================================================
# Alignment
# =============================================================================

def test_align_vertex():
    # The vertex of (t - t0)^2 sampled at -s, 0 and s is t0
    for step in (0.5, 1.0 / 16.0):
        for target in (-0.3, 0.0, 0.01, 0.2):
            points = [(offset - target) ** 2 + 3.0 for offset in (-step, 0.0, step)]
            assert abs(align.vertex(*points, step) - target) < 1e-12, (step, target)
    assert align.vertex(1.0, 1.0, 1.0, 0.5) == 0.0
    assert align.vertex(1.0, 2.0, 1.0, 0.5) == 0.0


def test_align_refine_rules():
    # Trials on a parabola land on its minimum, held to 16 fraction bits
    d0 = 7
    for target in (-0.41, -0.12, 0.0, 0.3337, 0.49):
        refined = align.refine_delta(lambda total: (total - d0 - target) ** 2, d0, 0.0)
        assert refined["delta"] == align.quantize_delta(target), (target, refined)

    # Second offset saturates at exactly 1/8 when |F- - F+| >= 4 (F- + F+ - 2 F0)
    def table(first, fine):
        def error_of(total):
            offset = total - d0 - first
            for step, value in zip((-1.0 / 16.0, 0.0, 1.0 / 16.0), fine):
                if abs(offset - step) < 1e-9:
                    return value
            return {-0.5: 5.0, 0.0: 1.0, 0.5: 5.0}[round(total - d0 - 0.125, 9)]
        return error_of

    for fine, expected in (((8.0, 3.0, 0.0), 0.125), ((0.0, 3.0, 8.0), -0.125),
                           ((7.0, 3.0, 0.0), 0.125), ((8.1, 3.0, 0.0), 8.1 / 67.2),
                           ((1.0, 1.0, 1.0), 0.0), ((1.0, 2.0, 1.0), 0.0)):
        refined = align.refine_delta(table(0.125, fine), d0, 0.125)
        assert refined["first"] == 0.125
        assert abs(refined["delta"] - (0.125 + expected)) <= 2.0 ** -17, (fine, refined)

    # Both sums saturate at the ends of the delta range
    refined = align.refine_delta(lambda total: (total - d0 - 0.9) ** 2, d0, 0.45)
    assert refined["delta"] == align.DELTA_MAX


def test_align_least_error_bound():
    # A capture whose error is uneven in the delay: a band-limited stream
    # through an asymmetric filter and AM/PM, observation noise at -55 dB.
    # Every delay of the sweep meets the conditions of the 0.003 bound.
    rng = np.random.default_rng(5)
    length, cap_len = 4096, 256
    spectrum = np.fft.fft(rng.standard_normal(length) + 1j * rng.standard_normal(length))
    spectrum[np.abs(np.fft.fftfreq(length)) > 0.05] = 0.0
    stream = np.fft.ifft(spectrum)
    stream *= 0.15 / np.sqrt(np.mean(np.abs(stream) ** 2))
    codes = np.round(stream.real * 32768) + 1j * np.round(stream.imag * 32768)
    shaped = np.convolve(codes / 32768, [1.0, 0.09 - 0.05j, -0.03 + 0.02j])[:length]
    shaped = shaped * (1.0 - 0.2 * np.abs(shaped) ** 2) * np.exp(0.6j * np.abs(shaped) ** 2)
    freq = np.fft.fftfreq(length)
    for index in range(8):
        delay = 12.0 + index / 8.0 + 0.03
        delayed = np.fft.ifft(np.fft.fft(shaped) * np.exp(-2j * np.pi * freq * delay))
        noise = 0.15 * 10 ** (-55 / 20) / np.sqrt(2) * (rng.standard_normal(length)
                                                        + 1j * rng.standard_normal(length))
        observed = np.round((delayed + noise) * 32768 * 0.9)
        capture = align.Capture(length=cap_len)
        start = 1000
        capture.x = codes[start:start + cap_len]
        capture.u = codes[start:start + cap_len]
        capture.y = observed[start + 8 - align.Y_LEAD:start + 8 - align.Y_LEAD + cap_len + align.Y_EXTRA]
        result = align.align(capture, 128, 0)
        assert align.best_bound_applies(result), (delay, result["fitted"], result["best"])
        assert abs(result["delta"] - result["best"]) <= align.BEST_DELAY_BOUND, \
            (delay, result["delta"], result["best"])


def test_align_reference_formats():
    # Taps against the exact polynomials, in LSBs of 2^-16
    tap_bound = np.array([1.5, 1.0, 1.0, 1.5])
    for mu_code in range(1 << 16):
        taps = np.array(align.farrow_taps_fixed(mu_code), dtype=np.float64)
        exact = align.farrow_taps(mu_code / 65536.0) * 65536.0
        assert np.all(np.abs(taps - exact) < tap_bound), mu_code
    assert align.farrow_taps_fixed(0) == [0, 65536, 0, 0]
    assert align.farrow_taps_fixed(32768) == [-4097, 36864, 36864, -4097]
    assert align.farrow_taps_fixed(65535) == [-1, 1, 65535, -1]

    # yr within the tap and output roundings of the exact resampling
    rng = np.random.default_rng(11)
    cap_len = 512
    capture = align.Capture(length=cap_len)
    codes = np.round(rng.uniform(-9000, 9000, (2, cap_len)))
    capture.x = codes[0] + 1j * codes[1]
    capture.u = capture.x.copy()
    codes = np.round(rng.uniform(-32768, 32767, (2, cap_len + align.Y_EXTRA)))
    capture.y = codes[0] + 1j * codes[1]
    for total in (5.0, 5.25, 17.5 + 2.0 ** -16, 40.99998474121094):
        yr_i, yr_q = align.resample_fixed(capture, total)
        exact = align.resample(capture, total)
        assert np.max(np.abs(yr_i - exact.real)) <= 2.5 and np.max(np.abs(yr_q - exact.imag)) <= 2.5

    # z rounded and saturated to 18 bits, E on the saturated differences
    quiet = np.round(capture.y.real / 4096.0) + 1j * np.round(capture.y.imag / 4096.0)
    weak = align.Capture(length=cap_len, x=capture.x, u=capture.u, y=quiet)
    gain, z, error = align.reference_error_at(weak, 9.5)
    exact = align.resample(weak, 9.5) / gain
    assert np.all(z.real >= -131072) and np.all(z.real <= 131071)
    assert np.count_nonzero(np.abs(exact.real) > 131072) > 0
    assert np.all(np.abs(z.real - np.clip(exact.real, -131072, 131071)) <= 0.5 + 2.5 / abs(gain))
    diff_i = np.clip(z.real - weak.x.real, -65536, 65535)
    diff_q = np.clip(z.imag - weak.x.imag, -65536, 65535)
    assert error == int(np.sum(diff_i ** 2 + diff_q ** 2))

    # Zero rule, and the gain range of the bounds
    silent = align.Capture(length=cap_len, x=np.zeros(cap_len, dtype=np.complex128),
                           u=capture.u, y=capture.y)
    gain, z, error = align.reference_error_at(silent, 9.5)
    assert gain == 0 and not np.any(z) and error == 0
    for value, inside in ((0.2499, False), (0.25, True), (1.4 + 1.4j, True), (2.0, False),
                          (1.9 - 0.7j, False), (0.0, False)):
        assert align.gain_in_range(complex(value)) == inside, value


def test_align_unbounded_delta():
    # Observation noise as strong as the signal, so E/P stays above -20 dB.
    # G and E are held at the reported delta, whatever delta that is.
    rng = np.random.default_rng(17)
    cap_len, lead = 256, 10
    stream = np.round(rng.normal(0.0, 4000.0, (2, cap_len + align.Y_EXTRA + 64)))
    stream = stream[0] + 1j * stream[1]
    noise = np.round(rng.normal(0.0, 4000.0, (2, cap_len + align.Y_EXTRA)))
    capture = align.Capture(length=cap_len)
    capture.x = stream[32:32 + cap_len]
    capture.u = capture.x.copy()
    capture.y = stream[32 - align.Y_LEAD - lead:32 - align.Y_LEAD - lead + cap_len + align.Y_EXTRA] \
        + noise[0] + 1j * noise[1]
    reference = align.align(capture, 128, 0, search=False)
    assert reference["nmse_db"] > align.DELTA_NMSE_DB and align.gain_in_range(reference["gain"])

    reported = align.quantize_delta(reference["delta"] + 0.2)
    gain, _, error = align.reference_error_at(capture, reference["d0"] + reported)
    observed = {"d0": reference["d0"], "pwr": reference["pwr"], "delta": reported,
                "gain": gain, "err": error}
    assert align.compare_results(reference, observed, capture) == []
    stale = dict(observed, gain=reference["gain"], err=reference["err"])
    assert len(align.compare_results(reference, stale, capture)) == 2
    unread = {key: value for key, value in observed.items() if key != "delta"}
    assert align.compare_results(reference, unread, capture) != []


# =============================================================================
# Runner
# =============================================================================

def main():
    failed = 0
    for name, test in sorted(globals().items()):
        if not name.startswith("test_") or not callable(test):
            continue
        try:
            test()
            print(f"PASS {name}")
        except AssertionError as error:
            failed += 1
            print(f"FAIL {name}: {error}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
