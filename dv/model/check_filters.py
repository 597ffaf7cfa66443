#!/usr/bin/env python3
# =============================================================================
# check_filters.py : SciPy checks of half-band and model filters
# =============================================================================
import sys

import numpy as np

import tdv_model as model

try:
    from scipy import signal
except ImportError:
    print("FAIL scipy: not installed (pip install scipy)")
    sys.exit(1)

# =============================================================================
# Limits
# =============================================================================

PASSBAND_EDGE = 0.425         # of the symbol sample rate
STAGE_RIPPLE_DB = 0.003
CASCADE_RIPPLE_DB = 0.01
IMAGE_ATTEN_DB = 85.0
GRID = 4096
FLOAT_TOLERANCE = 1e-12

results = []


def report(name, passed, detail):
    results.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}")


# =============================================================================
# Half-band responses
# =============================================================================

def stage_impulse(stage):
    """Impulse response of a stage at its output rate, DC gain two."""
    taps = model.halfband_taps(stage)
    delay = model.halfband_delay(stage)
    response = np.zeros(2 * len(taps) - 1)
    response[0::2] = np.array(taps) / float(1 << model.HB_COEF_FRAC)
    response[2 * delay + 1] += 1.0
    return response


def stage_response(stage, freq):
    """Gain of a stage at absolute frequencies (symbol sample rate = 1)."""
    out_rate = 2.0 ** (stage + 1)
    _, response = signal.freqz(stage_impulse(stage), worN=freq, fs=out_rate)
    return response / 2.0


def ripple_db(gain):
    level = 20.0 * np.log10(np.abs(gain))
    return float(level.max() - level.min())


def image_bands(in_rate, out_rate):
    """Images of the passband below out_rate / 2 for a given input rate."""
    bands = []
    k = 1
    while k * in_rate - PASSBAND_EDGE < out_rate / 2.0:
        low = k * in_rate - PASSBAND_EDGE
        high = min(k * in_rate + PASSBAND_EDGE, out_rate / 2.0)
        bands.append(np.linspace(low, high, GRID))
        k += 1
    return np.concatenate(bands)


def check_halfband():
    passband = np.linspace(0.0, PASSBAND_EDGE, GRID)
    for stage in range(3):
        in_rate = 2.0 ** stage
        gain = stage_response(stage, passband)
        ripple = ripple_db(gain)
        report(f"halfband stage {stage + 1} ripple", ripple < STAGE_RIPPLE_DB,
               f"{ripple:.5f} dB p-p up to {PASSBAND_EDGE} fs (limit {STAGE_RIPPLE_DB})")
        images = image_bands(in_rate, 2.0 * in_rate)
        worst = float(np.max(np.abs(stage_response(stage, images))))
        atten = -20.0 * np.log10(worst / float(np.max(np.abs(gain))))
        report(f"halfband stage {stage + 1} images", atten >= IMAGE_ATTEN_DB,
               f"{atten:.2f} dB (limit {IMAGE_ATTEN_DB})")

    # Cascade at the DAC rate
    def cascade(freq):
        gain = np.ones(len(freq), dtype=np.complex128)
        for stage in range(3):
            gain *= stage_response(stage, freq)
        return gain

    gain = cascade(passband)
    ripple = ripple_db(gain)
    report("halfband cascade ripple", ripple <= CASCADE_RIPPLE_DB,
           f"{ripple:.5f} dB p-p (limit {CASCADE_RIPPLE_DB})")
    images = image_bands(1.0, 8.0)
    worst = float(np.max(np.abs(cascade(images))))
    atten = -20.0 * np.log10(worst / float(np.max(np.abs(gain))))
    report("halfband cascade images", atten >= IMAGE_ATTEN_DB, f"{atten:.2f} dB (limit {IMAGE_ATTEN_DB})")


# =============================================================================
# Model filters against lfilter
# =============================================================================

def check_model_halfband():
    rng = np.random.default_rng(11)
    x = rng.integers(-32768, 32768, size=5000)
    for stage in range(3):
        taps = np.array(model.halfband_taps(stage), dtype=np.float64)
        delay = model.halfband_delay(stage)

        # Floating-point mode
        real = x / 32768.0
        out = model.halfband(real, stage, fixed=False)
        filtered = signal.lfilter(taps / float(1 << model.HB_COEF_FRAC), [1.0], real)
        direct = np.concatenate([np.zeros(delay), real[:len(real) - delay]])
        error = max(np.max(np.abs(out[0::2] - filtered)), np.max(np.abs(out[1::2] - direct)))
        report(f"model halfband stage {stage + 1} float", error < FLOAT_TOLERANCE, f"max error {error:.2e}")

        # Fixed-point mode, exact in double below 2^53
        out = model.halfband(x, stage, fixed=True)
        exact = signal.lfilter(taps, [1.0], x.astype(np.float64)).astype(np.int64)
        rounded = model.sat(model.rnd(exact, model.HB_COEF_FRAC), model.SAMPLE_W)
        same = np.array_equal(out[0::2], rounded) and np.array_equal(out[1::2], direct * 32768.0)
        report(f"model halfband stage {stage + 1} fixed", same, "bit-exact" if same else "differs")


def reference_dpd(x, bank):
    """Float DPD by lfilter and linear interpolation of the knots."""
    v = signal.lfilter(bank.h_in_complex(), [1.0], x)
    position = np.abs(v) * bank.scale_real()
    knots = bank.knots_complex()
    grid = np.arange(model.NUM_KNOTS, dtype=np.float64)
    clamped = np.minimum(position, model.NUM_KNOTS - 1)
    gain = np.interp(clamped, grid, knots.real) + 1j * np.interp(clamped, grid, knots.imag)
    return signal.lfilter(bank.h_out_complex(), [1.0], v * gain)


def check_model_dpd():
    rng = np.random.default_rng(12)
    x_i, x_q, _ = model.ofdm_symbol(rng, 4096, occupied=0.8, rms=0.3)
    x = model.to_real(x_i) + 1j * model.to_real(x_q)
    for trial in range(3):
        bank = model.DpdBank.random(rng, tap_spread=0.3, knot_spread=0.3, full_range=(trial == 2))
        u_i, u_q = model.dpd(x.real, x.imag, 0, False, [bank, bank], fixed=False)
        expected = reference_dpd(x, bank)
        scale = max(1.0, float(np.max(np.abs(expected))))
        error = float(np.max(np.abs(u_i + 1j * u_q - expected))) / scale
        report(f"model dpd float bank {trial}", error < FLOAT_TOLERANCE, f"max relative error {error:.2e}")


# =============================================================================
# Main
# =============================================================================

def main():
    check_halfband()
    check_model_halfband()
    check_model_dpd()
    failed = results.count(False)
    print(f"{'FAIL' if failed else 'PASS'} check_filters: {len(results) - failed} of {len(results)} checks passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
