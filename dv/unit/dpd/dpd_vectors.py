#!/usr/bin/env python3
# =============================================================================
# dpd_vectors.py : predistorter unit stimulus and checker
# =============================================================================
import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import tdv_model as model  # noqa: E402

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
SAMPLE_FRAC = 15
COEF_FRAC = 16
COEF_W = 18
SCALE_FRAC = 12
SCALE_W = 20
TAPS = 8
KNOTS = 32
BANK_WORDS = 97
HIN_BASE = 0
KNOT_BASE = 16
HOUT_BASE = 80
SCALE_IDX = 96

MODE_BYPASS = 0
MODE_FROZEN = 1

# Transition length the planner assumes before it writes the shadow again
LATENCY_GUESS = 160
NO_TIMEOUT = 1 << 30
SHOW = 5


def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_fixed(value, frac, width):
    q = int(np.round(value * (1 << frac)))
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, q))


# -----------------------------------------------------------------------------
# Coefficient banks
# -----------------------------------------------------------------------------
def bank_words(h_in, knots, h_out, knot_range):
    """Bank image in the window layout, from complex values."""
    words = [0] * BANK_WORDS
    mask = (1 << COEF_W) - 1

    def put(base, values):
        for k, c in enumerate(values):
            words[base + 2 * k] = to_fixed(c.real, COEF_FRAC, COEF_W) & mask
            words[base + 2 * k + 1] = to_fixed(c.imag, COEF_FRAC, COEF_W) & mask

    put(HIN_BASE, h_in)
    put(KNOT_BASE, knots)
    put(HOUT_BASE, h_out)
    words[SCALE_IDX] = int(np.round(31.0 / knot_range * (1 << SCALE_FRAC)))
    return words


def random_taps(rng, spread):
    taps = np.zeros(TAPS, complex)
    radius = spread * np.sqrt(rng.random(TAPS))
    taps += radius * np.exp(2j * np.pi * rng.random(TAPS))
    taps[0] = 1.0 + 0.5 * taps[0]
    return taps


def random_image(rng):
    """Moderate random bank: FIRs near identity, smooth gain curve."""
    h_in = random_taps(rng, 0.1)
    h_out = random_taps(rng, 0.1)
    t = np.arange(KNOTS) / 31.0
    lo, hi = sorted(rng.uniform(0.7, 1.4, 2))
    if rng.random() < 0.5:
        lo, hi = hi, lo
    bend = rng.uniform(-0.3, 0.3)
    gain = lo + (hi - lo) * t + bend * t * (1 - t)
    gain = np.clip(gain, 0.7, 1.4)
    phase = rng.uniform(-0.2, 0.2) * t**2 + rng.uniform(-0.05, 0.05) * t
    knots = gain * np.exp(1j * phase)
    return bank_words(h_in, knots, h_out, rng.uniform(0.9, 1.5))


def realistic_image():
    """Inverse of a mildly compressive amplifier with short memory."""
    h_in = np.zeros(TAPS, complex)
    h_in[:4] = [1.0, 0.06 - 0.03j, -0.02 + 0.01j, 0.008]
    h_out = np.zeros(TAPS, complex)
    h_out[:3] = [0.97 + 0.02j, 0.04j, -0.015]
    knot_range = 0.75
    r = np.arange(KNOTS) * knot_range / 31.0
    x = (r / 0.7) ** 2
    knots = (1.0 + 0.25 * x) * np.exp(0.08j * x)
    return bank_words(h_in, knots, h_out, knot_range)


def new_image(cfg, rng):
    """Next shadow image: moderate, or drawn over the whole formats."""
    choice = rng.random()
    if choice < 0.1:
        # Identity filters and knots must pass x unchanged for every S
        words = identity_words()
        words[SCALE_IDX] = int(rng.integers(0, 1 << SCALE_W))
        return words
    if cfg["banks"] == "full" and choice < 0.7:
        bank = model.DpdBank.random(rng, full_range=True)
        return [int(w) for w in bank.to_words()]
    return random_image(rng)


def identity_words():
    return [int(w) & 0xFFFFFFFF for w in model.DpdBank.identity().to_words()]


def reset_words():
    """Reset image of a bank as the register window lists it."""
    words = [0] * BANK_WORDS
    words[HIN_BASE] = 1 << COEF_FRAC
    words[HOUT_BASE] = 1 << COEF_FRAC
    for k in range(KNOTS):
        words[KNOT_BASE + 2 * k] = 1 << COEF_FRAC
    words[SCALE_IDX] = 31 << SCALE_FRAC
    return words


# -----------------------------------------------------------------------------
# Input stream
# -----------------------------------------------------------------------------
def ofdm_stream(rng, count, band, level):
    """Band-limited OFDM-like samples, hard-limited at level, in Q1.15."""
    size = 16384
    edge = max(1, int(band * size / 2))
    blocks = []
    total = 0
    while total < count:
        spectrum = np.zeros(size, complex)
        bins = np.r_[1 : edge + 1, size - edge : size]
        spectrum[bins] = np.exp(0.5j * np.pi * rng.integers(0, 4, bins.size))
        block = np.fft.ifft(spectrum)
        blocks.append(block)
        total += size
    x = np.concatenate(blocks)[:count]
    x *= (level / 3.2) / np.sqrt(np.mean(np.abs(x) ** 2))
    mag = np.abs(x)
    x = np.where(mag > level, x * level / np.maximum(mag, 1e-30), x)
    xi = np.clip(np.round(x.real * (1 << SAMPLE_FRAC)), -32768, 32767).astype(np.int64)
    xq = np.clip(np.round(x.imag * (1 << SAMPLE_FRAC)), -32768, 32767).astype(np.int64)
    return xi, xq


# -----------------------------------------------------------------------------
# Test settings
# -----------------------------------------------------------------------------
TESTS = {
    "bitexact": dict(
        seed=11,
        samples=40000,
        symbol=(150, 600),
        stall=(0.06, 6),
        band=0.3,
        level=(0.8, 0.95),
        timeouts=[NO_TIMEOUT],
        reset_at=0.55,
        read_rate=0.03,
        mode_rate=1.0 / 700,
        load_gap=(0, 1500),
        realistic=False,
        banks="moderate",
        source="ofdm",
    ),
    "corners": dict(
        seed=41,
        samples=16000,
        symbol=(150, 600),
        stall=(0.06, 6),
        band=0.3,
        level=(1.0, 1.0),
        timeouts=[NO_TIMEOUT],
        reset_at=None,
        read_rate=0.03,
        mode_rate=1.0 / 500,
        load_gap=(0, 600),
        realistic=False,
        banks="full",
        source="uniform",
    ),
    "timeout": dict(
        seed=23,
        samples=16000,
        symbol=(1200, 2400),
        stall=(0.06, 6),
        band=0.3,
        level=(0.8, 0.95),
        timeouts=[0, 1, 2, 3, 40, 300, 900, 2500],
        reset_at=None,
        read_rate=0.01,
        mode_rate=1.0 / 3000,
        load_gap=(0, 600),
        realistic=False,
        banks="moderate",
        source="ofdm",
    ),
    "nmse": dict(
        seed=37,
        samples=41600,
        symbol=(4096, 4096),
        stall=(0.02, 4),
        band=0.42 / 8,
        level=(0.7, 0.7),
        timeouts=[NO_TIMEOUT],
        reset_at=None,
        read_rate=0.0,
        mode_rate=0.0,
        load_gap=None,
        realistic=True,
        banks="realistic",
        source="ofdm",
    ),
}

PLAN_FIELDS = 14


# -----------------------------------------------------------------------------
# Planner
# -----------------------------------------------------------------------------
def plan_stream(cfg, rng):
    """Reset, enable and sample pointer for every cycle."""
    if cfg["source"] == "uniform":
        xi = rng.integers(-32768, 32768, cfg["samples"])
        xq = rng.integers(-32768, 32768, cfg["samples"])
    else:
        xi, xq = ofdm_stream(rng, cfg["samples"], cfg["band"], rng.uniform(*cfg["level"]))
    markers = np.zeros(cfg["samples"], bool)
    first = 600 if cfg["realistic"] else int(rng.integers(3, 40))
    pos = first
    while pos < cfg["samples"]:
        markers[pos] = True
        pos += int(rng.integers(cfg["symbol"][0], cfg["symbol"][1] + 1))

    reset_sample = None
    if cfg["reset_at"] is not None:
        reset_sample = int(cfg["reset_at"] * cfg["samples"])

    rst, en, ptr = [], [], []
    stall_p, stall_max = cfg["stall"]
    index = 0
    stall = 0
    for _ in range(4):
        rst.append(0)
        en.append(int(rng.integers(0, 2)))
        ptr.append(0)
    mid_reset_done = False
    while index < cfg["samples"]:
        if reset_sample is not None and not mid_reset_done and index == reset_sample:
            mid_reset_done = True
            for _ in range(int(rng.integers(1, 5))):
                rst.append(0)
                en.append(int(rng.integers(0, 2)))
                ptr.append(index)
        if stall == 0 and rng.random() < stall_p:
            stall = int(rng.integers(1, stall_max + 1))
        enable = 0 if stall > 0 else 1
        stall = max(0, stall - 1)
        rst.append(1)
        en.append(enable)
        ptr.append(index)
        index += enable
    # Drain the pipeline with the stream held at its last sample
    for _ in range(400):
        rst.append(1)
        en.append(1)
        ptr.append(cfg["samples"])
    xi = np.r_[xi, np.zeros(1, np.int64)]
    xq = np.r_[xq, np.zeros(1, np.int64)]
    markers = np.r_[markers, False]
    return dict(rst=rst, en=en, ptr=ptr, xi=xi, xq=xq, markers=markers)


def generate(test, outdir):
    cfg = TESTS[test]
    rng = np.random.default_rng(cfg["seed"])
    stream = plan_stream(cfg, rng)
    rst, en, ptr = stream["rst"], stream["en"], stream["ptr"]
    markers = stream["markers"]
    cycles = len(rst)
    entry = [bool(rst[p] and en[p]) for p in range(cycles)]
    marker_entry = [entry[p] and bool(markers[ptr[p]]) for p in range(cycles)]
    entries = [p for p in range(cycles) if marker_entry[p]]

    rows = []
    active = 0
    pending = None
    transition_until = None
    count = 0
    mode = MODE_FROZEN if cfg["realistic"] else MODE_BYPASS
    load = "idle"
    next_load = 0
    order = []
    image = None
    req_cycle = None
    timeout = cfg["timeouts"][0]
    sweep = []
    in_reset = True

    def next_marker(after):
        for e in entries:
            if e > after:
                return e
        return None

    for p in range(cycles):
        row = dict(
            rst=rst[p],
            en=en[p],
            marker=int(markers[ptr[p]]),
            sample=((int(stream["xq"][ptr[p]]) & 0xFFFF) << 16) | (int(stream["xi"][ptr[p]]) & 0xFFFF),
            mode=mode,
            req=0,
            wr_en=0,
            wr_bank=0,
            wr_index=0,
            wr_data=0,
            rd_en=0,
            rd_bank=0,
            rd_index=0,
            timeout=timeout,
        )
        if not rst[p]:
            in_reset = True
            rows.append(row)
            continue
        if in_reset:
            # State after reset, with reads of both banks from the first cycle
            in_reset = False
            active, pending, transition_until, count = 0, None, None, 0
            load, next_load, req_cycle = "idle", p, None
            sweep = [(b, i) for b in (0, 1) for i in range(BANK_WORDS)]
            if not cfg["realistic"]:
                mode = int(rng.integers(0, 3))
                row["mode"] = mode

        # Planner view of the switch state
        if pending is not None and p > pending[0] + pending[1] + 2:
            pending = None
        if transition_until is not None and count >= transition_until:
            transition_until = None
        shadow_free = pending is None and transition_until is None

        # Mode changes, some in the cycle a marker enters
        if cfg["mode_rate"] and rng.random() < cfg["mode_rate"]:
            mode = int(rng.integers(0, 3))
            row["mode"] = mode
        elif cfg["mode_rate"] and marker_entry[p] and rng.random() < 0.2:
            mode = int((mode + rng.integers(1, 3)) % 3)
            row["mode"] = mode

        # Shadow loads and switch requests
        if load == "idle" and cfg["load_gap"] is not None and p >= next_load and shadow_free:
            image = new_image(cfg, rng)
            order = list(rng.permutation(BANK_WORDS))
            if rng.random() < 0.3:
                order = order[: int(rng.integers(3, 20))]
            load = "write"
        elif load == "idle" and cfg["realistic"] and image is None:
            image = realistic_image()
            order = list(range(BANK_WORDS))
            load = "write"
        if load == "write" and shadow_free and rng.random() < 0.6:
            index = int(order.pop(0))
            junk_shift = SCALE_W if index == SCALE_IDX else COEF_W
            junk = int(rng.integers(0, 1 << (32 - junk_shift))) << junk_shift
            row.update(wr_en=1, wr_bank=1 - active, wr_index=index, wr_data=image[index] | junk)
            if not order:
                load = "request"
                choice = rng.random()
                upcoming = next_marker(p + 3)
                if cfg["realistic"]:
                    req_cycle = p + 1
                elif choice < 0.15:
                    req_cycle = p
                elif choice < 0.45 and upcoming is not None:
                    req_cycle = upcoming - int(rng.integers(1, 4))
                else:
                    req_cycle = p + int(rng.integers(1, 800))
        if load == "request" and p >= req_cycle and not marker_entry[p] and shadow_free:
            timeout = int(rng.choice(cfg["timeouts"]))
            upcoming = next_marker(p)
            if timeout != NO_TIMEOUT and upcoming is not None:
                # Keep the next marker clear of the timeout boundary, where the
                # rules leave the outcome open by a cycle or two
                gap = upcoming - p
                if gap - 2 <= timeout <= gap:
                    if gap >= 3 and rng.random() < 0.5:
                        timeout = gap - 3 - int(rng.integers(0, min(20, gap - 2)))
                    else:
                        timeout = gap + 1 + int(rng.integers(0, 50))
            row.update(req=1, timeout=timeout)
            pending = (p, timeout)
            load = "switching"
        if load == "switching" and pending is None and transition_until is None:
            load = "idle"
            next_load = p + int(rng.integers(*cfg["load_gap"])) if cfg["load_gap"] else cycles

        # Reads
        if sweep:
            bank, index = sweep.pop(0)
            row.update(rd_en=1, rd_bank=bank, rd_index=index)
        elif cfg["read_rate"] and rng.random() < cfg["read_rate"]:
            row.update(rd_en=1, rd_bank=int(rng.integers(0, 2)), rd_index=int(rng.integers(0, BANK_WORDS)))

        # Sample entry
        if entry[p]:
            if marker_entry[p] and pending is not None and 0 < p - pending[0] <= pending[1] - 1:
                active ^= 1
                pending = None
                transition_until = count + LATENCY_GUESS
            count += 1
        rows.append(row)

    path = pathlib.Path(outdir) / f"{test}.plan"
    with open(path, "w") as f:
        for r in rows:
            f.write(
                f"{r['rst']:x} {r['en']:x} {r['marker']:x} {r['sample']:08x} {r['mode']:x} "
                f"{r['req']:x} {r['wr_en']:x} {r['wr_bank']:x} {r['wr_index']:02x} "
                f"{r['wr_data']:08x} {r['rd_en']:x} {r['rd_bank']:x} {r['rd_index']:02x} "
                f"{r['timeout'] & 0xFFFFFFFF:08x}\n"
            )
    print(f"{test}: {len(rows)} cycles, {int(stream['markers'].sum())} markers -> {path}")


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------
class Findings:
    def __init__(self, test):
        self.test = test
        self.items = {}
        self.notes = []

    def add(self, category, text):
        self.items.setdefault(category, []).append(text)

    def report(self, categories):
        failed = False
        for cat in categories:
            found = self.items.get(cat, [])
            if found:
                failed = True
                print(f"FAIL {self.test}_{cat}: {len(found)} mismatches, first: {found[0]}")
                for text in found[:SHOW]:
                    print(f"  {cat}: {text}")
            else:
                print(f"PASS {self.test}_{cat}")
        for cat, found in self.items.items():
            if cat not in categories:
                failed = True
                print(f"FAIL {self.test}_{cat}: {found[0]}")
                for text in found[1:SHOW]:
                    print(f"  {cat}: {text}")
        for note in self.notes:
            print(f"  note: {note}")
        return failed


def load_plan(path):
    cols = [[] for _ in range(PLAN_FIELDS)]
    with open(path) as f:
        for line in f:
            for k, v in enumerate(line.split()):
                cols[k].append(int(v, 16))
    names = "rst en marker sample mode req wr_en wr_bank wr_index wr_data rd_en rd_bank rd_index timeout"
    return {n: c for n, c in zip(names.split(), cols)}


LOG_NAMES = (
    "o_sample o_marker pending done tmo active locked amode tap_x tap_u tap_valid "
    "tap_marker rd_data wr_en wr_bank wr_index wr_data"
).split()


def load_log(path):
    cols = [[] for _ in LOG_NAMES]
    with open(path) as f:
        for line in f:
            parts = line.split()
            if len(parts) != len(LOG_NAMES):
                continue
            for k, v in enumerate(parts):
                cols[k].append(int(v, 16) if "x" not in v.lower() else -1)
    return {n: c for n, c in zip(LOG_NAMES, cols)}


def split_iq(word):
    return sext(word, 16), sext(word >> 16, 16)


def fmt_iq(word):
    i, q = split_iq(word)
    return f"({i},{q})"


class Segment:
    """Samples and outputs between two resets."""

    def __init__(self, start):
        self.start = start
        self.cycles = []  # cycle of every enabled cycle
        self.xi, self.xq, self.marker = [], [], []
        self.sel, self.bypass, self.mode = [], [], []
        self.versions = [model.DpdBank.identity(), model.DpdBank.identity()]
        self.current = [0, 1]
        self.used = set()
        self.latency = None
        self.mode_at_marker_cycle = set()


def measure_latency(plan, log, seg_bounds):
    """Enabled-cycle latency from the first marker in and out of each segment."""
    result = []
    for start, stop in seg_bounds:
        k = 0
        first_in = first_out = None
        for p in range(start, stop):
            if not plan["en"][p]:
                continue
            if first_in is None and plan["marker"][p]:
                first_in = k
            if first_out is None and log["o_marker"][p] == 1:
                first_out = k
            k += 1
        if first_in is None or first_out is None or first_out < first_in:
            result.append(None)
        else:
            result.append(first_out - first_in)
    return result


def coverage(xi, xq, sel, bypass, banks, ui, uq):
    """Counts of the saturation and clamp cases that the stream reached."""
    v_sat = knot_clamp = 0
    limit = 1 << 17
    for index, bank in enumerate(banks):
        pick = (sel == index) & ~bypass
        if not np.any(pick):
            continue
        v_i, v_q = model.dpd_input_filter(xi, xq, bank)
        _, segment, fraction, _, _ = model.dpd_gain(v_i, v_q, bank)
        v_sat += int(np.sum(pick & ((np.abs(v_i) >= limit - 1) | (np.abs(v_q) >= limit - 1))))
        knot_clamp += int(np.sum(pick & (fraction == 1 << 16)))
    u_sat = int(np.sum(~bypass & ((np.abs(ui) >= 32767) | (np.abs(uq) >= 32767))))
    return f"v saturated {v_sat}, knot clamp {knot_clamp}, u saturated {u_sat}, bank images {len(banks)}"


def check(test, outdir):
    cfg = TESTS[test]
    plan = load_plan(pathlib.Path(outdir) / f"{test}.plan")
    log = load_log(pathlib.Path(outdir) / f"{test}.log")
    found = Findings(test)
    if identity_words() != reset_words():
        found.add("model", "DpdBank.identity().to_words() differs from the reset image of the bank window")
    cycles = len(plan["rst"])
    if len(log["o_sample"]) != cycles:
        found.add("log", f"log has {len(log['o_sample'])} cycles, plan {cycles}")
        cycles = min(cycles, len(log["o_sample"]))

    # Segments between resets
    bounds = []
    p = 0
    while p < cycles:
        while p < cycles and not plan["rst"][p]:
            p += 1
        start = p
        while p < cycles and plan["rst"][p]:
            p += 1
        if p > start:
            bounds.append((start, p))
    latencies = measure_latency(plan, log, bounds)
    for (start, _), lat in zip(bounds, latencies):
        if lat is None:
            found.add("latency", f"segment from cycle {start}: no output marker follows the first input marker")
        elif lat > LATENCY_GUESS - 8:
            found.add("latency", f"latency {lat} exceeds the planner's assumption {LATENCY_GUESS - 8}")
    if "latency" in found.items:
        return found.report([])
    found.notes.append(f"datapath latency {sorted(set(latencies))} enabled cycles")

    segments = []
    request_kinds = {"with a write": 0, "1 to 3 cycles before a marker": 0}
    timeout_values = {"switched": set(), "timed out": set()}
    done_offsets = []
    timeout_offsets = []
    for (start, stop), lat in zip(bounds, latencies):
        seg = Segment(start)
        seg.latency = lat
        segments.append(seg)
        active, mode = 0, MODE_BYPASS
        pending = None  # (request cycle, timeout)
        transition = None  # marker sample index
        switches = []  # (marker sample, entry cycle)
        timeouts = []  # request cycle, timeout
        read_expect = {}
        count = 0
        leave_cycle = {}
        prev_enabled = start - 1
        k = 0
        for p in range(start, stop):
            if plan["en"][p]:
                leave_cycle[k] = (prev_enabled + 1, p)
                prev_enabled = p
                k += 1
        skip_lock = set()
        skip_pending = set()
        allowed_done = {}
        allowed_tmo = {}

        for p in range(start, stop):
            first = p == start
            cat = "reset" if first else "state"

            # Pending request resolution by timeout
            if pending is not None:
                p0, limit = pending
                window = range(max(p0 + 1, p0 + limit), p0 + limit + 3)
                if p == window.start:
                    timeout_values["timed out"].add(limit)
                    timeouts.append(p0)
                    allowed_tmo[p0] = list(window)
                    skip_pending.update(window)
                    skip_lock.update(window)
                if p > window.stop - 1:
                    pending = None

            # Transition end
            if transition is not None:
                span = leave_cycle.get(transition + lat)
                if span is not None and p == span[0]:
                    allowed_done[transition] = list(range(span[0], span[1] + 2))
                    skip_lock.update(range(span[0], span[1] + 3))
                if span is not None and p > span[1] + 2:
                    transition = None

            # Outputs in this cycle
            exp_locked = 3 if (pending is not None or transition is not None) else (1 << active)
            obs = dict(active=log["active"][p], amode=log["amode"][p], pending=log["pending"][p], locked=log["locked"][p])
            if obs["active"] != active:
                found.add(cat, f"cycle {p}: o_active_bank expected {active}, observed {obs['active']}")
            if obs["amode"] != mode:
                found.add(cat, f"cycle {p}: o_active_mode expected {mode}, observed {obs['amode']}")
            if p not in skip_pending and obs["pending"] != int(pending is not None):
                found.add(cat, f"cycle {p}: o_switch_pending expected {int(pending is not None)}, observed {obs['pending']}")
            if p not in skip_lock and obs["locked"] != exp_locked:
                found.add(cat, f"cycle {p}: o_bank_locked expected {exp_locked:02b}, observed {obs['locked']:02b}")
            if p in read_expect:
                bank, index, value = read_expect.pop(p)
                if log["rd_data"][p] != value:
                    rc = "reset" if p - 1 - start < 2 * BANK_WORDS else "readback"
                    found.add(
                        rc,
                        f"read bank {bank} word {index} at cycle {p - 1}: expected {value:08x}, observed {log['rd_data'][p] & 0xFFFFFFFF:08x}",
                    )

            # Edge: shadow write
            if log["wr_en"][p] == 1:
                bank, index, data = log["wr_bank"][p], log["wr_index"][p], log["wr_data"][p]
                if (exp_locked >> bank) & 1 and p not in skip_lock:
                    found.add("lock", f"cycle {p}: o_bank_locked let a write into bank {bank}, which the rules lock")
                if seg.current[bank] in seg.used:
                    seg.versions.append(seg.versions[seg.current[bank]].copy())
                    seg.current[bank] = len(seg.versions) - 1
                seg.versions[seg.current[bank]].write_word(index, data)
            # Edge: read request
            if plan["rd_en"][p]:
                bank, index = plan["rd_bank"][p], plan["rd_index"][p]
                same = log["wr_en"][p] == 1 and log["wr_bank"][p] == bank and log["wr_index"][p] == index
                if not same:
                    value = int(seg.versions[seg.current[bank]].read_word(index))
                    read_expect[p + 1] = (bank, index, value)
            # Edge: sample entry
            if plan["en"][p]:
                if plan["marker"][p]:
                    if pending is not None:
                        p0, limit = pending
                        if p <= p0:
                            found.add("plan", f"cycle {p}: request and marker on one edge")
                        elif p - p0 <= limit - 1:
                            timeout_values["switched"].add(limit)
                            active ^= 1
                            pending = None
                            transition = count
                            switches.append((count, p))
                        elif p - p0 <= limit + 2:
                            found.add("plan", f"cycle {p}: marker inside the timeout boundary of request {p0}")
                    if p > start and plan["mode"][p] != plan["mode"][p - 1]:
                        seg.mode_at_marker_cycle.add(count)
                    mode = plan["mode"][p]
                seg.cycles.append(p)
                seg.xi.append(sext(plan["sample"][p], 16))
                seg.xq.append(sext(plan["sample"][p] >> 16, 16))
                seg.marker.append(plan["marker"][p])
                seg.sel.append(seg.current[active])
                seg.used.add(seg.current[active])
                seg.bypass.append(mode == MODE_BYPASS)
                seg.mode.append(mode)
                count += 1
            # Edge: switch request
            if plan["req"][p]:
                if log["wr_en"][p] == 1:
                    request_kinds["with a write"] += 1
                ahead = [q for q in range(p + 1, min(p + 4, stop)) if plan["en"][q] and plan["marker"][q]]
                if ahead:
                    request_kinds["1 to 3 cycles before a marker"] += 1
                if pending is not None or transition is not None:
                    found.add("plan", f"cycle {p}: request while a switch is pending or in transition")
                else:
                    pending = (p, plan["timeout"][p])

        # Switch-done and timeout pulses
        done_cycles = [p for p in range(start, stop) if log["done"][p] == 1]
        tmo_cycles = [p for p in range(start, stop) if log["tmo"][p] == 1]
        claimed = set()
        for n, entry_cycle in switches:
            span = leave_cycle.get(n + lat)
            if span is None:
                continue
            window = allowed_done.get(n, [])
            hits = [p for p in done_cycles if p in window]
            if len(hits) != 1:
                found.add(
                    "switch_done",
                    f"marker sample {n} (entered cycle {entry_cycle}, leaves cycle {span[1]}): "
                    f"expected one o_switch_done in cycles {window[0]}..{window[-1]}, observed {hits}",
                )
            else:
                done_offsets.append(hits[0] - span[1])
            claimed.update(hits)
        for p in done_cycles:
            if p not in claimed:
                found.add("switch_done", f"cycle {p}: o_switch_done with no switching marker leaving")
        claimed = set()
        for p0 in timeouts:
            window = allowed_tmo[p0]
            hits = [p for p in tmo_cycles if p in window]
            if len(hits) != 1:
                found.add(
                    "switch_timeout",
                    f"request at cycle {p0} with timeout {plan['timeout'][p0]} and no marker: "
                    f"expected one o_switch_timeout in cycles {window[0]}..{window[-1]}, observed {hits}",
                )
            else:
                timeout_offsets.append(hits[0] - p0 - plan["timeout"][p0])
            claimed.update(hits)
        for p in tmo_cycles:
            if p not in claimed:
                found.add("switch_timeout", f"cycle {p}: o_switch_timeout with no request timing out")
        found.notes.append(f"segment from cycle {start}: {len(switches)} switches, {len(timeouts)} timeouts")

    found.notes.append(", ".join(f"{v} requests {k}" for k, v in request_kinds.items()))
    if test == "timeout":
        found.notes.append(
            "timeouts " + ", ".join(f"{k} {sorted(v)}" for k, v in timeout_values.items())
        )
    if done_offsets:
        found.notes.append(f"o_switch_done offset from the marker's leaving cycle: {sorted(set(done_offsets))}")
    if timeout_offsets:
        found.notes.append(f"o_switch_timeout offset from request + timeout: {sorted(set(timeout_offsets))}")

    # Output stream against the fixed-point model
    nmse_figures = []
    for seg in segments:
        count = len(seg.xi)
        lat = seg.latency
        banks = seg.versions
        xi = np.array(seg.xi, np.int64)
        xq = np.array(seg.xq, np.int64)
        sel = np.array(seg.sel, np.int64)
        bypass = np.array(seg.bypass, bool)
        ui, uq = model.dpd(xi, xq, sel, bypass, banks, fixed=True)
        ui = np.asarray(ui, np.int64)
        uq = np.asarray(uq, np.int64)
        for k, p in enumerate(seg.cycles):
            n = k - lat
            word = log["o_sample"][p]
            oi, oq = split_iq(word)
            if n < 0:
                if (oi, oq) != (0, 0) or log["o_marker"][p] != 0:
                    found.add("reset", f"cycle {p}: output {k} after reset expected (0,0) no marker, observed ({oi},{oq}) marker {log['o_marker'][p]}")
                continue
            if (oi, oq) != (ui[n], uq[n]):
                mode_name = ["bypass", "frozen", "adaptive"][seg.mode[n]]
                since = n - max([m for m in range(max(0, n - 700), n + 1) if seg.marker[m]] or [-1])
                found.add(
                    "data",
                    f"sample {n} (cycle {p}), {mode_name}, bank image {seg.sel[n]}, {since} samples after a marker, "
                    f"x ({seg.xi[n]},{seg.xq[n]}): expected ({ui[n]},{uq[n]}), observed ({oi},{oq})",
                )
            if log["o_marker"][p] != seg.marker[n]:
                found.add("marker", f"sample {n} (cycle {p}): o_marker expected {seg.marker[n]}, observed {log['o_marker'][p]}")
            tap = (log["tap_valid"][p], log["tap_x"][p], log["tap_u"][p], log["tap_marker"][p])
            exp_x = ((seg.xq[n] & 0xFFFF) << 16) | (seg.xi[n] & 0xFFFF)
            exp_u = ((int(uq[n]) & 0xFFFF) << 16) | (int(ui[n]) & 0xFFFF)
            if tap != (1, exp_x, exp_u, seg.marker[n]):
                found.add(
                    "taps",
                    f"sample {n} (cycle {p}): expected valid 1 x {fmt_iq(exp_x)} u {fmt_iq(exp_u)} marker {seg.marker[n]}, "
                    f"observed valid {tap[0]} x {fmt_iq(tap[1])} u {fmt_iq(tap[2])} marker {tap[3]}",
                )
        enabled = set(seg.cycles)
        stop = seg.cycles[-1] if seg.cycles else seg.start
        for p in range(seg.start, stop):
            if p not in enabled and log["tap_valid"][p] == 1:
                found.add("taps", f"cycle {p}: o_tap_valid high in a cycle with i_enable low")
        changes = len(seg.mode_at_marker_cycle)
        modes = np.bincount(np.array(seg.mode, np.int64), minlength=3)
        found.notes.append(
            f"samples bypass/frozen/adaptive {modes[0]}/{modes[1]}/{modes[2]}, "
            f"{changes} mode changes presented in the marker's own cycle"
        )
        found.notes.append(coverage(xi, xq, sel, bypass, banks, ui, uq))

        if cfg["realistic"]:
            trained = np.array([v.to_words() != identity_words() for v in seg.versions])
            keep = (~bypass & trained[sel])[: count - lat]
            scale = float(1 << SAMPLE_FRAC)
            fi, fq = model.dpd(xi / scale, xq / scale, sel, bypass, banks, fixed=False)
            ref = (np.asarray(fi) + 1j * np.asarray(fq))[: count - lat][keep]
            out = np.array([complex(*split_iq(log["o_sample"][p])) for p in seg.cycles[lat:]])[keep]
            nmse_figures.append((model.nmse_db(ref, out / (1 << SAMPLE_FRAC)), int(keep.sum())))

    categories = ["reset", "state", "readback", "lock", "switch_done", "data", "marker", "taps"]
    if test == "timeout":
        categories.append("switch_timeout")
    failed = found.report(categories)
    if cfg["realistic"]:
        for figure, samples in nmse_figures:
            print(f"dpd_nmse_db {figure:.2f}")
            print(f"  note: NMSE over {samples} frozen-mode samples against the floating-point model")
            if samples < 32768:
                print(f"FAIL {test}_nmse: only {samples} samples measured")
                failed = True
            elif figure > -65.0:
                print(f"FAIL {test}_nmse: {figure:.2f} dB is above -65 dB")
                failed = True
            else:
                print(f"PASS {test}_nmse")
    return failed


# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Predistorter unit stimulus (gen) and log checker (check)")
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("tests", nargs="+", choices=sorted(TESTS))
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    failed = False
    for test in args.tests:
        if args.action == "gen":
            generate(test, args.dir)
        else:
            failed |= bool(check(test, args.dir))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
