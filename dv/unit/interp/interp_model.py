#!/usr/bin/env python3
# =============================================================================
# interp_model.py : interpolator reference model and random stimulus
# =============================================================================
"""Write a random input stream and the expected interpolator output.

The model follows the datapath specification, sections 3.1 and 3.2, with its
own copy of the coefficient table, or with the table of a test-only package
given by --table. Markers are carried as the index of the input sample they
started on, so the limiter settings of every output sample can be looked up
from the marker that opened its segment.

Runs a and b are random segments. Run c is a periodic multitone over the
signal band with the limiter bypassed, for the spectral checks of
check_multitone.py. The folder also gets the latency that the testbench
compares with the measured one: L_INTERP of the architecture specification,
which must equal the stage latencies of section 3.1 plus the limiter, or for a
test-only table the sum that section gives for its stages.
"""

import argparse
import math
import pathlib
import re

import numpy as np

# -----------------------------------------------------------------------------
# Specification constants
# -----------------------------------------------------------------------------
HALF_BANDS = [
    [-6, 16, -35, 69, -125, 211, -339, 522, -776, 1121,
     -1580, 2186, -2982, 4034, -5453, 7443, -10443, 15603, -27150, 83220],
    [196, -1482, 6139, -19646, 80329],
    [1764, -13448, 77220],
]
WINDOW = [32768, 31521, 27969, 22654, 16384, 10114, 4799, 1247]
WINDOW_RADIUS = 7
CLIP_RESET = 0x7FFF
BYPASS_RESET = 0
FULL_SCALE = 1 << 15
NO_MARKER = -1
INPUT_PERIOD = 8
LIMITER_LATENCY = 46
ARCH_DOC = pathlib.Path(__file__).resolve().parents[3] / "doc" / "architecture.rst"

# Multitone: tones on a grid of one period, both sides of zero, to the band edge
TONE_PERIOD = 2048
TONE_PERIODS = 2
TONE_COUNT = 24
TONE_LOW = 0.012
TONE_HIGH = 0.425
TONE_PEAK = 0.4
TONE_SEED = 5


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


def interpolate(samples, markers, clip_of, bypass_of, halves):
    for half in halves:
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


def stimulus(rng, count, flush, hold):
    """Random segments, each opened by a marker with its limiter settings.

    The testbench drives the settings from the input marker, and the limiter
    samples them when that marker reaches it, so a segment shorter than hold
    input samples passes its settings on to the next one unchanged.
    """
    samples, markers = [], []
    clip_of, bypass_of = {}, {}
    index = 0
    previous = None
    while index < count:
        length = int(rng.integers(12, 61))
        samples.append(segment_samples(rng, length, int(rng.integers(0, 5))))
        marks = np.full(length, NO_MARKER, dtype=np.int64)
        marks[0] = index
        markers.append(marks)
        clip_of[index] = random_clip(rng)
        bypass_of[index] = int(rng.random() < 0.25)
        if previous is not None and index - previous < hold:
            clip_of[index] = clip_of[previous]
            bypass_of[index] = bypass_of[previous]
        previous = index
        index += length
    samples.append(np.zeros((flush, 2), dtype=np.int64))
    markers.append(np.full(flush, NO_MARKER, dtype=np.int64))
    return (np.concatenate(samples).astype(np.int64), np.concatenate(markers),
            clip_of, bypass_of)


def tone_bins():
    """Tone frequencies as bins of one period, negative ones included."""
    low = math.ceil(TONE_LOW * TONE_PERIOD)
    high = math.floor(TONE_HIGH * TONE_PERIOD)
    positive = np.unique(np.rint(np.linspace(low, high, TONE_COUNT)).astype(np.int64))
    return np.concatenate([-positive[::-1], positive])


def multitone(flush):
    """Repeated multitone period, each period opened by a bypass marker."""
    rng = np.random.default_rng(TONE_SEED)
    bins = tone_bins()
    phases = rng.uniform(0, 2 * np.pi, size=bins.size)
    time = np.arange(TONE_PERIOD)
    wave = np.exp(1j * (2 * np.pi * np.outer(time, bins) / TONE_PERIOD + phases)).sum(axis=1)
    wave *= TONE_PEAK * FULL_SCALE / np.abs(np.concatenate([wave.real, wave.imag])).max()
    period = np.stack([np.rint(wave.real), np.rint(wave.imag)], axis=1).astype(np.int64)

    samples = np.concatenate([np.tile(period, (TONE_PERIODS, 1)),
                              np.zeros((flush, 2), dtype=np.int64)])
    markers = np.full(samples.shape[0], NO_MARKER, dtype=np.int64)
    clip_of, bypass_of = {}, {}
    for start in range(0, TONE_PERIODS * TONE_PERIOD, TONE_PERIOD):
        markers[start] = start
        clip_of[start] = CLIP_RESET
        bypass_of[start] = 1
    return samples, markers, clip_of, bypass_of


# -----------------------------------------------------------------------------
# Table and latency
# -----------------------------------------------------------------------------
def read_table(path):
    """Half-band g_0 to g_(T/2-1) of each stage from a coefficient package."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    halves = []
    for stage in (1, 2, 3):
        taps = int(re.search(rf"HB{stage}_TAPS\s*=\s*(\d+)", text).group(1))
        body = re.search(rf"HB{stage}_COEF\s*=\s*'\{{([^}}]*)\}}", text).group(1)
        values = [int(value) for value in body.replace(" ", "").replace("\n", "").split(",")]
        halves.append(values[: taps // 2])
    return halves


def interp_latency(halves):
    """Enabled cycles from an input sample to its direct image at the limiter
    output: D P + R + P/2 + 4 for each stage, then the limiter."""
    total = LIMITER_LATENCY
    for stage, half in enumerate(halves):
        period = INPUT_PERIOD >> stage
        mults = -(-len(half) // period)
        rounds = -(-len(half) // mults)
        total += (len(half) - 1) * period + rounds + period // 2 + 4
    return total


def spec_latency():
    """L_INTERP from the architecture specification, None if not given."""
    match = re.search(r"\*\s+-\s+L_INTERP\s*\n\s+-\s+(\d+)\s*\n", ARCH_DOC.read_text())
    return int(match.group(1)) if match else None


def write_run(directory, name, halves, samples, markers, clip_of, bypass_of):
    out, out_markers = interpolate(samples, markers, clip_of, bypass_of, halves)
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
    parser.add_argument("--table", type=pathlib.Path,
                        help="test-only coefficient package in place of table 3.1")
    args = parser.parse_args()

    expected_window = [round(FULL_SCALE * 0.5 * (1 + math.cos(math.pi * k / 8)))
                       for k in range(WINDOW_RADIUS + 1)]
    assert expected_window == WINDOW, expected_window

    if args.table:
        halves = read_table(args.table)
        latency = interp_latency(halves)
    else:
        halves = HALF_BANDS
        latency = spec_latency()
        if latency is None:
            raise SystemExit(f"no L_INTERP in {ARCH_DOC.name}")
        if latency != interp_latency(halves):
            raise SystemExit(f"L_INTERP {latency} is not the stage sum {interp_latency(halves)}")
    hold = -(-latency // INPUT_PERIOD) + 1

    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    for name in ("a", "b"):
        write_run(args.out, name, halves, *stimulus(rng, args.samples, flush=64, hold=hold))
    write_run(args.out, "c", halves, *multitone(flush=64))
    (args.out / "out_c.txt").unlink(missing_ok=True)
    with open(args.out / "tones.txt", "w") as handle:
        handle.write(f"{TONE_PERIOD} {TONE_PERIODS}\n")
        handle.write(" ".join(str(value) for value in tone_bins()) + "\n")
    with open(args.out / "latency.txt", "w") as handle:
        handle.write(f"{latency}\n")


if __name__ == "__main__":
    main()
