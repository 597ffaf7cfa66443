#!/usr/bin/env python3
# =============================================================================
# check_coef.py : half-band table and response checks
# =============================================================================
"""Check the generated half-band table against the datapath specification.

The generator must reproduce table 3.1, the committed package must match the
generator, and the responses of the table values must meet the passband ripple
and image attenuation limits of section 3.1, per stage and for the cascade.
"""

import pathlib
import re
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
GENERATOR = ROOT / "rtl" / "interp" / "gen_hb_coef.py"
PACKAGE = ROOT / "rtl" / "interp" / "tdv_hb_coef_pkg.sv"

# -----------------------------------------------------------------------------
# Table 3.1 and section 3.1 limits
# -----------------------------------------------------------------------------
TABLE = [
    (40, [-6, 16, -35, 69, -125, 211, -339, 522, -776, 1121,
          -1580, 2186, -2982, 4034, -5453, 7443, -10443, 15603, -27150, 83220]),
    (10, [196, -1482, 6139, -19646, 80329]),
    (6, [1764, -13448, 77220]),
]
HALF_MAX = max(len(half) for _, half in TABLE)
BAND_EDGE = 0.425
STAGE_RIPPLE_DB = 0.003
STAGE_ATTEN_DB = 85.0
CASCADE_RIPPLE_DB = 0.01
CASCADE_ATTEN_DB = 85.0
POINTS = 1 << 20

failures = 0


def report(ok, name, detail):
    global failures
    print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
    failures += 0 if ok else 1


def interpolation_filter(half):
    coef = half + half[::-1]
    taps = np.zeros(2 * len(coef) - 1)
    taps[0::2] = np.array(coef, dtype=float) / 2**18
    taps[len(coef) - 1] = 0.5
    return taps


def response(taps, rate, freq):
    """|H| at freq (units of the symbol rate) for a filter running at rate."""
    phase = np.exp(-2j * np.pi * np.outer(freq / rate, np.arange(len(taps))))
    return np.abs(phase @ taps)


# -----------------------------------------------------------------------------
# Generator against table 3.1
# -----------------------------------------------------------------------------
result = subprocess.run([sys.executable, str(GENERATOR), "--check", "--print"],
                        capture_output=True, text=True)
printed = {}
for line in result.stdout.splitlines():
    match = re.match(r"stage (\d) T=(\d+): \[(.*)\]", line)
    if match:
        printed[int(match.group(1))] = (int(match.group(2)),
                                        [int(v) for v in match.group(3).split(",")])
expected = {stage: entry for stage, entry in enumerate(TABLE, start=1)}
report(printed == expected, "coef_generator", "generator reproduces table 3.1"
       if printed == expected else f"generator gives {printed}")
report(result.returncode == 0 and "matches" in result.stdout, "coef_package",
       "committed package matches the generator" if result.returncode == 0
       else result.stdout.strip().splitlines()[-1])

package = PACKAGE.read_text()
for stage, (taps, half) in enumerate(TABLE, start=1):
    match = re.search(rf"HB{stage}_COEF = '\{{([^}}]*)\}}", package)
    values = [int(v) for v in match.group(1).split(",")] if match else []
    padded = half + [0] * (HALF_MAX - len(half))
    taps_match = re.search(rf"HB{stage}_TAPS = (\d+)", package)
    ok = values == padded and taps_match and int(taps_match.group(1)) == taps
    report(bool(ok), f"coef_stage{stage}_values", f"T={taps} {half}")
    report(2 * sum(half) == 2**17, f"coef_stage{stage}_dc", f"sum {2 * sum(half)}")

# -----------------------------------------------------------------------------
# Responses
# -----------------------------------------------------------------------------
for stage, (_, half) in enumerate(TABLE, start=1):
    rate = 2.0**stage
    freq = np.linspace(0, rate / 2, POINTS // 16)
    magnitude = response(interpolation_filter(half), rate, freq)
    passband = magnitude[freq <= BAND_EDGE]
    ripple = 20 * np.log10(passband.max() / passband.min())
    atten = -20 * np.log10(magnitude[freq >= rate / 2 - BAND_EDGE].max())
    report(ripple < STAGE_RIPPLE_DB and atten >= STAGE_ATTEN_DB, f"hb_stage{stage}_response",
           f"ripple {ripple:.6f} dB pp, image attenuation {atten:.2f} dB")

freq = np.linspace(0, 4.0, POINTS // 4)
cascade = np.ones_like(freq)
for stage, (_, half) in enumerate(TABLE, start=1):
    cascade *= response(interpolation_filter(half), 2.0**stage, freq)
images = np.zeros(freq.shape, dtype=bool)
for multiple in range(1, 5):
    images |= np.abs(freq - multiple) <= BAND_EDGE
passband = cascade[freq <= BAND_EDGE]
ripple = 20 * np.log10(passband.max() / passband.min())
atten = -20 * np.log10(cascade[images].max())
report(ripple <= CASCADE_RIPPLE_DB and atten >= CASCADE_ATTEN_DB, "hb_cascade_response",
       f"ripple {ripple:.6f} dB pp, image attenuation {atten:.2f} dB")

sys.exit(1 if failures else 0)
