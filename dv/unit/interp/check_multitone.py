#!/usr/bin/env python3
# =============================================================================
# check_multitone.py : interpolator band checks on a multitone
# =============================================================================
"""Measure gain flatness and image attenuation of the interpolator output.

The testbench writes the RTL output of the multitone run, aligned to the model
sample index, as out_c.txt in the vectors folder. The last period of the input
and the matching eight periods of output are transformed, and every tone is
compared with its input (gain) and with its seven images at k + j N.
"""

import argparse
import pathlib
import sys

import numpy as np

# -----------------------------------------------------------------------------
# Section 3.1 limits over the signal band
# -----------------------------------------------------------------------------
RIPPLE_MAX_DB = 0.01
IMAGE_ATTEN_MIN_DB = 85.0
RATIO = 8


def read_samples(path):
    with open(path) as handle:
        count = int(handle.readline())
        values = np.loadtxt(handle, ndmin=2, max_rows=count)
    return values[:, 0] + 1j * values[:, 1]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("vectors", type=pathlib.Path)
    parser.add_argument("--name", default="interp_multitone")
    args = parser.parse_args()

    with open(args.vectors / "tones.txt") as handle:
        period, periods = (int(value) for value in handle.readline().split())
        bins = np.array([int(value) for value in handle.readline().split()])
    stimulus = read_samples(args.vectors / "stim_c.txt")
    output_path = args.vectors / "out_c.txt"
    if not output_path.exists():
        print(f"FAIL {args.name}: no RTL output in {output_path}")
        return 1
    output = read_samples(output_path)

    # Steady-state period
    first = (periods - 1) * period
    if output.size < RATIO * (first + period):
        print(f"FAIL {args.name}: {output.size} output samples, "
              f"{RATIO * (first + period)} needed")
        return 1
    spectrum_in = np.fft.fft(stimulus[first:first + period]) / period
    spectrum_out = np.fft.fft(output[RATIO * first:RATIO * (first + period)]) / (RATIO * period)

    # Gain of every tone against the lowest
    gain = np.abs(spectrum_out[bins % (RATIO * period)] / spectrum_in[bins % period])
    gain_db = 20 * np.log10(gain)
    reference = gain_db[np.argmin(np.abs(bins))]
    ripple = gain_db.max() - gain_db.min()
    worst_gain = bins[np.argmax(np.abs(gain_db - reference))]

    # Images at k + j N
    tone_level = np.abs(spectrum_out[bins % (RATIO * period)])
    atten = np.full(bins.size, np.inf)
    for image in range(1, RATIO):
        level = np.abs(spectrum_out[(bins + image * period) % (RATIO * period)])
        atten = np.minimum(atten, 20 * np.log10(tone_level / np.maximum(level, 1e-30)))
    worst_image = bins[np.argmin(atten)]

    # Floor in the bins that hold neither tones nor images
    used = np.zeros(RATIO * period, dtype=bool)
    for image in range(RATIO):
        used[(bins + image * period) % (RATIO * period)] = True
    floor_db = 20 * np.log10(np.median(np.abs(spectrum_out[~used])) / tone_level.min())

    print(f"{args.name}: {bins.size} tones to {np.abs(bins).max() / period:.4f} of the input "
          f"rate, floor {floor_db:.1f} dB below the weakest tone")
    ok = ripple <= RIPPLE_MAX_DB
    print(f"{'PASS' if ok else 'FAIL'} {args.name}_ripple: {ripple:.5f} dB pp, "
          f"widest step {gain_db[bins == worst_gain][0] - reference:+.5f} dB at "
          f"{worst_gain / period:+.4f}")
    status = 0 if ok else 1
    ok = atten.min() >= IMAGE_ATTEN_MIN_DB
    print(f"{'PASS' if ok else 'FAIL'} {args.name}_images: {atten.min():.2f} dB, worst tone "
          f"{worst_image / period:+.4f}")
    return status if ok else 1


if __name__ == "__main__":
    sys.exit(main())
