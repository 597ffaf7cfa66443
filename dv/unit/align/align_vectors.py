#!/usr/bin/env python3
# =============================================================================
# align_vectors.py : alignment unit test stimulus and expected results
# =============================================================================
"""Write the stimulus and the expected results of the alignment unit test.

The expected results evaluate the equations of the adaptation specification,
section 2, on the same captured samples through the alignment reference
model, in double precision with the Farrow taps, yr and z in their internal
formats. Only the integer delay, the bank, the causes, the clip count and P
are exact integers. The delay sweep cases drive an OFDM-like
stream at eight times oversampling through the testbench amplifier's
Wiener-Hammerstein equations. The short OFDM cases drive 1K symbols at eight
times oversampling through a bank close to identity, with a small second tap
in each filter, and the same amplifier. The delta of both groups is also held
against the delay of least error where the specification gives that bound.

Row r of a stimulus file is driven in the cycle r after the capture start
pulse, so x(0) and u(0) are on row 4 and y_c(k) is on row 4 + COARSE_DELAY + k.
Each row holds, in hex: tap x, tap u, flags (bit 0 tap valid, bit 1 bank,
bit 2 observation valid) and the observation sample.

cases.txt holds one line per case:

  id name cap_len corr_len coarse clip_limit rows exp_cause exp_bank
  exp_clip d0 delta g_i g_q err pwr best scope

with delta, g and best as reals and the rest integers. best is the delay of
least error, or 9 where the case does not check it or the bound is not given.
scope bit 0 is set where the delta bounds apply, and G, z and E are then held
against the values given here. Bit 1 is set where E/P at the final delta is
above -20 dB, and the testbench then evaluates G, z and E at the delta that the
unit reports. Neither bit is set for a gain out of range below -20 dB.
z_<id>.txt holds the expected z(n) in units of 2^-15, I and Q, one line per n.
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import tdv_align_model as align_model  # noqa: E402

LEAD = 4
Y_EXTRA = 72
FULL = 32767
NOISE_DB = -55.0
CAUSE_GAP = 1
CAUSE_STALL = 2
CAUSE_CLIP = 4
CAUSE_BANK = 8
NO_BEST = 9.0
SCOPE_DELTA = 1
SCOPE_REPORTED = 2

# Testbench amplifier defaults: 3-tap filters, Rapp curve, AM/PM, gain, phase
AMP_IN_TAPS = np.array([1.0, 0.08 - 0.04j, -0.02 + 0.015j])
AMP_OUT_TAPS = np.array([1.0, -0.06 + 0.03j, 0.012 - 0.01j])
AMP_SATURATION = 1.0
AMP_KNEE = 2.0
AMP_PM_DEG = 10.0
AMP_REFERENCE_RMS = 0.2
OFDM_EDGE = 0.026  # occupied band edge, fraction of the clock rate
SWEEP_DELAYS = 16

# 1K symbols at eight times oversampling, central 27/32 of the carriers, DC empty
SYMBOL_LEN = 8192
SYMBOL_CARRIERS = 432
BANK_TAP_PART = 1.0 / 16.0
SHORT_DELAYS = 16


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def band_limited(rng, length, bandwidth, rms):
    white = rng.normal(size=length) + 1j * rng.normal(size=length)
    spectrum = np.fft.fft(white)
    freq = np.fft.fftfreq(length)
    spectrum[np.abs(freq) > bandwidth] = 0.0
    signal = np.fft.ifft(spectrum)
    return signal * rms / np.sqrt(np.mean(np.abs(signal) ** 2))


def to_int(signal):
    i = np.clip(np.round(signal.real * 32768), -32768, FULL).astype(np.int64)
    q = np.clip(np.round(signal.imag * 32768), -32768, FULL).astype(np.int64)
    return i, q


def delay_fft(signal, delay):
    freq = np.fft.fftfreq(len(signal))
    return np.fft.ifft(np.fft.fft(signal) * np.exp(-2j * np.pi * freq * delay))


def ofdm_like(rng, length, rms):
    """QPSK carriers up to OFDM_EDGE of the rate, the DC carrier empty."""
    freq = np.fft.fftfreq(length)
    used = (np.abs(freq) < OFDM_EDGE) & (freq != 0.0)
    spectrum = np.zeros(length, dtype=np.complex128)
    count = int(np.count_nonzero(used))
    spectrum[used] = rng.choice([-1.0, 1.0], count) + 1j * rng.choice([-1.0, 1.0], count)
    signal = np.fft.ifft(spectrum)
    return signal * rms / np.sqrt(np.mean(np.abs(signal) ** 2))


def ofdm_symbols(rng, length, rms):
    """QPSK symbols of 1K carriers interpolated eight times, end to end."""
    carrier = np.fft.fftfreq(SYMBOL_LEN) * SYMBOL_LEN
    used = (np.abs(carrier) <= SYMBOL_CARRIERS) & (carrier != 0)
    count = int(np.count_nonzero(used))
    symbols = []
    for _ in range(-(-length // SYMBOL_LEN)):
        spectrum = np.zeros(SYMBOL_LEN, dtype=np.complex128)
        spectrum[used] = rng.choice([-1.0, 1.0], count) + 1j * rng.choice([-1.0, 1.0], count)
        symbols.append(np.fft.ifft(spectrum))
    signal = np.concatenate(symbols)[:length]
    return signal * rms / np.sqrt(np.mean(np.abs(signal) ** 2))


def amplifier(u, delay, gain, phase_deg):
    """Input filter, Rapp AM/AM with AM/PM, output filter, delay, gain, phase."""
    filtered = np.convolve(u, AMP_IN_TAPS)[:len(u)]
    ratio = np.abs(filtered) / AMP_SATURATION
    compress = 1.0 / (1.0 + ratio ** (2.0 * AMP_KNEE)) ** (1.0 / (2.0 * AMP_KNEE))
    turn = np.deg2rad(AMP_PM_DEG) * ratio * ratio / (1.0 + ratio * ratio)
    out = np.convolve(compress * filtered * np.exp(1j * turn), AMP_OUT_TAPS)[:len(u)]
    return gain * np.exp(1j * np.deg2rad(phase_deg)) * delay_fft(out, delay)


def make_case(rng, case):
    cap_len = case["cap_len"]
    coarse = case["coarse"]
    rows = LEAD + coarse + cap_len + Y_EXTRA + 16
    pre = 512
    length = 1 << int(np.ceil(np.log2(rows + 2 * pre)))

    # DAC stream: x clipped to full scale, u through a mild nonlinearity. A
    # periodic stream makes lags one period apart tie exactly.
    if case.get("period"):
        x = np.tile(band_limited(rng, case["period"], 0.5, 0.12), length // case["period"])
    elif case.get("symbols"):
        x = ofdm_symbols(rng, length, case["rms"])
    elif case.get("amplifier"):
        x = ofdm_like(rng, length, case["rms"])
    elif case.get("zero"):
        x = np.zeros(length, dtype=np.complex128)
    else:
        x = band_limited(rng, length, 0.03, 0.12)
    scale = np.minimum(1.0, (1.0 - 2.0**-15) / np.maximum(np.abs(x), 1e-12))
    x = x * scale
    x_i, x_q = to_int(x)
    xf = (x_i + 1j * x_q) / 32768.0
    if case.get("symbols"):
        bank_in = np.array([1.0, complex(*rng.uniform(-BANK_TAP_PART, BANK_TAP_PART, 2))])
        bank_out = np.array([1.0, complex(*rng.uniform(-BANK_TAP_PART, BANK_TAP_PART, 2))])
        u = np.convolve(np.convolve(xf, bank_in)[:length], bank_out)[:length]
    else:
        u = xf * (1.0 + 0.15 * np.abs(xf) ** 2) * np.exp(0.08j * np.abs(xf) ** 2)
    u_i, u_q = to_int(u)
    uf = (u_i + 1j * u_q) / 32768.0

    # Observation: gain, phase, delay COARSE_DELAY + D, noise at -55 dB
    if case.get("period"):
        y_i = np.roll(u_i, coarse + int(case["delay"]))
        y_q = np.roll(u_q, coarse + int(case["delay"]))
    elif case.get("amplifier"):
        y = amplifier(uf, coarse + case["delay"], case["gain"], case["phase"])
        noise_rms = AMP_REFERENCE_RMS * 10.0 ** (NOISE_DB / 20.0)
        if case.get("symbols"):
            noise_rms = np.sqrt(np.mean(np.abs(y) ** 2) * 10.0 ** (NOISE_DB / 10.0))
        y = y + noise_rms / np.sqrt(2.0) * (rng.normal(size=length) + 1j * rng.normal(size=length))
        y_i, y_q = to_int(y)
    else:
        gain = case["gain"] * np.exp(1j * np.deg2rad(case["phase"]))
        y = gain * delay_fft(uf, coarse + case["delay"])
        noise_rms = np.sqrt(np.mean(np.abs(y) ** 2) * 10.0 ** (NOISE_DB / 10.0))
        y = y + noise_rms / np.sqrt(2.0) * (rng.normal(size=length) + 1j * rng.normal(size=length))
        y_i, y_q = to_int(y)

    sl = slice(pre, pre + rows)
    stim = {
        "x_i": x_i[sl].copy(), "x_q": x_q[sl].copy(),
        "u_i": u_i[sl].copy(), "u_q": u_q[sl].copy(),
        "y_i": y_i[sl].copy(), "y_q": y_q[sl].copy(),
        "valid": np.ones(rows, dtype=np.int64),
        "bank": np.full(rows, case.get("bank0", 0), dtype=np.int64),
        "obs_valid": np.ones(rows, dtype=np.int64),
    }
    y_first = LEAD + coarse - LEAD
    y_rows = np.arange(y_first, y_first + cap_len + Y_EXTRA)

    # Faults
    if case.get("gap"):
        stim["obs_valid"][y_rows[cap_len // 2]] = 0
        stim["obs_valid"][y_first - 1] = 0  # before the y span, no effect
    if case.get("stall"):
        stim["valid"][LEAD + coarse + cap_len + 60] = 0
        stim["valid"][2] = 0  # before c0, no effect
    if case.get("bank_change"):
        stim["bank"][LEAD + cap_len - 1:] ^= 1
    for count_index in range(case.get("clipped", 0)):
        row = y_rows[7 + 37 * count_index]
        if count_index % 2:
            stim["y_q"][row] = -32768
        else:
            stim["y_i"][row] = FULL
    if case.get("clip_outside"):
        stim["y_i"][y_rows[-1] + 1] = FULL
    return rows, stim


# -----------------------------------------------------------------------------
# Reference, adaptation specification section 2
# -----------------------------------------------------------------------------
def reference(case, stim):
    cap_len = case["cap_len"]
    coarse = case["coarse"]
    first = LEAD + coarse - LEAD
    span = slice(first, first + cap_len + Y_EXTRA)
    capture = align_model.Capture(length=cap_len)
    capture.x = (stim["x_i"][LEAD:LEAD + cap_len] + 1j * stim["x_q"][LEAD:LEAD + cap_len]).astype(
        np.complex128)
    capture.u = (stim["u_i"][LEAD:LEAD + cap_len] + 1j * stim["u_q"][LEAD:LEAD + cap_len]).astype(
        np.complex128)
    capture.y = (stim["y_i"][span] + 1j * stim["y_q"][span]).astype(np.complex128)

    # Causes
    window = slice(LEAD, LEAD + coarse + cap_len + Y_EXTRA - LEAD)
    cause = 0
    if np.any(stim["obs_valid"][span] == 0):
        cause |= CAUSE_GAP
    if np.any(stim["valid"][window] == 0):
        cause |= CAUSE_STALL
    clip_count = align_model.clip_count(capture.y)
    if clip_count > case["clip_limit"]:
        cause |= CAUSE_CLIP
    bank = int(stim["bank"][LEAD])
    if stim["bank"][LEAD + cap_len - 1] != bank:
        cause |= CAUSE_BANK
    result = {"cause": cause, "bank": bank, "clip": clip_count, "d0": 0, "delta": 0.0,
              "g": 0j, "err": 0.0, "pwr": 0, "z": None, "best": NO_BEST, "scope": 0}
    if cause:
        return result
    model = align_model.align(capture, case["corr_len"], case["clip_limit"],
                              search=case.get("amplifier", False))
    result.update(d0=model["d0"], delta=model["delta"], g=model["gain"], err=model["err"],
                  pwr=model["pwr"], z=model["z"])
    if align_model.delta_bounds_apply(model):
        result["scope"] |= SCOPE_DELTA
    elif model["nmse_db"] > align_model.DELTA_NMSE_DB:
        result["scope"] |= SCOPE_REPORTED
    if align_model.best_bound_applies(model):
        result["best"] = model["best"]
    return result


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
CASES = [
    dict(name="d0_0_full", cap_len=16384, corr_len=4096, coarse=16, delay=0.1,
         gain=1.0, phase=10.0),
    dict(name="d0_63_full", cap_len=16384, corr_len=16384, coarse=40, delay=63.3,
         gain=0.9, phase=-35.0, bank0=1),
    dict(name="frac_000", cap_len=2048, corr_len=1024, coarse=16, delay=10.0,
         gain=1.1, phase=0.0),
    dict(name="frac_025", cap_len=2048, corr_len=1024, coarse=20, delay=20.25,
         gain=1.2, phase=60.0),
    dict(name="frac_050", cap_len=2048, corr_len=2048, coarse=4, delay=31.5,
         gain=0.95, phase=170.0),
    dict(name="frac_075", cap_len=2048, corr_len=1024, coarse=100, delay=42.75,
         gain=1.05, phase=-90.0),
    dict(name="frac_095", cap_len=4096, corr_len=1024, coarse=16, delay=7.95,
         gain=1.3, phase=-150.0),
    dict(name="cap_64", cap_len=64, corr_len=64, coarse=8, delay=5.4,
         gain=1.0, phase=30.0),
    dict(name="gain_phase", cap_len=4096, corr_len=4096, coarse=300, delay=33.6,
         gain=1.35, phase=-120.0),
    dict(name="reject_gap", cap_len=1024, corr_len=512, coarse=16, delay=3.3,
         gain=1.0, phase=0.0, gap=True),
    dict(name="reject_stall", cap_len=1024, corr_len=512, coarse=16, delay=3.3,
         gain=1.0, phase=0.0, stall=True),
    dict(name="reject_clip", cap_len=1024, corr_len=512, coarse=16, delay=3.3,
         gain=1.0, phase=0.0, clip_limit=3, clipped=4, clip_outside=True),
    dict(name="clip_at_limit", cap_len=1024, corr_len=512, coarse=16, delay=3.3,
         gain=1.0, phase=0.0, clip_limit=3, clipped=3, clip_outside=True),
    dict(name="reject_bank", cap_len=1024, corr_len=512, coarse=16, delay=3.3,
         gain=1.0, phase=0.0, bank_change=True),
    dict(name="clamp_low", cap_len=2048, corr_len=2048, coarse=12, delay=-0.8,
         gain=1.15, phase=45.0),
    dict(name="clamp_high", cap_len=16384, corr_len=1024, coarse=16, delay=64.3,
         gain=1.0, phase=-60.0),
    dict(name="tie_periodic", cap_len=1024, corr_len=1024, coarse=16, delay=5,
         gain=1.0, phase=0.0, period=16),
    dict(name="flat_fit", cap_len=2048, corr_len=2048, coarse=40, delay=-12.0,
         gain=1.0, phase=0.0),
    dict(name="zero_capture", cap_len=1024, corr_len=512, coarse=16, delay=3.3,
         gain=1.0, phase=0.0, zero=True),
]

# Delay sweep across one sample through the amplifier, noise at -55 dB
CASES += [
    dict(name=f"sweep_{index:02d}", cap_len=2048, corr_len=1024, coarse=12,
         delay=17.0 + index / SWEEP_DELAYS, gain=0.8, phase=25.0 + 20.0 * index,
         amplifier=True, rms=0.25)
    for index in range(SWEEP_DELAYS)
]

# Short captures of 1K OFDM symbols at 0.15 rms, delay swept across one sample
CASES += [
    dict(name=f"ofdm_{cap_len:03d}_{index:02d}", cap_len=cap_len, corr_len=corr_len, coarse=12,
         delay=base + index / SHORT_DELAYS, gain=0.8, phase=25.0 + 40.0 * index,
         amplifier=True, symbols=True, rms=0.15)
    for cap_len, corr_len, base in ((64, 64, 9.0), (256, 128, 21.0), (512, 111, 40.0))
    for index in range(SHORT_DELAYS)
]


def write_hex(value, bits=16):
    return f"{int(value) & ((1 << bits) - 1):04x}"


def main():
    out = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(seed)
    lines = []
    for index, case in enumerate(CASES):
        case.setdefault("clip_limit", 0)
        rows, stim = make_case(rng, case)
        ref = reference(case, stim)
        with open(os.path.join(out, f"stim_{index}.txt"), "w") as handle:
            for row in range(rows):
                flags = stim["valid"][row] | (stim["bank"][row] << 1) | (stim["obs_valid"][row] << 2)
                handle.write(
                    write_hex(stim["x_q"][row]) + write_hex(stim["x_i"][row]) + " " +
                    write_hex(stim["u_q"][row]) + write_hex(stim["u_i"][row]) + " " +
                    f"{flags:x} " +
                    write_hex(stim["y_q"][row]) + write_hex(stim["y_i"][row]) + "\n")
        if ref["z"] is not None:
            with open(os.path.join(out, f"z_{index}.txt"), "w") as handle:
                for value in ref["z"]:
                    handle.write(f"{value.real:.6f} {value.imag:.6f}\n")
        lines.append(
            f"{index} {case['name']} {case['cap_len']} {case['corr_len']} {case['coarse']} "
            f"{case['clip_limit']} {rows} {ref['cause']} {ref['bank']} {ref['clip']} "
            f"{ref['d0']} {ref['delta']:.9f} {ref['g'].real:.9f} {ref['g'].imag:.9f} "
            f"{ref['err']:.3f} {ref['pwr']} {ref['best']:.9f} {ref['scope']}")
        print(f"case {index} {case['name']}: cause {ref['cause']} d0 {ref['d0']} "
              f"delta {ref['delta']:.5f} best {ref['best']:.5f} |G| {abs(ref['g']):.4f} "
              f"E/P {10 * np.log10(max(ref['err'], 1e-30) / max(ref['pwr'], 1)):.1f} dB "
              f"scope {ref['scope']}")
    with open(os.path.join(out, "cases.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
