#!/usr/bin/env python3
# =============================================================================
# interp_model.py : interpolator reference model and random stimulus
# =============================================================================
"""Write a random input stream and the expected interpolator output.

The model follows the datapath specification, sections 3.1 and 3.2, with its
own copy of the coefficient table. Markers are carried as the index of the
input sample they started on, so the limiter settings of every output sample
can be looked up from the marker that opened its segment.
"""

import argparse
import math
import pathlib

import numpy as np

# -----------------------------------------------------------------------------
# Specification constants
# -----------------------------------------------------------------------------
HALF_BANDS = [
    [191, -1461, 6096, -19598, 80308],
    [1759, -13434, 77211],
    [1589, -12956, 76903],
]
WINDOW = [32768, 31521, 27969, 22654, 16384, 10114, 4799, 1247]
WINDOW_RADIUS = 7
CLIP_RESET = 0x7FFF
BYPASS_RESET = 0
FULL_SCALE = 1 << 15
NO_MARKER = -1


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return np.clip(value, -FULL_SCALE, FULL_SCALE - 1)


# -----------------------------------------------------------------------------
# Half-band stage
# -----------------------------------------------------------------------------
def half_band(samples, markers, half):
    """One 2x stage on an (n, 2) array of I and Q, with marker indices."""
    coef = np.array(half + half[::-1], dtype=np.int64)
    delay = len(coef) // 2 - 1
    count = samples.shape[0]
    out = np.zeros((2 * count, 2), dtype=np.int64)
    for rail in range(2):
        filtered = np.convolve(samples[:, rail], coef)[:count]
        out[0::2, rail] = sat16(rnd(filtered, 17))
        out[2 * delay + 1 :: 2, rail] = samples[: count - delay, rail]
    out_markers = np.full(2 * count, NO_MARKER, dtype=np.int64)
    out_markers[2 * delay + 1 :: 2] = markers[: count - delay]
    return out, out_markers


# -----------------------------------------------------------------------------
# Peak limiter
# -----------------------------------------------------------------------------
def limiter(samples, markers, clip_of, bypass_of):
    count = samples.shape[0]
    clip = np.empty(count, dtype=np.int64)
    bypass = np.empty(count, dtype=bool)
    current_clip, current_bypass = CLIP_RESET, BYPASS_RESET
    for n in range(count):
        if markers[n] != NO_MARKER:
            current_clip = clip_of[markers[n]]
            current_bypass = bypass_of[markers[n]]
        clip[n] = current_clip
        bypass[n] = bool(current_bypass)

    power = samples[:, 0] ** 2 + samples[:, 1] ** 2
    root = np.array([math.isqrt(int(value)) for value in power], dtype=np.int64)
    limited = root > clip
    gain = np.where(limited, (clip << 15) // np.maximum(root, 1), FULL_SCALE)
    reduction = FULL_SCALE - gain

    padded = np.concatenate([np.zeros(WINDOW_RADIUS, dtype=np.int64), reduction,
                             np.zeros(WINDOW_RADIUS, dtype=np.int64)])
    window = np.zeros(count, dtype=np.int64)
    for k in range(-WINDOW_RADIUS, WINDOW_RADIUS + 1):
        shifted = padded[WINDOW_RADIUS + k : WINDOW_RADIUS + k + count]
        window = np.maximum(window, (shifted * WINDOW[abs(k)]) >> 15)

    out = np.empty_like(samples)
    for rail in range(2):
        scaled = rnd(samples[:, rail] * (FULL_SCALE - window), 15)
        out[:, rail] = np.where(bypass, samples[:, rail], scaled)
    return out


def interpolate(samples, markers, clip_of, bypass_of):
    for half in HALF_BANDS:
        samples, markers = half_band(samples, markers, half)
    return limiter(samples, markers, clip_of, bypass_of), markers


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def segment_samples(rng, length, profile):
    if profile == 0:
        return rng.integers(-FULL_SCALE, FULL_SCALE, size=(length, 2))
    if profile == 1:
        return np.clip(np.rint(rng.normal(0, 0.3 * FULL_SCALE, size=(length, 2))),
                       -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)
    if profile == 2:
        base = np.rint(rng.normal(0, 0.02 * FULL_SCALE, size=(length, 2))).astype(np.int64)
        spikes = rng.random(length) < 0.05
        base[spikes] = rng.choice([-FULL_SCALE, FULL_SCALE - 1], size=(int(spikes.sum()), 2))
        return base
    if profile == 3:
        return rng.choice([-FULL_SCALE, FULL_SCALE - 1], size=(length, 2))
    return np.zeros((length, 2), dtype=np.int64)


def random_clip(rng):
    choice = rng.integers(0, 6)
    return int([0,
                rng.integers(1, 2000),
                rng.integers(0x2000, 0x6000),
                rng.integers(0, 0x10000),
                0xFFFF,
                CLIP_RESET][choice])


def stimulus(rng, count, flush):
    samples, markers = [], []
    clip_of, bypass_of = {}, {}
    index = 0
    while index < count:
        length = int(rng.integers(12, 61))
        samples.append(segment_samples(rng, length, int(rng.integers(0, 5))))
        marks = np.full(length, NO_MARKER, dtype=np.int64)
        marks[0] = index
        markers.append(marks)
        clip_of[index] = random_clip(rng)
        bypass_of[index] = int(rng.random() < 0.25)
        index += length
    samples.append(np.zeros((flush, 2), dtype=np.int64))
    markers.append(np.full(flush, NO_MARKER, dtype=np.int64))
    return (np.concatenate(samples).astype(np.int64), np.concatenate(markers),
            clip_of, bypass_of)


def write_run(directory, name, rng, count, flush):
    samples, markers, clip_of, bypass_of = stimulus(rng, count, flush)
    out, out_markers = interpolate(samples, markers, clip_of, bypass_of)
    with open(directory / f"stim_{name}.txt", "w") as handle:
        handle.write(f"{samples.shape[0]}\n")
        for m in range(samples.shape[0]):
            marked = markers[m] != NO_MARKER
            clip = clip_of[markers[m]] if marked else 0
            bypass = bypass_of[markers[m]] if marked else 0
            handle.write(f"{samples[m, 0]} {samples[m, 1]} {int(marked)} {clip} {bypass}\n")
    with open(directory / f"exp_{name}.txt", "w") as handle:
        handle.write(f"{out.shape[0]}\n")
        for n in range(out.shape[0]):
            handle.write(f"{out[n, 0]} {out[n, 1]} {int(out_markers[n] != NO_MARKER)}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=2500)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    expected_window = [round(FULL_SCALE * 0.5 * (1 + math.cos(math.pi * k / 8)))
                       for k in range(WINDOW_RADIUS + 1)]
    assert expected_window == WINDOW, expected_window

    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    for name in ("a", "b"):
        write_run(args.out, name, rng, args.samples, flush=64)


if __name__ == "__main__":
    main()
