#!/usr/bin/env python3
# =============================================================================
# check_adapt.py : closed-loop figures and sequencer checks
# =============================================================================
"""Check a closed-loop run from its capture and bank dumps.

Usage: check_adapt.py [--partial] RUN_DIR [CASE.json]
       check_adapt.py --model [--fixed] [--saturate] [--seed S] [--margin M] CASE.json

With ``--partial`` only the E/P of each round capture dumped so far is
printed, next to the floating-point loop on the same captures. ``--model``
runs the model's own closed loop on the stimulus, amplifier, registers and
knot range of a case, in floating point unless ``--fixed`` is given, with
the DPD output saturated at the DAC code range in fixed point or with
``--saturate``. ``--margin`` replaces the case's ``NMSE_MARGIN``.

The case is RUN_DIR/case.json when present, otherwise the case of the same
name in dv/tests/cases/loop. Its ``loop_checks`` object selects the checks:

``figures``
    The three closed-loop figures of the requirements, or the ones named in
    a list (``nmse``, ``float``, ``aclr``), measured on the
    windows named by ``windows`` as the verification plan (section 2.4)
    defines, with the floating-point ALS run on the captures ``round1`` to
    ``roundN`` and the banks ``start`` to ``done``. The adjacent-channel
    bound, the bypass ratio less the ratio of the DPD input, is printed
    beside them, and for every other case on the x of its last capture.
``windows``
    Tag prefixes of the ``bypass`` and ``final`` window captures and their
    ``count``. Each window capture is placed in the pre-noise amplifier
    log (amp.txt) by its u.
``scatter``
    Tag prefix and count of software captures of one frozen bank. E/P and
    the fractional delay of each are reported with the delay that minimizes
    its error, found by a fine search here.
``margin``
    Rollback margin case: the round capture tags whose E/P ratio must stay
    within ``NMSE_MARGIN`` and the tag whose ratio exceeds it, with the
    rollback expected after it only.
``alignment``
    Capture tags whose alignment results are held to the bounds of the
    adaptation specification, section 2.6.
``rounds``, ``rounds_at``
    Round count in ``ADAPT_STATUS`` of the ``done`` banks, or of named banks.
``unchanged``, ``same_bank``
    Pairs of bank tags with both banks equal, or with equal banks in use.
``knots_held``
    Banks before, banks after and the capture of one round. Sparse knots
    below the highest trained knot must keep their values, and sparse knots
    above it must follow the damped gain of that knot.
``rejected``
    Capture tag and the rejection causes expected in its ``CAP_STATUS``.
``never_seen``, ``seen``
    Status bits that no ``wait_status`` may have logged, or that one must
    have logged.
``nmse_max_db``
    Limit on the E/P of the ``final`` capture, aligned here.

Every run is also held to the closing-operation rules of check_closing.py.
"""

import json
import math
import re
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_closing  # noqa: E402
import tdv_align_model as align_model  # noqa: E402
import tdv_als_model as als  # noqa: E402
import tdv_model as tm  # noqa: E402

# =============================================================================
# Targets
# =============================================================================

NMSE_TARGET_DB = -40.0
FLOAT_MATCH_DB = 1.5
ACLR_GAIN_DB = 20.0

STATUS_BITS = {
    "CAPTURE_DONE": 16,
    "CAPTURE_REJECT": 17,
    "KNOT_REJECT": 18,
    "SOLVER_REJECT": 19,
    "ROUND_DONE": 20,
    "ROLLBACK": 21,
    "ADAPT_DONE": 22,
    "CHECK_FAILED": 23,
    "ADAPT_TIMEOUT": 24,
}

# Evaluation noise seed of the model amplifier, fixed so figures repeat
EVAL_SEED = 7

# Python amplifier against the testbench's, relative to the output rms
AMP_COPY_DB = -120.0

# Register views of G and delta
GAIN_LSB = 2.0 ** -14


# =============================================================================
# Dump files
# =============================================================================

def _value(token):
    """A hex word, or None for a read that returned PSLVERR or no value."""
    if token in ("-", "err"):
        return None
    return int(token, 16)


def read_dump(path):
    """Registers by name and the rows of a capture or bank dump.

    Capture dumps hold ``reg NAME value`` and ``row k x u y`` lines, bank
    dumps ``reg NAME value`` and ``bank b i value`` lines, all values hex.
    Returns (registers, arrays) with arrays CAP_X, CAP_U, CAP_Y, BANK0 and
    BANK1 as lists in index order.
    """
    registers = {}
    tables = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] == "reg":
            registers[fields[1]] = _value(fields[2])
        elif len(fields) == 5 and fields[0] == "row":
            index = int(fields[1])
            for name, token in zip(("CAP_X", "CAP_U", "CAP_Y"), fields[2:]):
                value = _value(token)
                if value is not None:
                    tables.setdefault(name, {})[index] = value
        elif len(fields) == 4 and fields[0] == "bank":
            tables.setdefault(f"BANK{int(fields[1])}", {})[int(fields[2])] = _value(fields[3])
    arrays = {name: [table[k] for k in sorted(table)] for name, table in tables.items()}
    return registers, arrays


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _complex_words(words):
    words = np.asarray(words, dtype=np.int64)
    real = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    imag = (((words >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    return (real + 1j * imag) / als.FULL_SCALE


def _packed_words(values):
    """Sample words of complex values in full-scale units, I in the low half."""
    real = np.round(np.asarray(values).real * als.FULL_SCALE).astype(np.int64) & 0xFFFF
    imag = np.round(np.asarray(values).imag * als.FULL_SCALE).astype(np.int64) & 0xFFFF
    return real | imag << 16


class CaptureDump:
    def __init__(self, path):
        scalars, lists = read_dump(path)
        self.path = path
        self.status = scalars.get("CAP_STATUS", 0)
        self.align_word = scalars.get("ALIGN", 0)
        self.gain_word = scalars.get("GAIN", 0)
        self.err = scalars.get("ERR_LO", 0) | (scalars.get("ERR_HI", 0) & 0xFFFF) << 32
        self.pwr = scalars.get("PWR_LO", 0) | (scalars.get("PWR_HI", 0) & 0xFFFF) << 32
        self.length = scalars.get("CAP_LEN", len(lists.get("CAP_X", [])))
        self.x = _complex_words(lists.get("CAP_X", []))
        self.u = _complex_words(lists.get("CAP_U", []))
        self.u_words = np.asarray(lists.get("CAP_U", []), dtype=np.int64)
        self.y = _complex_words(lists.get("CAP_Y", []))

    @property
    def causes(self):
        return self.status & 0xF

    @property
    def bank(self):
        return (self.status >> 8) & 1

    @property
    def delay(self):
        return self.align_word & 0x3F

    @property
    def frac(self):
        return _signed(self.align_word >> 16, 16) / 65536.0

    @property
    def gain(self):
        return complex(_signed(self.gain_word, 16), _signed(self.gain_word >> 16, 16)) * GAIN_LSB

    def capture(self):
        if len(self.x) != self.length or len(self.y) != self.length + als.Y_EXTRA:
            raise ValueError(f"{self.path.name}: {len(self.x)} x and {len(self.y)} y words for "
                             f"CAP_LEN {self.length}")
        return als.Capture(self.x, self.u, self.y)


class BankDump:
    def __init__(self, path):
        scalars, lists = read_dump(path)
        self.path = path
        self.words = [lists.get("BANK0", []), lists.get("BANK1", [])]
        self.switch = scalars.get("DPD_SWITCH", 0)
        self.adapt_status = scalars.get("ADAPT_STATUS", 0)
        for index, words in enumerate(self.words):
            if len(words) != tm.BANK_WORDS:
                raise ValueError(f"{path.name}: bank {index} has {len(words)} words")

    @property
    def active(self):
        return (self.switch >> 8) & 1

    @property
    def rounds(self):
        return (self.adapt_status >> 8) & 0xFF

    def bank(self, index):
        return tm.DpdBank.from_words(self.words[index])

    def in_use(self):
        return self.bank(self.active)

    def coefs(self, index=None):
        return als.Coefs.from_bank(self.bank(self.active if index is None else index))


class AmpLog:
    """Windows of amp.txt, the amplifier output before the observation noise.

    A ``record <cycle> <length>`` line opens a window, and each following
    ``cycle valid word marker out_i out_q`` line is one clock cycle.
    """

    def __init__(self, path):
        self.windows = []
        rows = None
        for line in Path(path).read_text().splitlines():
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "record":
                rows = []
                self.windows.append(rows)
            elif rows is not None and len(fields) == 6:
                rows.append((int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3]),
                             float(fields[4]), float(fields[5])))
            else:
                raise ValueError(f"{Path(path).name}: bad line '{line}'")
        self.cycles = [np.array([row[0] for row in rows], dtype=np.int64) for rows in self.windows]
        self.valid = [np.array([row[1] for row in rows], dtype=bool) for rows in self.windows]
        self.words = [np.array([row[2] for row in rows], dtype=np.int64) for rows in self.windows]
        self.marker = [np.array([row[3] for row in rows], dtype=bool) for rows in self.windows]
        self.out = [np.array([complex(row[4], row[5]) for row in rows]) for rows in self.windows]

    def dac(self, index):
        return np.where(self.valid[index], _complex_words(self.words[index]), 0.0)

    def place(self, u_words, first=0):
        """(window, offset) where the recorded DAC words run through u, or None.

        Records before ``first`` are skipped. Windows are placed in time
        order, each after the record of the one before, because a periodic
        stimulus repeats the same words in every record.
        """
        length = len(u_words)
        for index, words in enumerate(self.words[first:], start=first):
            for start in np.nonzero(words[:max(0, len(words) - length + 1)] == u_words[0])[0]:
                if np.array_equal(words[start:start + length], u_words):
                    return index, int(start)
        return None


def dump_begin(path):
    """Cycle of the ``begin`` line of a dump, or None."""
    with open(path) as handle:
        fields = handle.readline().split()
    return int(fields[1]) if len(fields) == 2 and fields[0] == "begin" else None


class LoggedCapture:
    """One capture of adapt.txt: its start, taps, observation words and result."""

    def __init__(self, cycle, cap_len, coarse):
        self.start = cycle
        self.cap_len = cap_len
        self.coarse = coarse
        self.rows = []
        self.done = None

    def finish(self):
        rows = np.array(self.rows, dtype=np.int64).reshape(-1, 6)
        self.cycles = rows[:, 0]
        self.tap_valid = rows[:, 1].astype(bool)
        self.x_words = rows[:, 2]
        self.u_words = rows[:, 3]
        self.obs_valid = rows[:, 4].astype(bool)
        self.obs_words = rows[:, 5]
        del self.rows

    @property
    def accepted(self):
        return self.done is not None and self.done["cause"] == 0

    @property
    def ep_db(self):
        return 10.0 * math.log10(max(self.done["err"], 1) / max(self.done["pwr"], 1))

    def rebuild(self, tap_offset, obs_offset):
        """x, u and y_c of the capture from its logged rows, or None."""
        length = self.cap_len
        taps = slice(tap_offset, tap_offset + length)
        first = obs_offset + self.coarse
        obs = slice(first, first + length + als.Y_EXTRA)
        if first < 0 or obs.stop > len(self.cycles) or taps.stop > len(self.cycles):
            return None
        if not self.tap_valid[taps].all() or not self.obs_valid[obs].all():
            return None
        return als.Capture(_complex_words(self.x_words[taps]), _complex_words(self.u_words[taps]),
                           _complex_words(self.obs_words[obs]))


class SequencerLog:
    """adapt.txt, written by tdv_tb_adapt_monitor for a case with ``record_adapt``."""

    def __init__(self, path):
        self.steps = []
        self.events = []
        self.captures = []
        current = None
        for line in Path(path).read_text().splitlines():
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "tap" and current is not None and len(fields) == 7:
                current.rows.append((int(fields[1]), int(fields[2]), int(fields[3], 16),
                                     int(fields[4], 16), int(fields[5]), int(fields[6], 16)))
            elif kind == "start" and len(fields) == 4:
                current = LoggedCapture(int(fields[1]), int(fields[2]), int(fields[3]))
                self.captures.append(current)
            elif kind == "done" and len(fields) == 10:
                if current is None or current.done is not None:
                    raise ValueError(f"adapt.txt: capture result without a start: '{line}'")
                current.done = {"cycle": int(fields[1]), "cause": int(fields[2]),
                                "bank": int(fields[3]), "delay": int(fields[4]),
                                "frac": int(fields[5]), "gain": int(fields[6], 16),
                                "err": int(fields[7]), "pwr": int(fields[8]),
                                "clipped": int(fields[9])}
            elif kind == "step" and len(fields) == 7:
                self.steps.append((int(fields[1]), fields[2], int(fields[3]), int(fields[4]),
                                   int(fields[5]), int(fields[6])))
            elif kind == "event" and len(fields) == 3:
                self.events.append((int(fields[1]), fields[2]))
            elif kind == "switch" and len(fields) == 3:
                continue
            else:
                raise ValueError(f"adapt.txt: bad line '{line}'")
        for capture in self.captures:
            capture.finish()

    def events_between(self, first, last):
        return [name for cycle, name in self.events if first <= cycle < last]

    def step_at(self, cycle):
        """Sequencer step logged last at or before the cycle."""
        found = "STEP_IDLE"
        for at, step, *_ in self.steps:
            if at > cycle:
                break
            found = step
        return found


class WindowSet:
    """Per-window figures of one set of measurement windows."""

    def __init__(self):
        self.recorded = []
        self.model = []
        self.floating = []
        self.source_aclr = []
        self.bypass_aclr = []
        self.boundary = []

    def inner(self, values):
        """The values of the windows that hold no symbol boundary."""
        return [value for value, edge in zip(values, self.boundary) if not edge]


def power_mean(values_db):
    """Mean in linear power and range in dB of per-window figures."""
    mean = 10.0 * math.log10(np.mean([10.0 ** (value / 10.0) for value in values_db]))
    return mean, float(np.max(values_db) - np.min(values_db))


# =============================================================================
# Case settings
# =============================================================================

AMP_KEYS = {
    "saturation": "saturation",
    "knee": "smoothness",
    "smoothness": "smoothness",
    "am_pm_deg": "am_pm_deg",
    "delay": "delay",
    "gain": "gain",
    "phase_deg": "phase_deg",
    "noise_db": "noise_db",
    "reference_rms": "reference_rms",
    "seed": "seed",
    "cubic": "cubic",
}

REG_FIELDS = {
    "ADAPT_ROUNDS": "rounds",
    "ADAPT_ITERS": "iters",
    "ADAPT_DAMPING": "damping",
    "ADAPT_LAMBDA": "lam",
    "ADAPT_EPSILON": "epsilon",
    "PIVOT_MIN": "pivot_min",
    "NMSE_MARGIN": "nmse_margin",
    "CAP_LEN": "cap_len",
    "CORR_LEN": "corr_len",
    "COARSE_DELAY": "coarse_delay",
    "CLIP_LIMIT": "clip_limit",
    "KNOT_MIN_COUNT": "knot_min_count",
    "KNOT_MIN_OCCUPIED": "knot_min_occupied",
    "CHECK_REJECT_LIMIT": "check_reject_limit",
    "SETTLE": "settle",
}


def amplifier_settings(case):
    spec = case.get("amplifier", {})
    values = {AMP_KEYS[k]: v for k, v in spec.items() if k in AMP_KEYS}
    for key in ("in_taps", "out_taps"):
        if key in spec:
            values[key] = tuple(complex(re_part, im_part) for re_part, im_part in spec[key])
    return als.AmplifierSettings(**values)


def adapt_settings(case):
    values = {}
    for operation in case.get("apb", []):
        if operation.get("op") == "write" and operation.get("addr") in REG_FIELDS:
            values[REG_FIELDS[operation["addr"]]] = int(operation["data"])
    return als.AdaptSettings(**values)


def _first_write(case, names):
    for operation in case.get("apb", []):
        if operation.get("op") == "write" and operation.get("addr") in names:
            return int(operation["data"])
    return None


def loop_config(case, fixed=False, saturate=False, seed=1):
    """Model closed loop on the stimulus, amplifier, registers and knot range of a case.

    The knot range is taken from the first knot-scale write of the case, or
    from ``loop_checks`` when the case writes none, and the limiter clip from
    its ``LIM_CLIP`` write.
    """
    content = next((symbol["content"] for symbol in case.get("symbols", [])
                    if isinstance(symbol.get("content"), dict)), {})
    size = 1024 << int(case["symbols"][0].get("size", 3))
    scale = _first_write(case, (f"BANK0[{tm.BANK_SCALE_IDX}]", f"BANK1[{tm.BANK_SCALE_IDX}]"))
    if scale is not None:
        knot_range = 31.0 * (1 << tm.KNOT_SCALE_FRAC) / scale
    else:
        knot_range = float(case.get("loop_checks", {}).get("knot_range", 1.0))
    limiter = _first_write(case, ("LIM_CLIP",))
    return als.LoopConfig(adapt=adapt_settings(case), amp=amplifier_settings(case), size=size,
                          occupied=float(content.get("occupied", 0.42)),
                          rms=float(content.get("rms", 0.22)),
                          limiter=(limiter if limiter is not None else 32767) / 32768.0,
                          knot_range=knot_range, fixed=fixed, seed=seed,
                          dac_saturation=saturate)


def model_loop(case_path, fixed, saturate, seed, margin=None):
    """Run the model's closed loop on a case and print every capture and decision."""
    case = json.loads(Path(case_path).read_text())
    config = loop_config(case, fixed, saturate, seed)
    if margin is not None:
        config.adapt.nmse_margin = margin
    mode = "fixed-point" if fixed else "floating-point"
    dac = "saturated at the DAC code range" if fixed or saturate else "not saturated"
    print(f"MODEL {Path(case_path).stem}: {mode} loop, DPD output {dac}, knot range "
          f"{config.knot_range:.3f}, limiter {config.limiter:.4f}, rms {config.rms:.4f}, "
          f"NMSE_MARGIN {config.adapt.nmse_margin:#x}, seed {seed}")
    result = als.simulate_loop(config, verbose=True)
    print(f"MODEL events {' '.join(e for e in result.events if e != als.EVT_CAPTURE_DONE)}")
    print(f"MODEL final E/P {result.final_nmse_db:.2f} dB")
    return 0


# =============================================================================
# Checks
# =============================================================================

class Checker:
    def __init__(self, run_dir, case_path):
        self.run_dir = Path(run_dir)
        self.case = json.loads(Path(case_path).read_text())
        self.name = self.run_dir.name if Path(case_path).name == "case.json" else Path(case_path).stem
        self.checks = self.case.get("loop_checks", {})
        self.settings = adapt_settings(self.case)
        self.amp = amplifier_settings(self.case)
        self.errors = []
        self.lines = []
        self._captures = {}
        self._banks = {}
        self._next_record = 0

    def capture(self, tag):
        if tag not in self._captures:
            self._captures[tag] = CaptureDump(self.run_dir / f"capture_{tag}.txt")
        return self._captures[tag]

    def banks(self, tag):
        if tag not in self._banks:
            self._banks[tag] = BankDump(self.run_dir / f"banks_{tag}.txt")
        return self._banks[tag]

    def error(self, text):
        self.errors.append(text)

    def note(self, text):
        self.lines.append(text)
        print(text)

    # -------------------------------------------------------------------------
    # Alignment against the reference of the accuracy bounds
    # -------------------------------------------------------------------------
    def check_alignment(self, tag):
        dump = self.capture(tag)
        if dump.causes:
            self.error(f"capture {tag} rejected (causes {dump.causes:#x})")
            return None
        floating = dump.capture()
        capture = align_model.Capture(length=floating.length)
        capture.x = np.round(floating.x * als.FULL_SCALE)
        capture.u = np.round(floating.u * als.FULL_SCALE)
        capture.y = np.round(floating.y * als.FULL_SCALE)
        reference = align_model.align(capture, self.settings.corr_len, self.settings.clip_limit,
                                      search=False)
        observed = {"d0": dump.delay, "delta": dump.frac, "gain": dump.gain, "err": dump.err,
                    "pwr": dump.pwr}
        for line in align_model.compare_results(reference, observed, capture):
            self.error(f"capture {tag}: {line}")
        scope = align_model.scope_text(reference)
        self.note(f"ALIGN {tag}: d0 {dump.delay} ({reference['d0']}), delta {dump.frac:+.5f} "
                  f"({reference['delta']:+.5f}), G {dump.gain:.5f} ({reference['gain']:.5f}), "
                  f"E/P {10 * math.log10(max(dump.err, 1) / dump.pwr):.2f} dB "
                  f"({reference['nmse_db']:.2f} dB){', ' + scope if scope else ''}")
        return reference

    # -------------------------------------------------------------------------
    # Measurement windows
    # -------------------------------------------------------------------------
    def amp_log(self):
        if not hasattr(self, "_amp_log"):
            self._amp_log = AmpLog(self.run_dir / "amp.txt")
        return self._amp_log

    def window(self, tag):
        """Capture, recorded output and DAC samples of one window.

        The window is the capture's u placed in the amplifier log. Every cycle
        from the settling samples to the end must carry a DAC transfer.
        """
        dump = self.capture(tag)
        log = self.amp_log()
        if len(dump.x) != als.WINDOW:
            raise ValueError(f"window {tag}: {len(dump.x)} samples, expected {als.WINDOW}")
        placed = log.place(dump.u_words, self._next_record)
        if placed is None:
            raise ValueError(f"window {tag}: capture u not found in amp.txt")
        index, start = placed
        self._next_record = index + 1
        span = slice(start, start + als.WINDOW)
        cycles = log.cycles[index][span]
        if not log.valid[index][span].all() or np.any(np.diff(cycles) != 1):
            raise ValueError(f"window {tag}: DAC stream not valid in every cycle")
        return dump, log.out[index][span], bool(log.marker[index][span].any()), cycles[0]

    def amplifier_copy(self):
        """Largest error of the Python amplifier on the recorded DAC samples, in dB."""
        log = self.amp_log()
        worst = -math.inf
        for index in range(len(log.windows)):
            model_out = als.Amplifier(self.amp).noiseless(log.dac(index))
            settled = slice(32, len(model_out))
            error = np.max(np.abs(model_out[settled] - log.out[index][settled]))
            scale = np.sqrt(np.mean(np.abs(log.out[index][settled]) ** 2))
            worst = max(worst, 20.0 * math.log10(max(error / scale, 1e-300)))
        return worst

    def measure_windows(self, prefix, count, bank=None, float_bank=None):
        """Figures of the windows of one prefix, in the recorded and model chains.

        With ``bank`` the fixed-point DPD model runs that bank into the model
        amplifier and is held bit-exact to the DAC, and the model amplifier
        also runs in bypass on the same x. With ``float_bank`` that bank runs
        through the same model chain.
        """
        occupied = self.checks.get("occupied", 0.42)
        result = WindowSet()
        settle = slice(als.WINDOW_SETTLE, als.WINDOW)
        for number in range(count):
            tag = f"{prefix}_{number}"
            dump, out, boundary, first_cycle = self.window(tag)
            result.boundary.append(boundary)
            result.recorded.append(als.measure_window(out, dump.x, self.amp.delay, occupied))
            result.source_aclr.append(als.aclr_db(dump.x[settle], occupied))
            text = ""
            if bank is not None:
                dac = als.dac_stream(dump.x, bank)
                wrong = np.count_nonzero(dac[settle] != dump.u[settle])
                if wrong:
                    self.error(f"window {tag}: fixed-point DPD model differs from the DAC in "
                               f"{wrong} samples")
                model_out = als.Amplifier(self.amp).noiseless(dac)
                result.model.append(als.measure_window(model_out, dump.x, self.amp.delay,
                                                       occupied))
                bypass_out = als.Amplifier(self.amp).noiseless(dump.x)
                result.bypass_aclr.append(als.aclr_db(bypass_out[settle], occupied))
                text += f", model {result.model[-1].nmse_db:7.2f} dB"
            if float_bank is not None:
                float_out = als.Amplifier(self.amp).noiseless(als.dac_stream(dump.x, float_bank))
                result.floating.append(als.measure_window(float_out, dump.x, self.amp.delay,
                                                          occupied))
                text += f", float {result.floating[-1].nmse_db:7.2f} dB"
            self.note(f"WINDOW {tag}: cycle {first_cycle}, NMSE "
                      f"{result.recorded[-1].nmse_db:7.2f} dB{text}, ACLR "
                      f"{result.recorded[-1].aclr_db:7.2f} dB, DPD input "
                      f"{result.source_aclr[-1]:7.2f} dB, boundary {int(boundary)}")
        if sum(result.boundary) != count // 4:
            self.error(f"{sum(result.boundary)} windows of {prefix} hold a symbol boundary, "
                       f"expected {count // 4}")
        return result

    # -------------------------------------------------------------------------
    # Closed-loop figures
    # -------------------------------------------------------------------------
    def scatter(self):
        """E/P and fractional delay of repeated captures of one frozen bank."""
        spec = self.checks["scatter"]
        count = int(spec.get("count", 16))
        reported, best_db, offsets = [], [], []
        for number in range(count):
            tag = f"{spec['tag']}_{number}"
            dump = self.capture(tag)
            if dump.causes:
                self.error(f"capture {tag} rejected (causes {dump.causes:#x})")
                continue
            if dump.pwr == 0:
                self.error(f"capture {tag} holds no result")
                continue
            capture = dump.capture()
            estimate = dump.delay + dump.frac
            best = als.best_delay(capture, estimate)
            at_best = als.align_at(capture, best)
            reported.append(10.0 * math.log10(max(dump.err, 1) / max(dump.pwr, 1)))
            best_db.append(at_best.nmse_db)
            offsets.append(estimate - best)
            self.note(f"SCATTER {tag}: E/P {reported[-1]:7.2f} dB at d0 + delta {estimate:8.4f}, "
                      f"best delay {best:8.4f} gives {at_best.nmse_db:7.2f} dB, offset "
                      f"{offsets[-1]:+.4f}")
        if len(reported) < 2:
            self.error("fewer than two accepted scatter captures")
            return
        self.note(f"SCATTER summary over {len(reported)} captures: E/P mean {np.mean(reported):.2f} "
                  f"dB, std {np.std(reported, ddof=1):.2f} dB, range {np.ptp(reported):.2f} dB; at "
                  f"the best delay mean {np.mean(best_db):.2f} dB, std "
                  f"{np.std(best_db, ddof=1):.2f} dB, range {np.ptp(best_db):.2f} dB")
        self.note(f"SCATTER delay offset mean {np.mean(offsets):+.4f}, std "
                  f"{np.std(offsets, ddof=1):.4f}, range {np.ptp(offsets):.4f} samples")
        ratio = als.margin_db(self.settings.nmse_margin)
        spread = float(np.std(reported, ddof=1))
        self.note(f"SCATTER NMSE_MARGIN {self.settings.nmse_margin:#x} is {ratio:.3f} dB; three "
                  f"times the E/P std is {3 * spread:.3f} dB, or NMSE_MARGIN "
                  f"{math.ceil(als.MARGIN_ONE * (10.0 ** (0.3 * spread) - 1.0)):#x}")

    def margin(self):
        """Rollback decisions against NMSE_MARGIN on the stored E and P.

        Each pair names the capture of the previous bank and of the new one.
        The first pair must be within the margin and keep the new bank, the
        second must exceed it and roll back.
        """
        spec = self.checks["margin"]
        margin = self.settings.nmse_margin
        margin_db = als.margin_db(margin)
        outcomes = []
        for (previous_tag, new_tag), wanted in ((spec["within"], False), (spec["beyond"], True)):
            previous = self.capture(previous_tag)
            new = self.capture(new_tag)
            worse = not als.nmse_better(new.err, new.pwr, previous.err, previous.pwr, margin)
            ratio_db = 10.0 * math.log10((new.err * previous.pwr) / (previous.err * new.pwr))
            outcomes.append(worse)
            self.note(f"MARGIN {previous_tag} to {new_tag}: E/P up {ratio_db:+.3f} dB against "
                      f"{margin_db:.3f} dB ({margin:#x}), {'worse' if worse else 'within'}")
            if worse != wanted:
                self.error(f"{new_tag} is {'worse than' if worse else 'within'} the margin over "
                           f"{previous_tag} ({ratio_db:+.3f} dB against {margin_db:.3f} dB)")
        events = self.status_events()
        rollbacks = [number for number, value in enumerate(events)
                     if value >> STATUS_BITS["ROLLBACK"] & 1]
        expected = [len(events) - 1]
        self.note(f"MARGIN status seen by each wait: {' '.join(f'{v:08x}' for v in events)}")
        if rollbacks != expected:
            self.error(f"ROLLBACK seen by waits {rollbacks}, expected only by the last ({expected})")

    def float_als_bank(self):
        """Floating-point ALS over the round captures, following the rollbacks.

        Each round starts from the floating-point bank of the round whose bank
        the DUT had in use, so rollbacks are followed as the DUT took them.
        """
        rounds = self.settings.rounds
        written = [self.banks("start").in_use().to_words()]
        float_banks = [self.banks("start").coefs()]
        for index in range(1, rounds + 1):
            after = self.banks(f"round{index}")
            source = self._bank_source(after.bank(1 - after.active).to_words(), written)
            dump = self.capture(f"round{index}")
            alignment = als.align(dump.capture(), self.settings.corr_len)
            new, _ = als.adapt_round(alignment.z, dump.u, float_banks[source], self.settings,
                                     fixed=False)
            float_banks.append(new if new is not None else float_banks[source])
            written.append(after.in_use().to_words())
        source = self._bank_source(self.banks("done").in_use().to_words(), written)
        self.note(f"FLOAT bank in use at the end was written by round {source}")
        return float_banks[source]

    def figures(self):
        windows = self.checks["windows"]
        count = int(windows.get("count", 4))
        if count < 4:
            self.error(f"{count} windows, the procedure needs at least 4")
        done = self.banks("done").in_use()
        float_bank = self.float_als_bank().to_bank()

        copy_db = self.amplifier_copy()
        self.note(f"AMPCOPY Python amplifier against the recorded output on the RTL DAC "
                  f"stream: largest error {copy_db:.1f} dB of the output rms")
        if copy_db > AMP_COPY_DB:
            self.error(f"Python amplifier differs from the testbench by {copy_db:.1f} dB")

        bypass = self.measure_windows(windows["bypass"], count)
        final = self.measure_windows(windows["final"], count, done, float_bank)

        rtl_db, rtl_spread = power_mean([f.nmse_db for f in final.recorded])
        model_db, _ = power_mean([f.nmse_db for f in final.model])
        float_db, float_spread = power_mean([f.nmse_db for f in final.floating])
        aclr_bypass, bypass_spread = power_mean(final.bypass_aclr)
        aclr_final, final_spread = power_mean([f.aclr_db for f in final.recorded])
        aclr_source, _ = power_mean(final.source_aclr)
        aclr_recorded_bypass, _ = power_mean([f.aclr_db for f in bypass.recorded])
        gain = aclr_bypass - aclr_final
        bound = aclr_bypass - aclr_source
        inner_gain = (power_mean(final.inner(final.bypass_aclr))[0]
                      - power_mean(final.inner([f.aclr_db for f in final.recorded]))[0])
        check = self.capture("check")
        on_chip_db = 10.0 * math.log10(max(check.err, 1) / max(check.pwr, 1))

        # A list in the case names the figures it judges, true judges all three
        judged = self.checks.get("figures")
        judged = set(judged) if isinstance(judged, list) else {"nmse", "float", "aclr"}

        def verdict(name, passed):
            if name not in judged:
                return "not judged"
            return "PASS" if passed else "FAIL"

        match = abs(rtl_db - float_db) <= FLOAT_MATCH_DB
        self.note(f"FIGURE windows       {count} of {als.WINDOW} samples after the last round, "
                  f"bypass windows before the first")
        self.note(f"FIGURE nmse_db       {rtl_db:8.2f}   spread {rtl_spread:5.2f}   target <= "
                  f"{NMSE_TARGET_DB:.1f}   {verdict('nmse', rtl_db <= NMSE_TARGET_DB)}   (RTL bank in the "
                  f"model chain {model_db:.2f} dB)")
        self.note(f"FIGURE float_als_db  {float_db:8.2f}   spread {float_spread:5.2f}   difference "
                  f"{rtl_db - float_db:+.2f} within {FLOAT_MATCH_DB}   {verdict('float', match)}")
        self.note(f"FIGURE aclr_gain_db  {gain:8.2f}   spread {bypass_spread:5.2f} / "
                  f"{final_spread:4.2f}   target >= {ACLR_GAIN_DB:.1f}   "
                  f"{verdict('aclr', gain >= ACLR_GAIN_DB)}   (bypass {aclr_bypass:.2f} dB and adapted "
                  f"{aclr_final:.2f} dB on the same windows, DPD input {aclr_source:.2f} dB, "
                  f"{inner_gain:.2f} dB gain inside symbols, recorded bypass windows "
                  f"{aclr_recorded_bypass:.2f} dB)")
        self.note(f"FIGURE aclr_bound_db {bound:8.2f}   bypass output over the DPD input's own "
                  f"adjacent power, the most that any bank can give")
        self.note(f"FIGURE on_chip_ep_db {on_chip_db:8.2f}   final check capture, for reference")
        if "nmse" in judged and rtl_db > NMSE_TARGET_DB:
            self.error(f"NMSE {rtl_db:.2f} dB above {NMSE_TARGET_DB} dB")
        if "float" in judged and not match:
            self.error(f"NMSE {rtl_db:.2f} dB differs from the floating-point {float_db:.2f} dB")
        if "aclr" in judged and gain < ACLR_GAIN_DB:
            self.error(f"ACLR gain {gain:.2f} dB below {ACLR_GAIN_DB} dB")

    def trajectory(self):
        """E/P of every round capture dumped so far, next to the float loop.

        The capture of round r measures the bank that round r - 1 left in
        use, so the float bank of that round is run through the model
        amplifier on the same x.
        """
        start = self.banks("start")
        written = [start.in_use().to_words()]
        float_banks = [start.coefs()]
        before = start
        for index in range(1, self.settings.rounds + 2):
            tag = f"round{index}" if index <= self.settings.rounds else "check"
            if not (self.run_dir / f"capture_{tag}.txt").exists():
                break
            dump = self.capture(tag)
            if dump.causes:
                self.note(f"ROUND {index}: capture {tag} rejected (causes {dump.causes:#x})")
                break
            # A rollback inside the round changes the bank, so take the one
            # that the capture itself recorded.
            captured = before.bank(dump.bank).to_words()
            source = self._bank_source(captured, written)
            alignment = als.align(dump.capture(), self.settings.corr_len)
            float_db = als.evaluate_bank(dump.x, float_banks[source], self.amp, self.settings,
                                         False, EVAL_SEED).nmse_db
            float_saturated_db = als.evaluate_bank(dump.x, float_banks[source], self.amp,
                                                   self.settings, False, EVAL_SEED, True).nmse_db
            rtl_model_db = als.evaluate_bank(dump.x, before.coefs(dump.bank), self.amp,
                                             self.settings, True, EVAL_SEED).nmse_db
            reported_db = 10.0 * math.log10(max(dump.err, 1) / max(dump.pwr, 1))
            self.note(f"ROUND {index}: capture {tag} of round {source}'s bank, E/P "
                      f"{alignment.nmse_db:7.2f} dB (reported {reported_db:7.2f} dB, RTL bank in "
                      f"the model {rtl_model_db:7.2f} dB), float loop {float_db:7.2f} dB, "
                      f"{float_saturated_db:7.2f} dB with the DAC saturation")
            banks_path = self.run_dir / f"banks_{tag}.txt"
            if tag == "check" or not banks_path.exists():
                break
            after = self.banks(tag)
            source = self._bank_source(after.bank(1 - after.active).to_words(), written)
            new, _ = als.adapt_round(alignment.z, dump.u, float_banks[source], self.settings,
                                     fixed=False)
            float_banks.append(new if new is not None else float_banks[source])
            written.append(after.in_use().to_words())
            before = after

    def bank_dumps(self):
        """(begin cycle, BankDump) of every bank dump, in time order."""
        if not hasattr(self, "_bank_dumps"):
            dumps = []
            for path in self.run_dir.glob("banks_*.txt"):
                begin = dump_begin(path)
                if begin is not None:
                    dumps.append((begin, self.banks(path.stem[len("banks_"):])))
            self._bank_dumps = sorted(dumps, key=lambda entry: entry[0])
        return self._bank_dumps

    def banks_at(self, cycle):
        """The last bank dump taken before the cycle, or None."""
        found = None
        for begin, dump in self.bank_dumps():
            if begin >= cycle:
                break
            found = dump
        return found

    def tap_offsets(self, log):
        """Rows from the start line to x(0) and from start + COARSE_DELAY to y_c(-4).

        Found on every capture that a dump read back, matched to the last
        logged capture done before the dump, and required to agree.
        """
        found = set()
        for path in sorted(self.run_dir.glob("capture_*.txt")):
            begin = dump_begin(path)
            dump = self.capture(path.stem[len("capture_"):])
            logged = [c for c in log.captures if c.done is not None and c.done["cycle"] < begin]
            if begin is None or not logged or len(dump.x) != logged[-1].cap_len:
                continue
            capture = logged[-1]
            if capture.done["err"] != dump.err or capture.done["pwr"] != dump.pwr:
                self.error(f"adapt.txt: E and P of the capture before {path.name} differ from "
                           f"the registers read")
                continue
            length = capture.cap_len
            x_words = _packed_words(dump.x)
            tap = next((a for a in range(0, 64)
                        if a + length <= len(capture.x_words)
                        and np.array_equal(capture.x_words[a:a + length], x_words)
                        and np.array_equal(capture.u_words[a:a + length], dump.u_words)), None)
            y_words = _packed_words(dump.y)
            obs = next((b for b in range(-capture.coarse, 64)
                        if 0 <= b + capture.coarse
                        and b + capture.coarse + len(y_words) <= len(capture.obs_words)
                        and np.array_equal(capture.obs_words[b + capture.coarse:
                                                             b + capture.coarse + len(y_words)],
                                           y_words)), None)
            if tap is None or obs is None:
                self.error(f"adapt.txt: the logged taps do not hold the capture of {path.name}")
                continue
            found.add((tap, obs))
        if len(found) != 1:
            self.error(f"adapt.txt: capture offsets {sorted(found)}, expected one pair from the "
                       f"dumps")
            return None
        return found.pop()

    def damping_result(self, capture, rebuilt, model, before, after):
        """The written bank against the model's fixed-point round on the same capture."""
        if before is None or after is None:
            return ", written bank not dumped"
        bank = capture.done["bank"]
        expected, _ = als.adapt_round(model.z, rebuilt.u, before.coefs(bank), self.settings,
                                      True)
        if expected is None:
            return ", the model's round rejects this capture"
        written = after.in_use()
        reference = expected.to_bank()
        worst = max(int(np.max(np.abs(getattr(written, part) - getattr(reference, part))))
                    for part in ("h_in", "knots", "h_out"))
        ep_written = als.evaluate_bank(rebuilt.x, after.coefs(), self.amp, self.settings, True,
                                       EVAL_SEED).nmse_db
        ep_expected = als.evaluate_bank(rebuilt.x, expected, self.amp, self.settings, True,
                                        EVAL_SEED).nmse_db
        return (f", damped bank within {worst} LSB of the model's round, {ep_written:.2f} dB "
                f"against {ep_expected:.2f} dB on the same x")

    def sequencer_log(self):
        """Every capture of the sequence: decision, reason and E/P of the RTL and the model.

        The decision is read from the events after the capture, the model's
        E/P is section 2 on the same logged words, and the rule of step 3 is
        applied both to the E and P stored by the RTL and to the model's. The
        bank in use and the previous bank are also run on the capture's x
        through the fixed-point DPD model, the DAC saturation and the model
        amplifier at the case's starting settings, so that a decision can be
        told apart from the content of the capture.
        """
        path = self.run_dir / "adapt.txt"
        if not path.exists():
            return
        log = SequencerLog(path)
        offsets = self.tap_offsets(log)
        if offsets is None:
            return
        margin = self.settings.nmse_margin
        stored_rtl = {}
        stored_model = {}
        unchecked = False
        previous = None
        round_count = 0
        started = any(name == "ROUND_DONE" for _, name in log.events)
        sequence = [c for c in log.captures if c.done is not None
                    and log.step_at(c.start) == "STEP_CAPTURE"]
        if started and not sequence:
            self.error("adapt.txt: no capture of the sequencer logged")
        ends = [c.start for c in log.captures[1:]] + [1 << 62]
        next_start = {id(c): end for c, end in zip(log.captures, ends)}
        for number, capture in enumerate(sequence, start=1):
            events = log.events_between(capture.done["cycle"], next_start[id(capture)])
            bank = capture.done["bank"]
            saturated = np.count_nonzero(((capture.u_words & 0xFFFF) == 0x7FFF)
                                         | ((capture.u_words & 0xFFFF) == 0x8000)
                                         | ((capture.u_words >> 16 & 0xFFFF) == 0x7FFF)
                                         | ((capture.u_words >> 16 & 0xFFFF) == 0x8000))
            if not capture.accepted:
                decision = "rejected"
                reason = f"causes {capture.done['cause']:#x}"
                if "ROLLBACK" in events:
                    decision = "rolled back"
                    reason += ", CHECK_FAILED" if "CHECK_FAILED" in events else ""
                    unchecked = False
                self.note(f"SEQUENCER capture {number} bank {bank}: {decision}, {reason}")
                continue

            rebuilt = capture.rebuild(*offsets)
            if rebuilt is None:
                self.error(f"adapt.txt: capture {number} cannot be rebuilt from its taps")
                continue
            model = als.align(rebuilt, self.settings.corr_len)
            rtl_ep = (capture.done["err"], capture.done["pwr"])
            model_ep = (model.err, model.pwr)

            # Step 3 on the stored values
            rule_rtl = rule_model = "no check"
            if unchecked and previous is not None:
                if previous in stored_rtl:
                    worse = not als.nmse_better(*rtl_ep, *stored_rtl[previous], margin)
                    rule_rtl = "roll back" if worse else "keep"
                    worse_model = not als.nmse_better(*model_ep, *stored_model[previous], margin)
                    rule_model = "roll back" if worse_model else "keep"
                    change = 10.0 * math.log10((rtl_ep[0] * stored_rtl[previous][1])
                                               / (rtl_ep[1] * stored_rtl[previous][0]))
                    rule_rtl += f" ({change:+.2f} dB against the margin {als.margin_db(margin):.2f} dB)"
                else:
                    rule_rtl = rule_model = "keep, no entry for the previous bank"
            stored_rtl[bank] = rtl_ep
            stored_model[bank] = model_ep

            # Both banks on the same x
            dump = self.banks_at(capture.start)
            same_x = ""
            if dump is not None:
                ep_in_use = als.evaluate_bank(rebuilt.x, dump.coefs(bank), self.amp, self.settings,
                                              True, EVAL_SEED).nmse_db
                ep_other = als.evaluate_bank(rebuilt.x, dump.coefs(1 - bank), self.amp,
                                             self.settings, True, EVAL_SEED).nmse_db
                same_x = (f"; same x with the starting amplifier, bank {bank} {ep_in_use:.2f} dB "
                          f"and bank {1 - bank} {ep_other:.2f} dB")

            # Error share of the samples next to a saturated DAC word
            at_scale = np.zeros(len(rebuilt.u), dtype=bool)
            limit = als.CODE_MAX / als.FULL_SCALE
            hit = (np.abs(rebuilt.u.real) >= limit) | (np.abs(rebuilt.u.imag) >= limit)
            for shift in range(-4, 12):
                at_scale |= np.roll(hit, shift)
            error = np.abs(model.z - rebuilt.x) ** 2
            share = float(np.sum(error[at_scale]) / max(np.sum(error), 1e-300))

            if "ROLLBACK" in events:
                decision = "rolled back"
                reason = "E/P check" + (", CHECK_FAILED" if "CHECK_FAILED" in events else "")
                unchecked = False
            elif "KNOT_REJECT" in events or "SOLVER_REJECT" in events:
                decision = "no write"
                reason = " and ".join(n for n in ("KNOT_REJECT", "SOLVER_REJECT") if n in events)
                unchecked = False
            elif "ROUND_DONE" in events:
                round_count += 1
                decision = f"round {round_count} written"
                reason = "check passed" if unchecked else "no check"
                reason += self.damping_result(capture, rebuilt, model, dump,
                                              self.banks_at(next_start[id(capture)]))
                previous = bank
                unchecked = True
            elif "ADAPT_DONE" in events:
                decision = "kept, sequence done"
                reason = "final check passed"
                unchecked = False
            else:
                decision = "no decision logged"
                reason = "sequence ended"
            expected = rule_rtl.split(" (")[0]
            if expected in ("keep", "roll back") and (expected == "roll back") != (decision == "rolled back"):
                self.error(f"capture {number}: the rule of step 3 on the stored E and P gives "
                           f"'{expected}', the sequencer {decision}")
            self.note(f"SEQUENCER capture {number} bank {bank}: {decision} ({reason}); E/P RTL "
                      f"{capture.ep_db:.2f} dB, model {model.nmse_db:.2f} dB; step 3 on the RTL "
                      f"values: {rule_rtl}, on the model values: {rule_model}{same_x}; "
                      f"{saturated} DAC words at full scale, {100 * share:.1f}% of E within "
                      f"-4 to +11 samples of them")

    def occupied(self):
        """Occupied fraction of the stimulus, from the checks or the first ofdm symbol."""
        if "occupied" in self.checks:
            return float(self.checks["occupied"])
        for symbol in self.case.get("symbols", []):
            content = symbol.get("content", "ofdm")
            if content == "ofdm":
                return 0.8
            if isinstance(content, dict) and content.get("type", "ofdm") == "ofdm":
                return float(content.get("occupied", 0.8))
        return None

    def aclr_bound(self):
        """Adjacent-channel bound on the x of the last capture of a case without windows.

        The Python amplifier with the case's starting settings gives the
        bypass output, and its adjacent-channel ratio less that of x is the
        most that any bank can gain on that x.
        """
        occupied = self.occupied()
        tag = next((tag for tag in ["final", "check"]
                    + [f"round{index}" for index in range(self.settings.rounds, 0, -1)]
                    if (self.run_dir / f"capture_{tag}.txt").exists()), None)
        if tag is None:
            dumps = sorted(self.run_dir.glob("capture_*.txt"), key=lambda path: path.stat().st_mtime)
            tag = dumps[-1].stem[len("capture_"):] if dumps else None
        if occupied is None:
            self.note("FIGURE aclr_bound_db not measured: no ofdm stimulus")
            return
        if tag is None:
            self.note("FIGURE aclr_bound_db not measured: no capture dumped")
            return
        x = self.capture(tag).x
        settle = slice(als.WINDOW_SETTLE, len(x))
        if len(x) - als.WINDOW_SETTLE < 4096:
            self.note(f"FIGURE aclr_bound_db not measured: capture {tag} has {len(x)} samples, "
                      f"fewer than one 4096-point segment")
            return
        if not np.any(x[settle]):
            self.note(f"FIGURE aclr_bound_db not measured: capture {tag} holds no signal")
            return
        source = als.aclr_db(x[settle], occupied)
        bypass = als.aclr_db(als.Amplifier(self.amp).noiseless(x)[settle], occupied)
        self.note(f"FIGURE aclr_bound_db {bypass - source:8.2f}   capture {tag}, bypass output "
                  f"{bypass:.2f} dB over DPD input {source:.2f} dB, starting amplifier")

    def _bank_source(self, words, written):
        """Index of the round that wrote these bank words, 0 for the start."""
        for index in range(len(written) - 1, -1, -1):
            if written[index] == words:
                return index
        raise ValueError("bank in use matches no bank written by a round")

    # -------------------------------------------------------------------------
    # Sequencer behaviour
    # -------------------------------------------------------------------------
    def check_knots_held(self, before_tag, after_tag, capture_tag):
        before = self.banks(before_tag)
        after = self.banks(after_tag)
        in_use = before.coefs()
        new = after.coefs()
        alignment = als.align(self.capture(capture_tag).capture(), self.settings.corr_len)
        state = als.post_inverse(alignment.z, in_use)
        trained, top = als.knot_classes(als.knot_counts(state), self.settings.knot_min_count)
        damping = self.settings.damping_real
        tolerance = 2.0 / tm.COEF_ONE
        held = [k for k in range(top) if not trained[k]]
        for k in held:
            if abs(new.knots[k] - in_use.knots[k]) > tolerance:
                self.error(f"sparse knot {k} changed from {in_use.knots[k]:.5f} to "
                           f"{new.knots[k]:.5f}")
        if top < tm.NUM_KNOTS - 1:
            working_top = in_use.knots[top] + (new.knots[top] - in_use.knots[top]) / damping
            for k in range(top + 1, tm.NUM_KNOTS):
                expected = in_use.knots[k] + damping * (working_top - in_use.knots[k])
                if abs(new.knots[k] - expected) > 2 * tolerance:
                    self.error(f"knot {k} above the highest trained knot {top} is "
                               f"{new.knots[k]:.5f}, expected {expected:.5f}")
        self.note(f"KNOTS trained {int(np.count_nonzero(trained))}, highest {top}, "
                  f"held below {held}")

    def status_events(self):
        """STATUS value logged by every wait, in order."""
        values = []
        for line in (self.run_dir / "events.txt").read_text().splitlines():
            fields = line.split()
            if len(fields) == 5 and fields[0] == "status":
                values.append(int(fields[3], 16))
        return values

    def seen_bits(self):
        """OR of the STATUS values logged by every wait, or None."""
        path = self.run_dir / "events.txt"
        if not path.exists():
            return None
        seen = 0
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 5 and fields[0] == "status":
                seen |= int(fields[3], 16)
        return seen

    def closing(self):
        """Closing operations inside the stream, by check_closing.py."""
        try:
            notes, errors = check_closing.check(self.run_dir)
        except (OSError, ValueError, KeyError, IndexError) as problem:
            self.error(f"cannot check closing operations ({type(problem).__name__}: {problem})")
            return
        for line in notes:
            self.note(line)
        for text in errors:
            self.error(f"closing: {text}")

    def run(self):
        checks = self.checks
        self.closing()
        try:
            for tag in checks.get("alignment", []):
                self.check_alignment(tag)
            self.sequencer_log()
            if checks.get("figures"):
                self.trajectory()
                self.figures()
            if "scatter" in checks:
                self.scatter()
            if "margin" in checks:
                self.margin()
            elif "nmse_max_db" in checks:
                reference = als.align(self.capture("final").capture(), self.settings.corr_len)
                self.note(f"NMSE final {reference.nmse_db:.2f} dB")
                if reference.nmse_db > checks["nmse_max_db"]:
                    self.error(f"final NMSE {reference.nmse_db:.2f} dB above "
                               f"{checks['nmse_max_db']} dB")
            if not checks.get("figures"):
                self.aclr_bound()
            if "rounds" in checks and self.banks("done").rounds != checks["rounds"]:
                self.error(f"round count {self.banks('done').rounds}, expected {checks['rounds']}")
            for tag, count in checks.get("rounds_at", {}).items():
                if self.banks(tag).rounds != count:
                    self.error(f"round count {self.banks(tag).rounds} at {tag}, expected {count}")
            for first, second in checks.get("unchanged", []):
                if self.banks(first).words != self.banks(second).words:
                    self.error(f"banks changed between {first} and {second}")
            for first, second in checks.get("same_bank", []):
                if self.banks(first).in_use().to_words() != self.banks(second).in_use().to_words():
                    self.error(f"bank in use at {second} differs from the one at {first}")
            if "knots_held" in checks:
                self.check_knots_held(*checks["knots_held"])
            for tag, causes in checks.get("rejected", {}).items():
                dump = self.capture(tag)
                if dump.causes & causes != causes:
                    self.error(f"capture {tag} causes {dump.causes:#x}, expected {causes:#x}")
            if checks.get("never_seen") or checks.get("seen"):
                seen = self.seen_bits()
                if seen is None:
                    self.error("no event log to check status bits against")
                for name in checks.get("never_seen", []):
                    if seen is not None and seen >> STATUS_BITS[name] & 1:
                        self.error(f"{name} was set")
                for name in checks.get("seen", []):
                    if seen is not None and not seen >> STATUS_BITS[name] & 1:
                        self.error(f"{name} was never seen")
        except (OSError, ValueError, KeyError) as problem:
            self.error(f"cannot check: {problem}")

        if self.errors:
            print(f"FAIL {self.name}: {self.errors[0]}"
                  + (f" ({len(self.errors)} errors)" if len(self.errors) > 1 else ""))
            for text in self.errors[1:]:
                print(f"  {text}")
            return 1
        print(f"PASS {self.name}")
        return 0


def main(argv):
    if argv and argv[0] == "--model":
        flags = {"--fixed", "--saturate"}
        rest = [arg for arg in argv[1:] if arg not in flags]
        values = {"--seed": None, "--margin": None}
        for name in values:
            if name in rest:
                at = rest.index(name)
                values[name] = int(rest[at + 1], 0)
                del rest[at:at + 2]
        if len(rest) != 1:
            print(__doc__)
            return 2
        return model_loop(rest[0], "--fixed" in argv, "--saturate" in argv,
                          values["--seed"] or 1, values["--margin"])
    partial = "--partial" in argv
    argv = [arg for arg in argv if arg != "--partial"]
    if not argv:
        print(__doc__)
        return 2
    run_dir = Path(argv[0])
    if len(argv) > 1:
        case_path = Path(argv[1])
    elif (run_dir / "case.json").exists():
        case_path = run_dir / "case.json"
    else:
        case_path = (Path(__file__).resolve().parents[1] / "tests" / "cases" / "loop"
                     / f"{run_dir.name}.json")
    checker = Checker(run_dir, case_path)
    if partial:
        try:
            checker.trajectory()
        except (OSError, ValueError, KeyError) as problem:
            print(f"cannot follow the rounds: {problem}")
            return 1
        return 0
    return checker.run()


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
