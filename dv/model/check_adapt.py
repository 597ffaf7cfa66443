#!/usr/bin/env python3
# =============================================================================
# check_adapt.py : closed-loop figures and sequencer checks
# =============================================================================
"""Check a closed-loop run from its capture and bank dumps.

Usage: check_adapt.py [--partial] RUN_DIR [CASE.json]

With ``--partial`` only the E/P of each round capture dumped so far is
printed, next to the floating-point loop on the same captures.

The case is RUN_DIR/case.json when present, otherwise the case of the same
name in dv/tests/cases/loop. Its ``loop_checks`` object selects the checks:

``figures``
    The three closed-loop figures of the requirements from the captures
    ``bypass``, ``round1`` to ``roundN``, ``check`` (or ``final``) and the
    banks ``start`` to ``done``.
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
"""

import json
import math
import re
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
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

# Allowance for the register views of delta and G, half an LSB
GAIN_LSB = 2.0 ** -14
FRAC_LSB = 2.0 ** -16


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
    # Alignment against section 2 in double precision
    # -------------------------------------------------------------------------
    def check_alignment(self, tag):
        dump = self.capture(tag)
        if dump.causes:
            self.error(f"capture {tag} rejected (causes {dump.causes:#x})")
            return None
        reference = als.align(dump.capture(), self.settings.corr_len)
        err_ref = reference.err * 2.0 ** 30
        pwr_ref = reference.pwr * 2.0 ** 30
        gain_bound = 2.0 ** -12 * abs(reference.gain) + GAIN_LSB
        if dump.delay != reference.delay:
            self.error(f"capture {tag}: d0 {dump.delay}, expected {reference.delay}")
        if abs(dump.frac - reference.frac) > 2.0 ** -10 + FRAC_LSB:
            self.error(f"capture {tag}: delta {dump.frac:.6f}, expected {reference.frac:.6f}")
        if abs(dump.gain - reference.gain) > gain_bound:
            self.error(f"capture {tag}: G {dump.gain:.5f}, expected {reference.gain:.5f}")
        if dump.pwr != round(pwr_ref):
            self.error(f"capture {tag}: P {dump.pwr}, expected {round(pwr_ref)}")
        if abs(dump.err - err_ref) > 0.02 * err_ref + 2.0 ** -22 * pwr_ref:
            self.error(f"capture {tag}: E {dump.err}, expected {err_ref:.0f}")
        self.note(f"ALIGN {tag}: d0 {dump.delay} ({reference.delay}), delta {dump.frac:+.5f} "
                  f"({reference.frac:+.5f}), E/P {10 * math.log10(max(dump.err, 1) / dump.pwr):.2f}"
                  f" dB ({reference.nmse_db:.2f} dB)")
        return reference

    # -------------------------------------------------------------------------
    # Closed-loop figures
    # -------------------------------------------------------------------------
    def figures(self):
        rounds = self.settings.rounds
        occupied = self.checks.get("occupied", 0.42)
        tag = self.figure_capture()
        final = self.capture(tag)
        reference = als.align(final.capture(), self.settings.corr_len)
        rtl_db = reference.nmse_db
        reported_db = 10.0 * math.log10(max(final.err, 1) / max(final.pwr, 1))

        # Floating-point ALS over the round captures. Each round starts from
        # the floating-point bank of the round whose bank the DUT had in use,
        # so rollbacks are followed as the DUT took them.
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
        float_db = als.evaluate_bank(final.x, float_banks[source], self.amp, self.settings,
                                     False, EVAL_SEED).nmse_db
        rtl_model_db = als.evaluate_bank(final.x, self.banks("done").coefs(), self.amp,
                                         self.settings, True, EVAL_SEED).nmse_db

        bypass = self.capture("bypass")
        aclr_bypass = als.aclr_db(bypass.y, occupied)
        aclr_final = als.aclr_db(final.y, occupied)
        gain = aclr_bypass - aclr_final

        verdict = {True: "PASS", False: "FAIL"}
        match = abs(rtl_db - float_db) <= FLOAT_MATCH_DB
        self.note(f"FIGURE capture {tag}")
        self.note(f"FIGURE nmse_db       {rtl_db:8.2f}   target <= {NMSE_TARGET_DB:.1f}   "
                  f"{verdict[rtl_db <= NMSE_TARGET_DB]}   (E/P reported {reported_db:.2f} dB)")
        self.note(f"FIGURE float_als_db  {float_db:8.2f}   difference {rtl_db - float_db:+.2f}"
                  f" within {FLOAT_MATCH_DB}   {verdict[match]}   (RTL bank in the model "
                  f"{rtl_model_db:.2f} dB)")
        self.note(f"FIGURE aclr_gain_db  {gain:8.2f}   target >= {ACLR_GAIN_DB:.1f}   "
                  f"{verdict[gain >= ACLR_GAIN_DB]}   (bypass {aclr_bypass:.2f} dB, adapted "
                  f"{aclr_final:.2f} dB, limiter output {als.aclr_db(final.x, occupied):.2f} dB)")
        if rtl_db > NMSE_TARGET_DB:
            self.error(f"NMSE {rtl_db:.2f} dB above {NMSE_TARGET_DB} dB")
        if not match:
            self.error(f"NMSE {rtl_db:.2f} dB differs from the floating-point {float_db:.2f} dB")
        if gain < ACLR_GAIN_DB:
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
            rtl_model_db = als.evaluate_bank(dump.x, before.coefs(dump.bank), self.amp,
                                             self.settings, True, EVAL_SEED).nmse_db
            reported_db = 10.0 * math.log10(max(dump.err, 1) / max(dump.pwr, 1))
            self.note(f"ROUND {index}: capture {tag} of round {source}'s bank, E/P "
                      f"{alignment.nmse_db:7.2f} dB (reported {reported_db:7.2f} dB, RTL bank in "
                      f"the model {rtl_model_db:7.2f} dB), float loop {float_db:7.2f} dB")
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

    def figure_capture(self):
        """The capture that measures the final bank.

        The final check of the sequencer takes its capture a fixed time
        after a symbol marker, so it lies inside one symbol. A software
        capture can straddle a symbol boundary, where the DPD input itself
        has adjacent-channel power about 37 dB below the channel, so it is
        used only when the check capture does not measure the bank in use
        at the end.
        """
        if (self.run_dir / "capture_check.txt").exists():
            check = self.capture("check")
            last = self.banks(f"round{self.settings.rounds}")
            done = self.banks("done")
            if (not check.causes
                    and last.bank(check.bank).to_words() == done.in_use().to_words()):
                return "check"
        return "final"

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

    def run(self):
        checks = self.checks
        try:
            for tag in checks.get("alignment", []):
                self.check_alignment(tag)
            if checks.get("figures"):
                self.trajectory()
                self.figures()
            elif "nmse_max_db" in checks:
                reference = als.align(self.capture("final").capture(), self.settings.corr_len)
                self.note(f"NMSE final {reference.nmse_db:.2f} dB")
                if reference.nmse_db > checks["nmse_max_db"]:
                    self.error(f"final NMSE {reference.nmse_db:.2f} dB above "
                               f"{checks['nmse_max_db']} dB")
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
