#!/usr/bin/env python3
# =============================================================================
# check_top.py : top-level run checker against the reference model
# =============================================================================
"""Compare a top-level run folder with the reference model.

Usage: check_top.py RUN_DIR

The run folder holds the files of gen_vectors.py and those the testbench
recorded (dac.txt, events.txt). Prints a short report and a final line
``PASS name`` or ``FAIL name: reason``, and exits non-zero on failure. A run
with TR symbols also prints ``tr_data_error_db`` (the worst symbol's
data-carrier error added by TR, relative to its carrier power) and
``tr_papr_delta_db`` (PAPR at a CCDF of 1e-3 of the TR output less that of
the floating-point model) at the start of a line.
"""

import array
import bisect
import itertools
import json
import os
import re
import sys

import numpy as np

import tdv_align_model as align_model
import tdv_model as model

# =============================================================================
# Constants
# =============================================================================

REPO_ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
ARCH_DOC = os.path.join(REPO_ROOT, "doc", "architecture.rst")

# Bound on the enabled cycles a marker spends between the limiter input and
# the DAC, used only while L_TX is not documented.
LATENCY_BOUND = 512
REPORT_MISMATCHES = 5
DAC_BLOCK = 1 << 16
MODEL_BLOCK = 1 << 19
MAX_HYPOTHESES = 256

# Limiter look-ahead plus the half-band reach of an unseen next symbol
TAIL_UNKNOWN = 8 * 7 + model.INTERP_IMAGE_OFFSET

STATUS_BITS = {
    "IN_EARLY_LAST": 0, "IN_LATE_LAST": 1, "IN_BAD_CODE": 2, "UNDERFLOW": 3,
    "SIZE_CHANGE": 4, "SWITCH_DONE": 5, "SWITCH_TIMEOUT": 6, "KERNEL_INVALID": 7,
    "TR_DEADLINE": 8, "KERNEL_REFUSED": 9,
}
ADAPT_STATUS_MASK = 0x00FF0000
REACTIVE_KINDS = ("wait_status", "wait_register", "poll_write", "dump_capture", "dump_banks", "obs_gap",
                  "dac_stall", "idle", "amplifier")
CAPTURE_START = 1 << 2
ADAPT_START = 1 << 0
ADAPT_STOP = 1 << 1

# ADAPT_STATUS fields
ADAPT_BUSY = 1 << 16
PHASE_SHIFT = 4
PHASE_MASK = 0xF
PHASE_LAST = 8
STEP_MASK = 0xF

# Phases that each step of a running sequence may show, from the step and
# phase tables and the phase edges of the adaptation specification
STEP_PHASES = {
    1: {1},
    2: {2, 3},
    3: {8},
    4: {8},
    5: {4, 5, 6},
    6: {4, 5, 6},
    7: {4, 5, 6},
    8: {7},
    9: {7},
    10: {7},
}

# A poll of ADAPT_STATUS at one read per three cycles may see BUSY low up to
# this many cycles after it fell
EXIT_POLL_SLACK = 4

# DPD history that a segment model needs ahead of its first sample
DPD_REACH = 16

# Samples in one word of a symbol buffer, and the bound on the zero fill of
# a symbol closed by an early tlast (interface, section 3.1)
SAMPLES_PER_WORD = 8
ZERO_FILL_CYCLES = 1024

# Slots ahead of an interpolator block, more than the half-band reach
SLOT_HISTORY = model.INTERP_REACH + 16

# Cycles from the start pulse to c0, and the span searched after the
# completing edge of the CAPTURE write, which also holds the pulse's own delay
CAPTURE_LEAD = 4
CAPTURE_SEARCH = 64

# The pair on the capture taps is the sample on o_dac_tdata, so u(0) is the
# DAC transfer of cycle c0. The search span finds a latency that breaks this.
TAP_LATENCY = 0
TAP_LATENCY_SEARCH = 256

# Cycles from the start pulse to the done pulse: COARSE_DELAY + 15 CAP_LEN +
# 9 CORR_LEN + 887, and COARSE_DELAY + CAP_LEN + 72 for a rejection. The
# status bit is allowed a few cycles more to reach a STATUS read, because the
# specification does not state that path.
ALIGN_TIME_PAIRS = 15
ALIGN_TIME_CORR = 9
ALIGN_TIME_BASE = 887
REJECT_TIME_BASE = 72
STATUS_VISIBLE = 8

# Cascade figures of the half-band stages (datapath specification, section
# 3.1), measured at the tones of cases that ask for them. A DFT bin whose
# input power is above TONE_FLOOR of the largest holds a tone.
BAND_RIPPLE_DB = 0.01
BAND_IMAGE_DB = 85.0
TONE_FLOOR = 1e-6

# TR figures of the requirements, applied to cases that ask for them
TARGET_DATA_ERROR_DB = -55.0
TARGET_PAPR_DELTA_DB = 0.1
PAPR_CCDF = 1e-3

# Pass time used only to tell whether a deadline exit is possible. A symbol
# whose passes could overrun its reserve is checked with the pass count that
# TR_STAT0 reports, which exists only for the last reduced symbol.
TR_PASS_OVERHEAD = 54
TR_START_MARGIN = 64

CTRL = model.REGISTERS["CTRL"][0]
LIM_CLIP = model.REGISTERS["LIM_CLIP"][0]
DPD_SWITCH = model.REGISTERS["DPD_SWITCH"][0]
SWITCH_TIMEOUT = model.REGISTERS["SWITCH_TIMEOUT"][0]
STATUS = model.REGISTERS["STATUS"][0]
KDATA = model.REGISTERS["KDATA"][0]
ADAPT_CTRL = model.REGISTERS["ADAPT_CTRL"][0]
ADAPT_STATUS = model.REGISTERS["ADAPT_STATUS"][0]
CAP_STATUS_BUSY = 1 << 7
CAPTURE_READ_WAITS = 3


def time_base(run_cycle, dac_cycles, cycles):
    """Time base t in each of the given cycles of one reset epoch.

    The transmit path advances in every cycle after the first one out of
    reset in which the DAC output buffer holds fewer than two samples, and a
    sample leaves the buffer with each DAC transfer. With x(c) the transfers
    before cycle c this gives t(c + 1) = min(t(c) + 1, x(c) + 2) from
    t = 0 in the cycle after run_cycle, which ends with the first rising
    edge after a reset that samples it high.
    Only the cycles just before a transfer can set the minimum, so it is
    taken over the transfers instead of over every cycle.
    """
    first = run_cycle + 1
    transfers = np.asarray(dac_cycles, dtype=np.int64)
    cycles = np.asarray(cycles, dtype=np.int64)
    seen_counts = [int(np.searchsorted(transfers, cycle - 1, side="right")) for cycle in cycles.tolist()]
    bound = prefix_minimum(transfers, [seen - 1 for seen in seen_counts if seen])
    result = np.zeros(len(cycles), dtype=np.int64)
    for position, cycle in enumerate(cycles.tolist()):
        if cycle <= first:
            continue
        low = -first
        seen = seen_counts[position]
        if seen:
            low = min(low, bound[seen - 1])
        before = int(np.searchsorted(transfers, cycle - 1, side="left"))
        low = min(low, before + 2 - cycle)
        result[position] = cycle + low
    return result


def prefix_minimum(transfers, indices):
    """min over j <= k of j + 1 - transfers[j], for each k of indices.

    The running minimum is taken block by block and kept only where asked.
    """
    wanted = np.unique(np.asarray(indices, dtype=np.int64))
    found = {}
    carry = None
    end = int(wanted[-1]) + 1 if len(wanted) else 0
    for start in range(0, end, MODEL_BLOCK):
        stop = min(end, start + MODEL_BLOCK)
        running = np.minimum.accumulate(np.arange(start + 1, stop + 1, dtype=np.int64) - transfers[start:stop])
        if carry is not None:
            running = np.minimum(running, carry)
        carry = running[-1]
        for index in wanted[(wanted >= start) & (wanted < stop)].tolist():
            found[index] = int(running[index - start])
    return found


def timing_constants():
    """D_F and L_TX from the architecture specification, None if not given."""
    values = {"D_F": None, "L_TX": None}
    try:
        with open(ARCH_DOC) as handle:
            text = handle.read()
    except OSError:
        return values
    for name in values:
        match = re.search(r"\*\s+-\s+" + name + r"\s*\n\s+-\s+(\S[^\n]*)", text)
        if match and re.fullmatch(r"\d+", match.group(1).strip()):
            values[name] = int(match.group(1).strip())
    return values


# =============================================================================
# Transmit model in blocks
# =============================================================================
# The model functions work on whole arrays in int64. A long closed-loop run
# has tens of millions of DAC samples, so the chain is run in blocks with
# enough history ahead of each one to give the same samples, and its outputs
# are kept as 16-bit codes.

def narrow(values, dtype):
    """Integer samples in a narrower type, refused where they do not fit."""
    limits = np.iinfo(dtype)
    if len(values) and (values.min() < limits.min or values.max() > limits.max):
        raise ValueError(f"model samples outside the {np.dtype(dtype).name} range")
    return values.astype(dtype)


def interpolate(slot_i, slot_q, slot_marker):
    """model.interp_marked over the slot stream, with 16-bit samples."""
    slots = len(slot_i)
    out_i = np.zeros(8 * slots, dtype=np.int16)
    out_q = np.zeros(8 * slots, dtype=np.int16)
    out_marker = np.zeros(8 * slots, dtype=bool)
    step = MODEL_BLOCK // 8
    for first in range(0, slots, step):
        last = min(slots, first + step)
        low = max(0, first - SLOT_HISTORY)
        y_i, y_q, y_marker = model.interp_marked(slot_i[low:last], slot_q[low:last], slot_marker[low:last])
        skip = 8 * (first - low)
        out_i[8 * first:8 * last] = narrow(y_i[skip:], np.int16)
        out_q[8 * first:8 * last] = narrow(y_q[skip:], np.int16)
        out_marker[8 * first:8 * last] = y_marker[skip:]
    return out_i, out_q, out_marker


class SampleControls:
    """Per-sample controls of one plan, taken from its tables over any span."""

    def __init__(self, tables, marker, marker_at):
        self.tables = tables
        self.marker = marker
        self.marker_at = marker_at

    def values(self, key, first, last):
        before = int(np.searchsorted(self.marker_at, first))
        return self.tables[key][before + np.cumsum(self.marker[first:last])]


def limit(interp_i, interp_q, controls, first, last):
    """Limiter output for stream samples first to last - 1."""
    length = len(interp_i)
    lim_i = np.zeros(last - first, dtype=np.int16)
    lim_q = np.zeros(last - first, dtype=np.int16)
    for start in range(first, last, MODEL_BLOCK):
        stop = min(last, start + MODEL_BLOCK)
        low = max(0, start - model.LIMITER_SPAN)
        high = min(length, stop + model.LIMITER_SPAN)
        y_i, y_q = model.limiter(interp_i[low:high], interp_q[low:high], controls.values("clip", low, high),
                                 controls.values("lim_bypass", low, high))
        lim_i[start - first:stop - first] = narrow(y_i[start - low:stop - low], np.int16)
        lim_q[start - first:stop - first] = narrow(y_q[start - low:stop - low], np.int16)
    return lim_i, lim_q


def predistort(lim_i, lim_q, selection, bypass, banks):
    """model.dpd in blocks.

    Only the samples DPD_REACH or more after the start of the arrays have
    their whole history, unless the arrays start the stream.
    """
    length = len(lim_i)
    u_i = np.zeros(length, dtype=np.int16)
    u_q = np.zeros(length, dtype=np.int16)
    for start in range(0, length, MODEL_BLOCK):
        stop = min(length, start + MODEL_BLOCK)
        low = max(0, start - DPD_REACH)
        y_i, y_q = model.dpd(lim_i[low:stop], lim_q[low:stop], selection[low:stop], bypass[low:stop], banks)
        u_i[start:stop] = narrow(y_i[start - low:], np.int16)
        u_q[start:stop] = narrow(y_q[start - low:], np.int16)
    return u_i, u_q


def mismatches(expected_i, expected_q, observed_i, observed_q, compare):
    """Count of differing samples among the first compare, and the first few of them."""
    count = 0
    first = []
    for start in range(0, compare, MODEL_BLOCK):
        stop = min(compare, start + MODEL_BLOCK)
        wrong = np.nonzero((expected_i[start:stop] != observed_i[start:stop])
                           | (expected_q[start:stop] != observed_q[start:stop]))[0]
        count += len(wrong)
        first += (wrong[:REPORT_MISMATCHES - len(first)] + start).tolist()
    return count, first


# =============================================================================
# Run folder
# =============================================================================

def read_lines(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def read_beats(run_dir):
    """Input words of beats.txt, in line order."""
    words = []
    with open(os.path.join(run_dir, "beats.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                beat = (int(fields[0]), int(fields[1], 16), int(fields[2]), int(fields[3], 16))
                words.append(beat[1])
    return np.array(words, dtype=np.int64)


def count_lines(path):
    count = 1
    with open(path, "rb") as handle:
        while True:
            chunk = handle.read(1 << 24)
            if not chunk:
                return count
            count += chunk.count(b"\n")


def word_column(values, name):
    column = np.array(values, dtype=np.int64)
    if len(column) and (column.min() < 0 or column.max() > 0xFFFFFFFF):
        raise ValueError(f"{name}: word outside 32 bits")
    return column


class DacSegment:
    """DAC transfers of one reset epoch as word, marker and cycle columns.

    The cycle is -1 where the line has none.
    """

    def __init__(self, words, marker, cycles):
        self.words = words
        self.marker = marker
        self.cycles = cycles

    def __len__(self):
        return len(self.words)

    def slice(self, first, last):
        return DacSegment(self.words[first:last], self.marker[first:last], self.cycles[first:last])


def read_dac(run_dir):
    """DAC transfers split at reset lines, and whether any reset line was seen.

    The columns are sized from the line count and filled block by block, so
    that a long closed-loop run holds 13 bytes a transfer.
    """
    path = os.path.join(run_dir, "dac.txt")
    rows = count_lines(path)
    words = np.zeros(rows, dtype="<u4")
    marker = np.zeros(rows, dtype=bool)
    cycles = np.zeros(rows, dtype=np.int64)
    segments = []
    block_words, block_marker, block_cycles = [], [], []
    filled = 0
    opened = 0

    def flush():
        nonlocal filled
        count = len(block_words)
        words[filled:filled + count] = word_column(block_words, "dac.txt")
        marker[filled:filled + count] = np.array(block_marker, dtype=np.int64) != 0
        cycles[filled:filled + count] = block_cycles
        filled += count
        block_words.clear()
        block_marker.clear()
        block_cycles.clear()

    def close():
        nonlocal opened
        flush()
        segments.append(DacSegment(words[opened:filled], marker[opened:filled], cycles[opened:filled]))
        opened = filled

    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "reset":
                close()
                continue
            block_words.append(int(fields[0], 16))
            block_marker.append(int(fields[1]))
            block_cycles.append(int(fields[2]) if len(fields) > 2 else -1)
            if len(block_words) >= DAC_BLOCK:
                flush()
    close()
    return segments, len(segments) > 1


class TransferLog:
    """APB transfers made inside reactive operations, held as columns."""

    FIELDS = ("cycle", "write", "addr", "data", "pslverr", "op")

    def __init__(self):
        self.columns = {name: array.array("q") for name in self.FIELDS}

    def append(self, cycle, write, addr, data, pslverr, op):
        for name, value in zip(self.FIELDS, (cycle, write, addr, data, pslverr, op)):
            self.columns[name].append(value)

    def finish(self):
        self.columns = {name: np.array(values, dtype=np.int64) for name, values in self.columns.items()}

    def __len__(self):
        return len(self.columns["cycle"])

    def __getitem__(self, name):
        return self.columns[name]

    def rows(self, mask):
        """Transfers under a mask, as the dicts of read_events."""
        selected = {name: values[mask].tolist() for name, values in self.columns.items()}
        return [{"cycle": cycle, "write": bool(write), "addr": addr, "data": data, "pslverr": pslverr, "op": op}
                for cycle, write, addr, data, pslverr, op in zip(*(selected[name] for name in self.FIELDS))]


def read_events(run_dir):
    """Events split at resets, each segment a dict of lists.

    Transfers made inside a reactive operation go to ``reactive`` with the
    operation's index, the others to ``apb`` in the order they completed.
    Polls make up most of the file on a long run, so the reactive transfers
    are kept as columns (TransferLog).
    """
    segments = [_event_segment(None)]
    inside = None
    with open(os.path.join(run_dir, "events.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            segment = segments[-1]
            if kind == "reset":
                segments.append(_event_segment(int(fields[1])))
            elif kind in ("inlast", "marker"):
                segment[kind].append((int(fields[1]), int(fields[2])))
            elif kind == "apb":
                cycle, write, addr = int(fields[1]), fields[2] == "W", int(fields[3], 16)
                data, pslverr = int(fields[4], 16), int(fields[5])
                if inside is None:
                    segment["apb"].append({"cycle": cycle, "write": write, "addr": addr, "data": data,
                                           "pslverr": pslverr})
                else:
                    segment["reactive"].append(cycle, write, addr, data, pslverr, inside)
            elif kind == "op":
                index = int(fields[2])
                if fields[3] == "begin":
                    inside = index
                    segment["op_begin"][index] = int(fields[1])
                else:
                    inside = None
                    segment["op_end"][index] = int(fields[1])
            elif kind == "status":
                entry = {"cycle": int(fields[1]), "op": int(fields[2])}
                if fields[3] == "timeout":
                    entry.update(timeout=True, value=None, seen=0)
                else:
                    entry.update(timeout=False, value=int(fields[3], 16), seen=int(fields[4], 16))
                segment["status"].append(entry)
            elif kind in ("obs_gap", "dac_stall"):
                segment[kind].append((int(fields[1]), int(fields[2])))
            elif kind == "dac_run":
                segment["run"] = int(fields[1])
            elif kind == "irq":
                segment["irq"].append((int(fields[1]), int(fields[2])))
    for segment in segments:
        segment["reactive"].finish()
    return segments


def _event_segment(cycle):
    return {"reset": cycle, "run": None, "inlast": [], "marker": [], "apb": [], "reactive": TransferLog(),
            "status": [], "op_begin": {}, "op_end": {}, "obs_gap": [], "dac_stall": [], "irq": []}


def is_transfer(operation):
    return operation.get("kind") not in REACTIVE_KINDS


# =============================================================================
# Checker
# =============================================================================

class Report:

    def __init__(self):
        self.errors = []
        self.notes = []
        self.metrics = []

    def error(self, text):
        self.errors.append(text)

    def note(self, text):
        self.notes.append(text)


class TopChecker:

    def __init__(self, run_dir):
        self.run_dir = run_dir
        with open(os.path.join(run_dir, "expected.json")) as handle:
            self.expected = json.load(handle)
        self.name = self.expected["name"]
        self.report = Report()
        self.constants = timing_constants()
        self.beats = read_beats(run_dir)
        self.ready_pct = max(1, int(self.expected["config"]["dac_ready_pct"]))
        latency = self.constants["L_TX"] or LATENCY_BOUND
        self.ambiguity = 4 * latency * 100 // self.ready_pct + 64
        self.operations_by_index = {operation["index"]: operation for operation in self.expected["apb"]
                                    if "index" in operation}
        self.obs = read_obs(run_dir)
        self.tap_latency = {}

    def expected_obs_gap_pct(self):
        return int(self.expected.get("observation", {}).get("gap_pct", 0))

    # Epochs
    def epochs(self):
        dac_segments, has_reset_lines = read_dac(self.run_dir)
        event_segments = read_events(self.run_dir)
        self.event_segments = event_segments
        if not has_reset_lines and len(event_segments) > 1:
            dac_segments = self._split_dac(dac_segments[0], event_segments)
        if len(dac_segments) != len(event_segments):
            self.report.error(f"dac.txt has {len(dac_segments)} reset segments, "
                              f"events.txt has {len(event_segments)}")
            return []
        wanted = 2 if self.expected["config"]["reset_at_beat"] >= 0 else 1
        if len(dac_segments) < wanted:
            self.report.error(f"{len(dac_segments) - 1} resets recorded, {wanted - 1} mid-traffic reset expected")
            return []
        for dac, events in zip(dac_segments[:-wanted], event_segments[:-wanted]):
            if events["marker"] or dac.marker.any():
                self.report.error("markers before the reset that starts the test")
        return list(zip(dac_segments[-wanted:], event_segments[-wanted:]))

    def _split_dac(self, lines, event_segments):
        markers = np.nonzero(lines.marker)[0].tolist()
        bounds = []
        seen = len(event_segments[0]["marker"])
        for events in event_segments[1:]:
            if not events["marker"]:
                self.report.error("cannot place a reset in dac.txt (no reset line and no marker after it)")
                return [lines]
            bounds.append(markers[seen] - events["marker"][0][1])
            seen += len(events["marker"])
        edges = [0] + bounds + [len(lines)]
        return [lines.slice(edges[i], edges[i + 1]) for i in range(len(edges) - 1)]

    def run(self):
        epochs = self.epochs()
        if not epochs:
            return self.report
        symbols = self.expected["symbols"]
        operations = [operation for operation in self.expected["apb"] if is_transfer(operation)]
        observed_apb = [transfer for _, events in epochs for transfer in events["apb"]]
        leading = sum(len(events["apb"]) for events in self.event_segments[:-len(epochs)])
        if leading:
            self.report.error(f"{leading} APB transfers before the reset that starts the test")
        if len(observed_apb) != len(operations):
            self.report.error(f"{len(observed_apb)} APB transfers recorded, {len(operations)} expected")

        start = 0
        for number, (dac, events) in enumerate(epochs):
            count = len(events["apb"])
            epoch = Epoch(self, number, number == len(epochs) - 1, dac, events,
                          [symbol for symbol in symbols if symbol["epoch"] == number],
                          operations[start:start + count])
            start += count
            epoch.check()
        if len(self.tap_latency) > 1:
            self.report.error(f"capture tap to DAC latency differs between captures: {self.tap_latency}")
        return self.report


# =============================================================================
# Adaptation
# =============================================================================

def read_bank_dump(path):
    """Bank dump as begin and end cycles, registers and two lists of 97 words."""
    dump = {"begin": -1, "end": -1, "regs": {}, "banks": [[None] * model.BANK_WORDS for _ in range(2)]}
    for fields in read_lines(path):
        if fields[0] in ("begin", "end"):
            dump[fields[0]] = int(fields[1])
        elif fields[0] == "reg":
            dump["regs"][fields[1]] = None if fields[2] == "err" else int(fields[2], 16)
        elif fields[0] == "bank":
            dump["banks"][int(fields[1])][int(fields[2])] = None if fields[3] == "err" else int(fields[3], 16)
    return dump


def bank_key(bank):
    return tuple(bank.read_word(index) for index in range(model.BANK_WORDS))


def bank_from_words(words):
    bank = model.DpdBank.identity()
    for index, word in enumerate(words):
        bank.write_word(index, word)
    return bank


def read_obs(run_dir):
    """Recorded observation stream as cycle, valid and word arrays, or None."""
    path = os.path.join(run_dir, "obs.txt")
    if not os.path.exists(path):
        return None
    rows = count_lines(path)
    cycles = np.zeros(rows, dtype=np.int64)
    valid = np.zeros(rows, dtype=bool)
    words = np.zeros(rows, dtype="<u4")
    block = []
    filled = 0

    def flush():
        nonlocal filled
        count = len(block)
        columns = list(zip(*block))
        cycles[filled:filled + count] = columns[0]
        valid[filled:filled + count] = np.array(columns[1], dtype=np.int64) != 0
        words[filled:filled + count] = word_column(columns[2], "obs.txt")
        filled += count
        block.clear()

    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                block.append((int(fields[0]), int(fields[1]), int(fields[2], 16)))
            if len(block) >= DAC_BLOCK:
                flush()
    if block:
        flush()
    if not filled:
        return None
    return cycles[:filled], valid[:filled], words[:filled]


def word_of(value):
    return (int(value.real) & 0xFFFF) | ((int(value.imag) & 0xFFFF) << 16)


class AdaptChecks:
    """Reactive operations of an epoch: bank dumps, captures and sequencer switches."""

    def sequencer_started(self):
        for operation, transfer in self.transfers:
            if (operation["write"] and operation["addr"] == ADAPT_CTRL and operation["data"] & ADAPT_START
                    and not transfer["pslverr"]):
                return True
        return False

    def operation(self, index):
        return self.checker.operations_by_index.get(index)

    def load_dumps(self):
        for index in sorted(self.events["op_begin"]):
            operation = self.operation(index)
            if operation is None or operation.get("kind") not in ("dump_banks", "dump_capture"):
                continue
            if index not in self.events["op_end"]:
                self.report.error(f"{self.tag}: dump {operation['tag']} did not finish")
                continue
            if operation["kind"] == "dump_banks":
                path = os.path.join(self.checker.run_dir, f"banks_{operation['tag']}.txt")
                if not os.path.exists(path):
                    self.report.error(f"{self.tag}: banks_{operation['tag']}.txt missing")
                    continue
                dump = read_bank_dump(path)
                dump["tag"] = operation["tag"]
                self.bank_dumps.append(dump)
            else:
                path = os.path.join(self.checker.run_dir, f"capture_{operation['tag']}.txt")
                if not os.path.exists(path):
                    self.report.error(f"{self.tag}: capture_{operation['tag']}.txt missing")
                    continue
                self.capture_dumps.append(align_model.read_capture(path, operation["tag"]))

    # Sequencer switches, found marker by marker
    def sequencer_dpd(self, plan, planned_versions, bypass, active, lim_i, lim_q, marker_at, base, window,
                      compare, observed_i, observed_q):
        """DPD output with the sequencer's switches placed at markers.

        At each marker the bank in use either stays or is replaced by a
        content that some bank dump read back. The first candidate that
        reproduces the whole segment to the next marker exactly is taken,
        and a segment that none reproduces keeps the bank in use, so its
        samples show up as mismatches. The per-sample arrays start at
        stream sample base.
        """
        contents = list(plan["banks"])
        keys = {bank_key(bank): index for index, bank in enumerate(contents)}
        for dump in self.bank_dumps:
            for words in dump["banks"]:
                if any(word is None for word in words):
                    continue
                bank = bank_from_words(words)
                if bank_key(bank) not in keys:
                    keys[bank_key(bank)] = len(contents)
                    contents.append(bank)

        selection = planned_versions.copy()
        start, stop = window.start, window.start + compare
        marks = [int(mark) for mark in marker_at if start < mark < stop]
        edges = [start] + marks + [stop]
        flips = np.zeros(len(selection), dtype=np.int8)
        switches = []
        override = None
        for first, last in zip(edges[:-1], edges[1:]):
            planned = int(planned_versions[first - base])
            if first > start and planned != int(planned_versions[first - 1 - base]):
                override = None
            current = planned if override is None else override
            low = max(0, first - DPD_REACH)
            wanted_i = observed_i[first - start:last - start]
            wanted_q = observed_q[first - start:last - start]
            segment = slice(low - base, last - base)
            order = [current] + [index for index in range(len(contents)) if index != current]
            chosen = current
            for candidate in order:
                trial = selection[segment].copy()
                trial[first - low:] = candidate
                u_i, u_q = model.dpd(lim_i[segment], lim_q[segment], trial, bypass[segment], contents)
                if np.array_equal(u_i[first - low:], wanted_i) and np.array_equal(u_q[first - low:], wanted_q):
                    chosen = candidate
                    break
            if chosen != current:
                switches.append(first)
                override = chosen
                flips[first - base:] ^= 1
            selection[first - base:last - base] = chosen
        if stop - base < len(selection) and override is not None:
            selection[stop - base:] = override

        plan["switches"] += len(switches)
        plan["active"] ^= len(switches) & 1
        plan["sequencer_switches"] = switches
        self.report.note(f"{self.tag}: {len(switches)} sequencer switches found at interpolated samples "
                         f"{switches[:12]}{' ...' if len(switches) > 12 else ''}")
        u_i, u_q = predistort(lim_i, lim_q, selection, bypass, contents)
        return u_i, u_q, active ^ flips

    # Bank dumps
    def check_bank_dumps(self):
        written = []
        for operation, transfer in self.transfers:
            name = model.register_name(operation["addr"]) if operation["write"] else None
            if name and name.startswith("BANK") and not transfer["pslverr"]:
                written.append((transfer["cycle"], int(name[4]), int(name[6:-1]), operation["data"]))
        previous = None
        for dump in self.bank_dumps:
            label = f"{self.tag}: bank dump {dump['tag']}"
            failed = sum(word is None for words in dump["banks"] for word in words)
            if failed:
                self.report.error(f"{label}: {failed} bank reads answered PSLVERR")
                continue
            start_switch = dump["regs"].get("DPD_SWITCH")
            end_switch = dump["regs"].get("DPD_SWITCH_END")
            if not self.sequencer:
                banks = [model.DpdBank.identity(), model.DpdBank.identity()]
                for cycle, bank, index, data in written:
                    if cycle < dump["begin"]:
                        banks[bank].write_word(index, data)
                for bank in range(2):
                    expected = bank_key(banks[bank])
                    for index, word in enumerate(dump["banks"][bank]):
                        if word != expected[index]:
                            self.report.error(f"{label}: BANK{bank}[{index}] read {word:08x}, "
                                              f"written {expected[index]:08x}")
                            break
            active = self.active_at(dump["begin"])
            if active is not None and start_switch is not None and (start_switch >> 8) & 1 != active:
                self.report.error(f"{label}: DPD_SWITCH.ACTIVE {(start_switch >> 8) & 1}, the DAC stream "
                                  f"shows bank {active} in use")

            # A bank in use is never written: the active bank is unchanged between
            # two dumps with no switch between them
            count = dump["regs"].get("CNT_SWITCH")
            if previous is not None and start_switch is not None and count is not None:
                before, before_count = previous
                bank = (start_switch >> 8) & 1
                if before_count == count and before["regs"].get("DPD_SWITCH_END") is not None and \
                        (before["regs"]["DPD_SWITCH_END"] >> 8) & 1 == bank and \
                        before["banks"][bank] != dump["banks"][bank]:
                    self.report.error(f"{label}: bank {bank} in use changed since dump {before['tag']} "
                                      f"with no switch between")
            if end_switch is not None and start_switch is not None and \
                    (end_switch >> 8) & 1 == (start_switch >> 8) & 1:
                previous = (dump, count)
            else:
                previous = None
            self.report.note(f"{label}: {'compared with the written words, ' if not self.sequencer else ''}"
                             f"DPD_SWITCH {start_switch if start_switch is None else f'{start_switch:08x}'}, "
                             f"CNT_SWITCH {count}")

    # Sequencer phase and exit
    def status_reads(self):
        """ADAPT_STATUS reads and ADAPT_CTRL or CTRL writes of the epoch in cycle order."""
        addresses = (ADAPT_STATUS, ADAPT_CTRL, CTRL)
        transfers = [transfer for transfer in self.events["apb"]
                     if not transfer["pslverr"] and transfer["addr"] in addresses]
        reactive = self.events["reactive"]
        transfers += reactive.rows((reactive["pslverr"] == 0) & np.isin(reactive["addr"], addresses))
        return sorted(transfers, key=lambda transfer: transfer["cycle"])

    def check_phase_reads(self):
        """PHASE is IDLE exactly when BUSY is zero, and otherwise one that the step allows."""
        for transfer in self.status_reads():
            if transfer["write"] or transfer["addr"] != ADAPT_STATUS:
                continue
            phase = (transfer["data"] >> PHASE_SHIFT) & PHASE_MASK
            step = transfer["data"] & STEP_MASK
            label = f"{self.tag}: ADAPT_STATUS read {transfer['data']:08x} at cycle {transfer['cycle']}"
            if phase > PHASE_LAST:
                self.report.error(f"{label}: PHASE {phase} is not defined")
            elif not transfer["data"] & ADAPT_BUSY:
                if phase:
                    self.report.error(f"{label}: PHASE {phase} with BUSY zero")
            elif phase not in STEP_PHASES.get(step, ()):
                self.report.error(f"{label}: PHASE {phase} in STEP {step} of a running sequence")

    def check_stop_exit(self):
        """BUSY reads zero within the exit bound of every STOP write."""
        bound = self.checker.expected.get("stop_exit_bound")
        if bound is None:
            return
        transfers = self.status_reads()
        stops = 0
        worst = 0
        for position, stop in enumerate(transfers):
            if not (stop["write"] and stop["addr"] == ADAPT_CTRL and stop["data"] & ADAPT_STOP):
                continue
            stops += 1
            label = f"{self.tag}: STOP written at cycle {stop['cycle']}"
            cleared = None
            for transfer in transfers[position + 1:]:
                if transfer["write"]:
                    break
                late = transfer["cycle"] - stop["cycle"]
                if not transfer["data"] & ADAPT_BUSY:
                    cleared = late
                    break
                if late > bound:
                    self.report.error(f"{label}: BUSY still read one {late} cycles later, bound {bound}")
                    break
            if cleared is None:
                self.report.error(f"{label}: no ADAPT_STATUS read with BUSY zero followed")
                continue
            if cleared > bound + EXIT_POLL_SLACK:
                self.report.error(f"{label}: first read with BUSY zero {cleared} cycles later, bound {bound}")
            worst = max(worst, cleared)
        if not stops:
            self.report.error(f"{self.tag}: the case sets an exit bound but no STOP was written")
            return
        self.report.note(f"{self.tag}: {stops} STOP writes, BUSY read zero at most {worst} cycles after "
                         f"the write (bound {bound})")

    def check_banks_unchanged(self):
        """Both banks, the bank in use and the switch count equal in each named pair of dumps."""
        dumps = {dump["tag"]: dump for dump in self.bank_dumps}
        for before_tag, after_tag in self.checker.expected.get("banks_unchanged", []):
            label = f"{self.tag}: banks {before_tag} to {after_tag}"
            before, after = dumps.get(before_tag), dumps.get(after_tag)
            if before is None or after is None:
                self.report.error(f"{label}: dump {before_tag if before is None else after_tag} missing")
                continue
            for bank in range(2):
                changed = [index for index in range(model.BANK_WORDS)
                           if before["banks"][bank][index] is None
                           or before["banks"][bank][index] != after["banks"][bank][index]]
                if changed:
                    index = changed[0]
                    old, new = before["banks"][bank][index], after["banks"][bank][index]
                    self.report.error(f"{label}: {len(changed)} words of bank {bank} differ or failed, "
                                      f"first BANK{bank}[{index}] {old if old is None else f'{old:08x}'} to "
                                      f"{new if new is None else f'{new:08x}'}")
            for name, mask in (("DPD_SWITCH", 0x100), ("CNT_SWITCH", 0xFFFFFFFF)):
                old, new = before["regs"].get(name), after["regs"].get(name)
                if old is None or new is None or (old ^ new) & mask:
                    self.report.error(f"{label}: {name} {old} then {new}")
            self.report.note(f"{label}: both banks unchanged")

    def check_switch_events(self):
        """Every ROUND_DONE and ROLLBACK seen follows a switch found in the stream."""
        if not self.sequencer or not self.plan or self.expected_dac is None:
            return
        positions = [first - self.offset for first in self.plan.get("sequencer_switches", [])]
        switch_cycles = sorted(int(self.dac_cycles[index]) for index in positions
                               if 0 <= index < len(self.dac_cycles))
        events = 0
        for entry in self.events["status"]:
            if entry["timeout"]:
                continue
            events += bin(entry["seen"] & ((1 << 20) | (1 << 21))).count("1")
            found = sum(1 for cycle in switch_cycles if cycle <= entry["cycle"])
            if events > found:
                self.report.error(f"{self.tag}: {events} ROUND_DONE or ROLLBACK events seen by cycle "
                                  f"{entry['cycle']}, {found} sequencer switches reached the DAC before it")
                return

    def active_at(self, cycle):
        """Bank in use at the DPD output for the DAC sample of a cycle, if settled."""
        if self.sample_bank is None or not len(self.dac_cycles):
            return None
        index = int(np.searchsorted(self.dac_cycles, cycle))
        low, high = max(0, index - 512), min(len(self.sample_bank), index + 512)
        if low >= high:
            return None
        window = self.sample_bank[low:high]
        return int(window[0]) if np.all(window == window[0]) else None

    # Captures
    def capture_start(self, before):
        """Completing cycle of the last CAPTURE command before a cycle, or None."""
        start = None
        for operation, transfer in self.transfers:
            if (operation["write"] and operation["addr"] == ADAPT_CTRL and operation["data"] & CAPTURE_START
                    and not transfer["pslverr"] and transfer["cycle"] < before):
                start = transfer["cycle"]
        return start

    def dac_match(self, capture, start):
        """DAC index of u(0) where u is a run of consecutive DAC samples, or None.

        With a known start the run must begin within the search span after
        it. A capture of zeros only is never placed, because it matches
        anywhere in a silent stream.
        """
        words = self.words
        length = capture.length
        if length == 0 or len(words) < length:
            return None
        u_words = np.array([word_of(value) for value in capture.u], dtype=np.int64)
        if not np.any(u_words):
            return None
        head = min(length, 32)
        candidates = np.nonzero(words[:len(words) - length + 1] == u_words[0])[0]
        if start is not None:
            cycles = self.dac_cycles[candidates]
            candidates = candidates[(cycles >= start) & (cycles <= start + CAPTURE_LEAD + CAPTURE_SEARCH)]
        for index in candidates:
            if np.array_equal(words[index:index + head], u_words[:head]) and \
                    np.array_equal(words[index:index + length], u_words):
                return int(index)
        return None

    def obs_match(self, capture, coarse, low, high):
        """c0 in [low, high] at which the recorded observation gives every y_c, or None."""
        if self.checker.obs is None:
            return None
        cycles, _, words = self.checker.obs
        y_words = np.array([word_of(value) for value in capture.y], dtype=np.int64)
        for c0 in range(low, high + 1):
            first = c0 + coarse - align_model.Y_LEAD
            index = int(np.searchsorted(cycles, first))
            if index + len(y_words) > len(cycles) or cycles[index] != first:
                continue
            if cycles[index + len(y_words) - 1] != first + len(y_words) - 1:
                continue
            if np.array_equal(words[index:index + len(y_words)], y_words):
                return c0
        return None

    def expected_causes(self, capture, c0_low, c0_high, coarse, dac_index, reference):
        """Cause bits as (known mask, value) from the recorded streams."""
        known = align_model.CAUSE_CLIP
        value = align_model.CAUSE_CLIP if reference["clip_cause"] else 0
        length = capture.length
        window_end = coarse + length + 67

        # Observation gaps over the y_c cycles
        gaps = None
        if self.checker.obs is not None:
            cycles, valid, _ = self.checker.obs
            gaps = cycles[valid == 0]
        elif not self.checker.expected_obs_gap_pct():
            gaps = np.array([first + k for first, span in self.events["obs_gap"] for k in range(span)],
                            dtype=np.int64)
        if gaps is not None:
            hits = [np.any((gaps >= c0 + coarse - 4) & (gaps <= c0 + window_end)) for c0 in (c0_low, c0_high)]
            if hits[0] == hits[1]:
                known |= align_model.CAUSE_GAP
                value |= align_model.CAUSE_GAP if hits[0] else 0

        # DAC cycles with no transfer over the capture window
        if len(self.dac_cycles) and self.dac_cycles[0] >= 0:
            stalls = [self.transfer_missing(c0, c0 + window_end) for c0 in (c0_low, c0_high)]
            if stalls[0] == stalls[1]:
                known |= align_model.CAUSE_STALL
                value |= align_model.CAUSE_STALL if stalls[0] else 0

        # Bank carried by the first and last pair
        if dac_index is not None and self.sample_bank is not None and \
                dac_index + length <= len(self.sample_bank):
            known |= align_model.CAUSE_BANK
            if self.sample_bank[dac_index] != self.sample_bank[dac_index + length - 1]:
                value |= align_model.CAUSE_BANK
        return known, value

    def transfer_missing(self, first, last):
        """Whether some cycle from first to last carries no DAC transfer."""
        if self.unique_cycles is None:
            cycles = self.dac_cycles
            last_pair = len(cycles) - 1
            increasing = all(np.all(cycles[start + 1:min(last_pair, start + MODEL_BLOCK) + 1]
                                    > cycles[start:min(last_pair, start + MODEL_BLOCK)])
                             for start in range(0, last_pair, MODEL_BLOCK))
            self.unique_cycles = cycles if increasing else np.unique(cycles)
        low = int(np.searchsorted(self.unique_cycles, first, side="left"))
        high = int(np.searchsorted(self.unique_cycles, last, side="right"))
        return high - low < last - first + 1

    def check_capture_time(self, label, capture, c0, coarse, corr_len, accepted):
        """The STATUS wait that saw the capture end, against the specification's cycle count."""
        pulse = c0 - CAPTURE_LEAD
        if accepted:
            length = (coarse + ALIGN_TIME_PAIRS * capture.length + ALIGN_TIME_CORR * corr_len
                      + ALIGN_TIME_BASE)
        else:
            length = coarse + capture.length + REJECT_TIME_BASE
        seen = [entry for entry in self.events["status"]
                if not entry["timeout"] and entry["cycle"] > pulse and entry["cycle"] < capture.begin
                and entry["seen"] & ((1 << 16) | (1 << 17))]
        if not seen:
            return
        entry = seen[-1]
        operation = self.operation(entry["op"]) or {}
        poll = int(operation.get("poll", 0))
        # The last read of the wait saw the bit and the one before it did not
        reactive = self.events["reactive"]
        reads = sorted(reactive["cycle"][(reactive["op"] == entry["op"]) & (reactive["write"] == 0)
                                         & (reactive["cycle"] <= entry["cycle"])].tolist())
        if not reads:
            return
        seen_at = reads[-1]
        last_miss = reads[-2] if len(reads) > 1 else None
        done = pulse + length
        if seen_at < done:
            self.report.error(f"{label}: the capture ended by cycle {seen_at}, "
                              f"{done - seen_at} cycles before the specification's count")
        elif last_miss is not None and last_miss > done + STATUS_VISIBLE:
            self.report.error(f"{label}: the capture had not ended at cycle {last_miss}, "
                              f"{last_miss - done} cycles after the specification's count "
                              f"({length} from the start pulse)")
        else:
            self.report.note(f"{label}: STATUS shows the end between {last_miss - done if last_miss else '?'} "
                             f"and {seen_at - done} cycles after the specification's count")

    def check_captures(self):
        last_accepted = None
        for capture in self.capture_dumps:
            label = f"{self.tag}: capture {capture.tag}"
            observed = align_model.decode(capture)
            regs = capture.registers
            if capture.length == 0 or capture.read_errors or capture.addr_error:
                self.report.error(f"{label}: incomplete dump (CAP_LEN {regs.get('CAP_LEN')}, "
                                  f"{capture.read_errors} reads with PSLVERR)")
                continue
            if observed.get("busy"):
                self.report.error(f"{label}: CAP_STATUS.BUSY set while the memories were read")
            coarse = regs.get("COARSE_DELAY")
            corr_len = regs.get("CORR_LEN")
            clip_limit = regs.get("CLIP_LIMIT")
            if None in (coarse, corr_len, clip_limit):
                self.report.error(f"{label}: capture settings not readable")
                continue
            reference = align_model.align(capture, corr_len, clip_limit)

            # Place the capture in the recorded streams
            start = self.capture_start(capture.begin)
            dac_index = self.dac_match(capture, start)
            x_note = ""
            if dac_index is not None and self.expected_lim is not None:
                lim_i, lim_q = self.expected_lim
                span = slice(dac_index, dac_index + capture.length)
                if span.stop <= len(lim_i):
                    wrong = np.nonzero((lim_i[span] != capture.x.real.astype(np.int64))
                                       | (lim_q[span] != capture.x.imag.astype(np.int64)))[0]
                    if len(wrong):
                        n = int(wrong[0])
                        self.report.error(f"{label}: x({n}) is {capture.x[n]}, the DPD input of DAC sample "
                                          f"{dac_index + n} is ({int(lim_i[dac_index + n])}, "
                                          f"{int(lim_q[dac_index + n])}); {len(wrong)} pairs differ")
                    x_note = ", x matches the DPD input"
            if start is not None:
                c0_low, c0_high = start + CAPTURE_LEAD, start + CAPTURE_LEAD + CAPTURE_SEARCH
            elif dac_index is not None:
                dac_cycle = int(self.dac_cycles[dac_index])
                c0_low, c0_high = dac_cycle - TAP_LATENCY_SEARCH, dac_cycle
            else:
                c0_low = c0_high = None
            c0 = None
            if c0_low is not None:
                c0 = self.obs_match(capture, coarse, c0_low, c0_high)
                if c0 is not None:
                    c0_low = c0_high = c0
                elif self.checker.obs is not None:
                    self.report.error(f"{label}: y_c is not the observation stream at c0 + COARSE_DELAY + k "
                                      f"for any c0 from {c0_low} to {c0_high}")
            timing = []
            if c0 is not None and start is not None:
                timing.append(f"c0 = start + {c0 - start}")
                if c0 - start < CAPTURE_LEAD:
                    self.report.error(f"{label}: c0 is {c0 - start} cycles after the CAPTURE write")
            if c0 is not None and dac_index is not None:
                latency = int(self.dac_cycles[dac_index]) - c0
                timing.append(f"u(0) at the DAC {latency} cycles after c0")
                self.checker.tap_latency.setdefault(latency, []).append(capture.tag)
                if latency != TAP_LATENCY:
                    self.report.error(f"{label}: u(0) is the DAC sample of cycle c0 + {latency}, "
                                      f"expected c0 + {TAP_LATENCY}")
            if start is not None and c0 is None:
                c0_high = c0_low + CAPTURE_SEARCH // 8

            # Rejection causes
            causes = observed.get("causes")
            if c0_low is not None:
                known, value = self.expected_causes(capture, c0_low, c0_high, coarse, dac_index, reference)
            else:
                known, value = align_model.CAUSE_CLIP, align_model.CAUSE_CLIP if reference["clip_cause"] else 0
            if causes is not None and (causes ^ value) & known:
                self.report.error(f"{label}: causes {align_model.cause_text(causes)}, expected "
                                  f"{align_model.cause_text(value)} (checked {align_model.cause_text(known)})")
            if observed.get("clip_count") != reference["clip_count"]:
                self.report.error(f"{label}: clip count {observed.get('clip_count')}, expected "
                                  f"{reference['clip_count']}")
            if dac_index is not None and self.sample_bank is not None and "bank" in observed and \
                    observed["bank"] != int(self.sample_bank[dac_index]):
                self.report.error(f"{label}: bank {observed['bank']} recorded, x(0) carries bank "
                                  f"{int(self.sample_bank[dac_index])}")

            accepted = causes == 0
            if causes is not None and c0 is not None and start is not None and \
                    self.checker.expected.get("check_capture_time"):
                self.check_capture_time(label, capture, c0, coarse, corr_len, accepted)
            if accepted:
                for line in align_model.compare_results(reference, observed, capture):
                    self.report.error(f"{label}: {line}")
                last_accepted = observed
            elif last_accepted is not None:
                for name in ("err", "pwr", "gain"):
                    if observed.get(name) != last_accepted.get(name):
                        self.report.error(f"{label}: rejected capture changed {name.upper()} from the last "
                                          f"accepted capture")
            scope = align_model.scope_text(reference) if accepted else ""
            self.report.note(f"{label}: {'accepted' if accepted else 'rejected ' + align_model.cause_text(causes or 0)}"
                             f", d0 {reference['d0']} ({observed.get('d0')}), delta {reference['delta']:+.5f} "
                             f"({observed.get('delta', float('nan')):+.5f}, least error "
                             f"{reference['best']:+.5f} at {reference['best_nmse_db']:.2f} dB), "
                             f"G {reference['gain']:.5f} "
                             f"({observed.get('gain', complex('nan')):.5f}), E/P {reference['nmse_db']:.2f} dB, "
                             f"clips {reference['clip_count']}{x_note}"
                             f"{', ' + ', '.join(timing) if timing else ''}"
                             f"{', ' + scope if scope else ''}")
            self.report.metrics.append(f"capture {capture.tag} d0 {reference['d0']} delta "
                                       f"{reference['delta']:+.5f} nmse_db {reference['nmse_db']:.2f}")


# =============================================================================
# Readback indices
# =============================================================================

class IndexTracker:
    """CAP_ADDR, KADDR and the kernel words of one epoch, as software sees them.

    Plain transfers come in through transfer() in the order they completed,
    and the transfers of reactive operations (dumps and polls) between them
    are applied by cycle. A read of CAP_ADDR, KADDR or KDATA gets its expected
    value from here. Every plain capture read is kept, so that finish() can
    hold the words read between captures to one capture of the recorded
    streams.
    """

    CAPTURE_NAMES = ("CAP_X", "CAP_U", "CAP_Y")

    def __init__(self, epoch):
        self.epoch = epoch
        self.report = epoch.report
        self.cap_addr = 0
        self.cap_len = model.REGISTERS["CAP_LEN"][2]
        self.coarse = model.REGISTERS["COARSE_DELAY"][2]
        self.kernel_addr = 0
        self.kernel_words = {}
        self.capture_reads = []
        self.busy_reads = []
        self.irq_mask = model.REGISTERS["IRQ_MASK"][2]
        self.irq_reads = []
        self.reactive = epoch.events["reactive"]
        self.next_reactive = 0

    def catch_up(self, cycle):
        reactive = self.reactive
        while self.next_reactive < len(reactive) and reactive["cycle"][self.next_reactive] < cycle:
            row = self.next_reactive
            self.next_reactive += 1
            addr = int(reactive["addr"][row])
            name = model.register_name(addr & ~3) if not addr & 3 else None
            self.apply(bool(reactive["write"][row]), name, int(reactive["data"][row]),
                       bool(reactive["pslverr"][row]), int(reactive["cycle"][row]), None)

    def transfer(self, operation, transfer, name, label):
        """Expected read value of an index register or kernel word, else None."""
        self.catch_up(transfer["cycle"])
        if operation["addr"] & 3:
            return None
        data = operation["data"] if operation["write"] else transfer["data"]
        return self.apply(operation["write"], name, data, bool(transfer["pslverr"]), transfer["cycle"], label)

    def apply(self, write, name, data, error, cycle, label):
        if name is None:
            return None

        # Capture settings and the readback index
        if write:
            if error:
                return None
            if name == "IRQ_MASK":
                self.irq_mask = data
            elif name == "CAP_LEN":
                self.cap_len = data
            elif name == "COARSE_DELAY":
                self.coarse = data
            elif name == "CAP_ADDR":
                self.cap_addr = data
            elif name == "KADDR":
                self.kernel_addr = data & 0xFFFF
            elif name == "KDATA":
                self.kernel_words[self.kernel_addr] = data
                self.kernel_addr = (self.kernel_addr + 1) & 0xFFFF
            return None
        if name == "CAP_ADDR":
            return self.cap_addr
        if name == "CAP_STATUS" and not error:
            self.busy_reads.append((cycle, bool(data & CAP_STATUS_BUSY)))
            return None
        if name in ("STATUS", "IRQ_STATUS") and not error:
            pending = data if name == "IRQ_STATUS" else data & self.irq_mask
            self.irq_reads.append((cycle, name, data, self.irq_mask, pending != 0))
            return None
        if name in self.CAPTURE_NAMES:
            limit = self.cap_len + (align_model.Y_EXTRA if name == "CAP_Y" else 0)
            if label is not None:
                if self.cap_addr >= limit and not error:
                    self.report.error(f"{label}: read at CAP_ADDR {self.cap_addr} answered without PSLVERR, "
                                      f"limit {limit}")
                self.capture_reads.append((cycle, name, self.cap_addr, data, error, self.cap_len,
                                           self.coarse))
            if name == "CAP_Y" and not error:
                self.cap_addr += 1
            return None

        # Kernel store readback
        if name == "KADDR":
            return self.kernel_addr
        if name == "KDATA":
            if error:
                return None
            expected = self.kernel_words.get(self.kernel_addr)
            self.kernel_addr = (self.kernel_addr + 1) & 0xFFFF
            return expected
        return None

    def finish(self):
        self.catch_up(float("inf"))
        self.check_busy_rule()
        self.check_capture_words()
        self.check_interrupt()

    def check_interrupt(self):
        """o_irq against every STATUS and IRQ_STATUS read (interface, section 6.3).

        The read completing on edge c returns the register of the cycle
        before it, and the registered interrupt shows that value in the
        cycle after edge c. The testbench logs a change on the edge that
        first samples it, so the level is looked up at c + 1 and, where the
        read data is itself registered, at c + 2.
        """
        changes = self.epoch.events["irq"]
        cycles = [cycle for cycle, _ in changes]

        def level(cycle):
            row = bisect.bisect_right(cycles, cycle)
            return bool(changes[row - 1][1]) if row else False

        wrong = [entry for entry in self.irq_reads
                 if level(entry[0] + 1) != entry[-1] and level(entry[0] + 2) != entry[-1]]
        if wrong:
            cycle, name, data, mask, expected = wrong[0]
            self.report.error(f"{self.epoch.tag}: o_irq {int(not expected)} after the {name} read of {data:08x} "
                              f"at cycle {cycle} (IRQ_MASK {mask:08x}); "
                              f"{len(wrong)} of {len(self.irq_reads)} reads disagree")
        elif self.irq_reads:
            self.report.note(f"{self.epoch.tag}: o_irq agrees with {len(self.irq_reads)} STATUS and IRQ_STATUS "
                             f"reads, {len(changes)} changes")

    def check_busy_rule(self):
        """A capture read between two CAP_STATUS reads that show the memories free must not error.

        The memories are busy for at least CAP_LEN cycles at a time (a capture
        or a replay pass), so a busy time cannot hide between two free reads
        that lie closer together.
        """
        if not self.busy_reads:
            return
        cycles = [cycle for cycle, _ in self.busy_reads]
        for cycle, name, index, _, error, cap_len, _ in self.capture_reads:
            if not error:
                continue
            after = int(np.searchsorted(cycles, cycle))
            if after == 0 or after == len(cycles):
                continue
            (before_cycle, before_busy), (after_cycle, after_busy) = self.busy_reads[after - 1], \
                self.busy_reads[after]
            limit = cap_len + (align_model.Y_EXTRA if name == "CAP_Y" else 0)
            if not before_busy and not after_busy and after_cycle - before_cycle < cap_len and index < limit:
                self.report.error(f"{self.epoch.tag}: {name} at CAP_ADDR {index} (cycle {cycle}) answered "
                                  f"PSLVERR between CAP_STATUS reads at cycles {before_cycle} and "
                                  f"{after_cycle} that both show BUSY clear")

    def windows(self):
        """Successful capture reads grouped between signs of a busy memory.

        Reads before the first sign of one are left out, because the
        memories hold no capture after reset until one has run.
        """
        events = [(entry[0], 0, entry) for entry in self.capture_reads]
        events += [(cycle, 1, busy) for cycle, busy in self.busy_reads]
        events.sort(key=lambda item: (item[0], item[1]))
        window = []
        seen_busy = False
        for cycle, kind, entry in events:
            if kind == 1:
                seen_busy |= entry
                if entry and window:
                    yield window
                    window = []
                continue
            _, name, index, _, error, cap_len, _ = entry
            seen_busy |= error and index < cap_len + (align_model.Y_EXTRA if name == "CAP_Y" else 0)
            if error or (window and cycle - window[-1][0] >= cap_len):
                if window:
                    yield window
                window = []
            if not error and seen_busy:
                window.append(entry)
        if window:
            yield window

    def check_capture_words(self):
        """Words read between captures are one capture of the recorded streams (interface, section 9.5)."""
        epoch = self.epoch
        words = epoch.words
        obs = epoch.checker.obs
        last_start = None
        for window in self.windows():
            first_cycle, last_cycle = window[0][0], window[-1][0]
            label = f"{epoch.tag}: capture reads at cycles {first_cycle} to {last_cycle}"
            u_reads = [(index, data) for _, name, index, data, _, _, _ in window if name == "CAP_U"]
            if not u_reads or not len(words):
                continue
            index0, word0 = u_reads[0]
            starts = np.nonzero(words == word0)[0] - index0
            starts = starts[(starts >= 0) & (epoch.dac_cycles[np.maximum(starts, 0)] < first_cycle)]
            for index, word in u_reads[1:]:
                inside = starts + index < len(words)
                starts = starts[inside]
                starts = starts[words[starts + index] == word]
            if epoch.expected_lim is not None:
                lim_i, lim_q = epoch.expected_lim
                for _, name, index, data, _, _, _ in window:
                    if name != "CAP_X":
                        continue
                    starts = starts[starts + index < len(lim_i)]
                    part_i = lim_i[starts + index].astype(np.int64) & 0xFFFF
                    part_q = lim_q[starts + index].astype(np.int64) & 0xFFFF
                    expected = part_i | (part_q << 16)
                    starts = starts[expected == data]
            if obs is not None:
                obs_cycles, _, obs_words = obs
                kept = []
                for start in starts.tolist():
                    c0 = int(epoch.dac_cycles[start]) - TAP_LATENCY
                    good = True
                    for _, name, index, data, _, _, coarse in window:
                        if name != "CAP_Y":
                            continue
                        cycle = c0 + coarse + index - align_model.Y_LEAD
                        row = int(np.searchsorted(obs_cycles, cycle))
                        if row >= len(obs_cycles) or obs_cycles[row] != cycle or obs_words[row] != data:
                            good = False
                            break
                    if good:
                        kept.append(start)
                starts = np.array(kept, dtype=np.int64)
            if not len(starts):
                self.report.error(f"{label}: no run of DAC samples, DPD inputs and observed words holds "
                                  f"the {len(window)} words read")
                continue
            if len(starts) == 1:
                start = int(starts[0])
                if last_start is not None and start < last_start:
                    self.report.error(f"{label}: words of the capture at DAC sample {start}, read after "
                                      f"words of the later capture at {last_start}")
                last_start = start
                self.report.note(f"{label}: {len(window)} words of the capture at DAC sample {start}")


# =============================================================================
# One reset epoch
# =============================================================================

class Epoch(AdaptChecks):

    def __init__(self, checker, number, last, dac, events, symbols, operations):
        self.checker = checker
        self.report = checker.report
        self.constants = checker.constants
        self.number = number
        self.last = last
        self.dac = dac
        self.events = events
        self.symbols = symbols
        self.operations = operations
        self.tag = f"epoch {number}"
        self.words = dac.words
        self.marker_flags = dac.marker
        self.dac_cycles = dac.cycles
        self.unique_cycles = None
        self.marker_pos = np.nonzero(self.marker_flags)[0]
        self.sent = []
        self.underflows = 0
        self.size_changes = 0
        self.plan = None
        self.tr_results = {}
        self.expected_dac = None
        self.stream = None
        self.kernels = checker.expected.get("kernels", [])
        self.kernel_exact = bool(self.kernels)
        self.deadline_hit = False
        self.symbol_start = {}
        self.bank_dumps = []
        self.capture_dumps = []
        self.sample_bank = None
        self.expected_lim = None
        self.sequencer = False

    def check(self):
        self.match_apb()
        self.sequencer = self.sequencer_started()
        self.load_dumps()
        self.check_markers()
        self.check_schedule()
        self.check_stream()
        self.check_band()
        self.check_tone_reservation()
        self.check_apb()
        self.check_bank_dumps()
        self.check_captures()
        self.check_switch_events()
        self.check_phase_reads()
        self.check_stop_exit()
        self.check_banks_unchanged()

    # APB transfers against the operations
    def match_apb(self):
        self.transfers = []
        for operation, transfer in zip(self.operations, self.events["apb"]):
            if operation["write"] != transfer["write"] or operation["addr"] != transfer["addr"]:
                self.report.error(f"{self.tag}: APB transfer at cycle {transfer['cycle']} is "
                                  f"{'W' if transfer['write'] else 'R'} {transfer['addr']:03x}, "
                                  f"expected {'W' if operation['write'] else 'R'} {operation['addr']:03x}")
            self.transfers.append((operation, transfer))

    # Markers
    def check_markers(self):
        event_markers = self.events["marker"]
        positions = self.marker_pos.tolist()
        if len(event_markers) != len(positions):
            self.report.error(f"{self.tag}: {len(event_markers)} marker events, {len(positions)} markers in dac.txt")
        elif any(stamp != position for (_, stamp), position in zip(event_markers, positions)):
            self.report.error(f"{self.tag}: marker timestamps differ from their dac.txt positions")
        self.marker_cycles = [cycle for cycle, _ in event_markers]

        valid = [symbol for symbol in self.symbols if symbol["valid"]]
        count = len(positions)
        if count > len(valid):
            self.report.error(f"{self.tag}: {count} markers for {len(valid)} symbols")
            count = len(valid)
        elif self.last and count < len(valid):
            self.report.error(f"{self.tag}: {count} markers for {len(valid)} symbols, "
                              f"symbol {valid[count]['index']} never started")
        self.sent = valid[:count]
        self.report.note(f"{self.tag}: {len(positions)} markers, {len(valid)} valid symbols")

    # Drain schedule
    def check_schedule(self):
        positions = self.marker_pos.tolist()[:len(self.sent)]
        closers = [symbol for symbol in self.symbols if symbol["closing_line"] is not None]
        inlast = self.events["inlast"]
        if len(inlast) != len(closers):
            self.report.error(f"{self.tag}: {len(inlast)} inlast events, {len(closers)} closing beats")

        # Fill-done time F, the time base D_F clock cycles after the closing
        # beat. The time base runs ahead of the DAC transfers by the samples
        # in the output buffer and stands still while it is full.
        d_f, l_tx = self.constants["D_F"], self.constants["L_TX"]
        run_cycle = self.events["run"]
        if inlast and (run_cycle is None or (len(self.dac_cycles) and self.dac_cycles[0] < 0)):
            self.report.error(f"{self.tag}: no reset end or DAC transfer cycles recorded, "
                              f"so the closing beats cannot be placed on the time base")
            stamps = {}
        else:
            lead = d_f if d_f is not None else 0
            values = time_base(run_cycle, self.dac_cycles, [event[0] + lead for event in inlast]) \
                if inlast else []
            stamps = {symbol["index"]: int(value) for symbol, value in zip(closers, values)}

        self.restart = []
        offsets = []
        for k, symbol in enumerate(self.sent):
            period = symbol["n_points"] + symbol["g_points"]
            if k > 0:
                previous = self.sent[k - 1]
                previous_period = previous["n_points"] + previous["g_points"]
                delta = positions[k] - positions[k - 1]
                if delta % 8:
                    self.report.error(f"{self.tag}: marker of symbol {symbol['index']} is {delta} samples "
                                      f"after the previous one, not a whole number of slots")
                zero_slots = delta // 8 - previous_period
                if zero_slots < 0:
                    self.report.error(f"{self.tag}: symbol {symbol['index']} starts {-zero_slots} slots "
                                      f"before symbol {previous['index']} ends")
                if zero_slots > 0:
                    self.underflows += 1
                if symbol["n_points"] != previous["n_points"]:
                    self.size_changes += 1
                restart = zero_slots > 0
            else:
                restart = True
            self.restart.append(restart)

            stamp = stamps.get(symbol["index"])
            if stamp is None:
                continue
            if stamp >= positions[k]:
                self.report.error(f"{self.tag}: symbol {symbol['index']} left the DAC before its closing beat")
            if restart:
                reserve = symbol["reserve"] * period // 2
                offset = positions[k] - (stamp + reserve)
                offsets.append((symbol, offset, reserve))

        # A zero fill delays fill-done by up to its bound past D_F, and an
        # early tlast in the last word needs none
        zero_filled = {symbol["index"] for symbol in self.sent
                       if symbol["early_last"] and symbol["n_beats"] <= symbol["n_points"] - SAMPLES_PER_WORD}

        # Restart placement against the fill-done time and the TR reserve
        for symbol, offset, reserve in offsets:
            if offset < 0:
                self.report.error(f"{self.tag}: symbol {symbol['index']} started {-offset} cycles "
                                  f"before its fill-done time plus TR reserve")
            elif d_f is not None and l_tx is not None:
                low = l_tx
                high = low + 8 + (8 if reserve < 256 else 0)
                if symbol["index"] in zero_filled:
                    high += ZERO_FILL_CYCLES
                if not low <= offset < high:
                    self.report.error(f"{self.tag}: symbol {symbol['index']} restarted {offset} enabled cycles "
                                      f"after fill-done plus reserve, expected {low} to {high - 1}")
        if offsets:
            values = [offset for _, offset, _ in offsets]
            self.report.note(f"{self.tag}: restart offset from fill-done (L_TX + slot rounding) "
                             f"observed {min(values)} to {max(values)}")
            if d_f is None or l_tx is None:
                if max(values) - min(values) >= 16:
                    self.report.error(f"{self.tag}: restart offsets spread from {min(values)} to {max(values)}")
            estimate = min(values) - 7 if d_f is None or l_tx is None else l_tx

            # An underflow needs a symbol that was not ready
            for k, symbol in enumerate(self.sent):
                stamp = stamps.get(symbol["index"])
                if k == 0 or not self.restart[k] or stamp is None:
                    continue
                previous = self.sent[k - 1]
                scheduled = positions[k - 1] + 8 * (previous["n_points"] + previous["g_points"])
                if stamp + estimate + 16 <= scheduled:
                    self.report.error(f"{self.tag}: underflow before symbol {symbol['index']} although it "
                                      f"left FILL at timestamp {stamp}, slot due at {scheduled}")

        positions_text = ", ".join(str(position) for position in positions[:8])
        self.report.note(f"{self.tag}: markers at {positions_text}{' ...' if len(positions) > 8 else ''}, "
                         f"{self.underflows} underflows")

    # Sample stream
    def slot_stream(self):
        positions = self.marker_pos.tolist()[:len(self.sent)]
        length = len(self.dac)
        if not positions:
            return None
        first = positions[0]
        lead = max(0, -((model.INTERP_IMAGE_OFFSET - first) // 8))
        self.offset = 8 * lead + model.INTERP_IMAGE_OFFSET - first
        slots = (length + self.offset) // 8 + 4
        slot_i = np.zeros(slots, dtype=np.int64)
        slot_q = np.zeros(slots, dtype=np.int64)
        slot_marker = np.zeros(slots, dtype=bool)
        self.slot_owner = np.full(slots, -1, dtype=np.int64)
        for symbol, position in zip(self.sent, positions):
            start = lead + (position - first) // 8
            body_i, body_q = self.symbol_samples(symbol)
            n, g = symbol["n_points"], symbol["g_points"]
            samples_i = np.concatenate([body_i[n - g:], body_i])
            samples_q = np.concatenate([body_q[n - g:], body_q])
            stop = min(slots, start + n + g)
            slot_i[start:stop] = samples_i[:stop - start]
            slot_q[start:stop] = samples_q[:stop - start]
            slot_marker[start] = True
            self.slot_owner[start:stop] = symbol["index"]
            self.symbol_start[symbol["index"]] = start
        return slot_i, slot_q, slot_marker

    def symbol_samples(self, symbol):
        n = symbol["n_points"]
        first = symbol["first_line"]
        taken = min(n, symbol["n_beats"])
        if first + taken > len(self.checker.beats):
            raise IndexError(f"beats.txt ends inside symbol {symbol['index']}")
        words = self.checker.beats[first:first + taken]
        body_i = np.zeros(n, dtype=np.int64)
        body_q = np.zeros(n, dtype=np.int64)
        body_i[:taken], body_q[:taken] = model.unpack_words(words)
        if symbol.get("tr_run"):
            return self.reduce(symbol, body_i, body_q)
        return body_i, body_q

    # Tone reservation of one symbol
    def reduce(self, symbol, body_i, body_q):
        kernel = self.kernel_of(symbol)
        if kernel is None:
            self.report.error(f"{self.tag}: symbol {symbol['index']} runs TR with slot {symbol['slot']} "
                              f"holding no complete kernel of its size, so it cannot be modelled")
            return body_i, body_q
        n = symbol["n_points"]
        kernel_i, kernel_q = model.tr_kernel(n, kernel["reserved"])
        passes = symbol["tr_passes"]
        deadline = self.deadline_passes(symbol)
        if deadline is not None:
            passes = deadline
        y_i, y_q, stats = model.tone_reservation(body_i, body_q, kernel_i, kernel_q, passes,
                                                 symbol["tr_clip"], symbol["tr_step_gain"])
        if deadline is not None and stats["exit"] == model.TR_EXIT_COUNT:
            stats["exit"] = model.TR_EXIT_DEADLINE
        self.tr_results[symbol["index"]] = {
            "symbol": symbol, "kernel": kernel, "input": (body_i, body_q),
            "output": (y_i, y_q), "stats": stats, "passes": passes,
        }
        return y_i, y_q

    def kernel_of(self, symbol):
        kernel_id = symbol.get("kernel_id")
        if kernel_id is None or kernel_id >= len(self.kernels):
            return None
        return self.kernels[kernel_id]

    def tr_stat(self, name):
        """Observed end read of a TR statistics register, or None."""
        if not self.last:
            return None
        address = model.REGISTERS[name][0]
        end_line = self.checker.expected["lines"]
        for operation, transfer in self.transfers:
            if (not operation["write"] and operation["addr"] == address
                    and operation["at_beat"] == end_line and not transfer["pslverr"]):
                return transfer["data"]
        return None

    def last_reduced(self):
        reduced = [symbol for symbol in self.sent if symbol.get("tr_run")]
        return reduced[-1] if reduced else None

    def deadline_possible(self, symbol):
        n, g = symbol["n_points"], symbol["g_points"]
        need = symbol["tr_passes"] * (n // 16 + TR_PASS_OVERHEAD) + TR_START_MARGIN
        return need > symbol["reserve"] * (n + g) // 2

    def deadline_passes(self, symbol):
        """Pass count of a symbol stopped at its deadline, else None."""
        if not self.deadline_possible(symbol):
            return None
        last = self.last_reduced()
        stat = self.tr_stat("TR_STAT0")
        if last is None or last["index"] != symbol["index"] or stat is None:
            self.report.error(f"{self.tag}: symbol {symbol['index']} may reach its TR deadline and is "
                              f"not the last reduced symbol, so the case needs a larger RESERVE")
            return None
        if (stat >> 8) & 3 != model.TR_EXIT_DEADLINE:
            return None
        self.deadline_hit = True
        self.report.note(f"{self.tag}: symbol {symbol['index']} stopped at its deadline after "
                         f"{stat & 0x3F} passes (TR_STAT0)")
        return stat & 0x3F

    def check_stream(self):
        observed_i, observed_q = model.unpack_words(self.words)
        stream = self.slot_stream()
        if stream is None:
            nonzero = np.nonzero(self.words)[0]
            if len(nonzero):
                self.report.error(f"{self.tag}: DAC sample {nonzero[0]} is {self.words[nonzero[0]]:08x} "
                                  f"with no symbol sent (expected 00000000)")
            self.plan = self.control_plan([])
            return

        if not self.kernel_exact and self.kernels_loaded():
            self.report.error(f"{self.tag}: a slot is set valid outside a kernel load, so TR cannot be modelled")

        self.stream = stream
        interp_i, interp_q, interp_marker = interpolate(*stream)
        span = len(self.dac)
        compare = span if self.last else max(0, span - TAIL_UNKNOWN)
        window = slice(self.offset, self.offset + span)
        expected_marker = interp_marker[window]
        if not np.array_equal(expected_marker[:compare], self.marker_flags[:compare]):
            self.report.error(f"{self.tag}: marker positions differ from the model")

        # The model runs from DPD_REACH samples ahead of the window, which
        # covers the DPD history of its first sample.
        base = max(0, self.offset - DPD_REACH)
        head = self.offset - base
        best = None
        marker_at = np.nonzero(interp_marker)[0]
        for plan in self.hypotheses():
            controls = SampleControls(self.control_tables(plan, marker_at), interp_marker, marker_at)
            lim_i, lim_q = limit(interp_i, interp_q, controls, base, window.stop)
            selection = controls.values("bank", base, window.stop).astype(np.int32)
            bypass = controls.values("dpd_bypass", base, window.stop)
            active = controls.values("active", base, window.stop).astype(np.int8)
            if self.sequencer:
                u_i, u_q, active = self.sequencer_dpd(plan, selection, bypass, active, lim_i, lim_q, marker_at,
                                                      base, window, compare, observed_i, observed_q)
            else:
                u_i, u_q = predistort(lim_i, lim_q, selection, bypass, plan["banks"])
            del selection, bypass
            wrong, first_wrong = mismatches(u_i[head:], u_q[head:], observed_i, observed_q, compare)
            if best is None or wrong < best[1]:
                best = (plan, wrong, first_wrong, u_i[head:], u_q[head:], active[head:], lim_i[head:],
                        lim_q[head:])
            del u_i, u_q, active, lim_i, lim_q
            if not wrong:
                break

        plan, wrong, first_wrong, expected_i, expected_q, self.sample_bank, lim_i, lim_q = best
        self.expected_lim = (lim_i, lim_q)
        self.plan = plan
        self.expected_dac = (expected_i, expected_q, observed_i, observed_q, compare)
        if plan["ambiguous"]:
            self.report.note(f"{self.tag}: {plan['ambiguous']} register changes near a marker, "
                             f"resolved as {plan['choice']}")
        if compare < span:
            self.report.note(f"{self.tag}: last {span - compare} samples before the reset not compared")
        self.report.note(f"{self.tag}: {compare} DAC samples compared, {wrong} differ")
        for j in first_wrong:
            slot = (j + self.offset - model.INTERP_IMAGE_OFFSET) // 8
            owner = self.slot_owner[slot] if 0 <= slot < len(self.slot_owner) else -1
            where = f"symbol {owner}" if owner >= 0 else "zero slot"
            stimulus = (int(stream[0][slot]), int(stream[1][slot])) if 0 <= slot < len(stream[0]) else (0, 0)
            self.report.error(f"{self.tag}: DAC sample {j} ({where}, slot sample {stimulus}): expected "
                              f"({int(expected_i[j])}, {int(expected_q[j])}), observed "
                              f"({int(observed_i[j])}, {int(observed_q[j])})")

    # Passband gain and images at the tones of a periodic stream
    def check_band(self):
        if not self.checker.expected.get("band_figures"):
            return
        positions = self.marker_pos.tolist()[:len(self.sent)]
        if len(positions) < 3 or self.stream is None:
            self.report.error(f"{self.tag}: band figures need three symbols sent, {len(positions)} seen")
            return

        # Every symbol from the first to the last follows the one before it
        # with no zero slot, so the window and the reach around it are
        # periodic.
        for k in range(1, len(positions)):
            previous = self.sent[k - 1]
            if positions[k] - positions[k - 1] != 8 * (previous["n_points"] + previous["g_points"]):
                self.report.error(f"{self.tag}: band figures need back-to-back symbols, symbol "
                                  f"{self.sent[k]['index']} does not follow at once")
                return

        # Slots of the second to the last but one symbol and their DAC samples
        first_slot = self.symbol_start[self.sent[1]["index"]]
        slots = self.symbol_start[self.sent[-1]["index"]] - first_slot
        samples = 8 * slots
        if positions[1] + samples > len(self.words):
            self.report.error(f"{self.tag}: band window ends after the last DAC sample")
            return
        slot_i, slot_q = self.stream[0], self.stream[1]
        x = model.to_real(slot_i[first_slot:first_slot + slots]) + \
            1j * model.to_real(slot_q[first_slot:first_slot + slots])
        dac_i, dac_q = model.unpack_words(self.words[positions[1]:positions[1] + samples])
        y = model.to_real(dac_i) + 1j * model.to_real(dac_q)
        spectrum_x = np.fft.fft(x) / slots
        spectrum_y = np.fft.fft(y) / samples

        # Tones of the input and their gain and images at the DAC rate
        power = np.abs(spectrum_x) ** 2
        tones = np.nonzero(power > TONE_FLOOR * power.max())[0]
        if len(tones) < 2:
            self.report.error(f"{self.tag}: band figures need two tones or more, {len(tones)} found")
            return
        signed = np.where(tones < slots // 2, tones, tones - slots)
        output = np.abs(spectrum_y[signed % samples])
        gain_db = 20.0 * np.log10(output / np.abs(spectrum_x[tones]))
        images = np.max([np.abs(spectrum_y[(signed + image * slots) % samples]) for image in range(1, 8)], axis=0)
        image_db = 20.0 * np.log10(output / images)

        # Gain against the tone nearest zero frequency
        gain_db -= gain_db[np.argmin(np.abs(signed))]
        frequency = signed / slots

        ripple = float(gain_db.max() - gain_db.min())
        worst = int(np.argmin(image_db))
        self.report.metrics.append(f"band_ripple_db {ripple:.5f}")
        self.report.metrics.append(f"band_image_db {image_db[worst]:.2f}")
        for tone in np.argsort(frequency):
            self.report.note(f"{self.tag}: tone at {frequency[tone]:+.4f} of the input rate, gain "
                             f"{gain_db[tone]:+.4f} dB, images {image_db[tone]:.2f} dB below")
        if ripple > BAND_RIPPLE_DB:
            low = int(np.argmin(gain_db))
            self.report.error(f"{self.tag}: passband ripple {ripple:.4f} dB over {len(tones)} tones, limit "
                              f"{BAND_RIPPLE_DB} dB (gain {gain_db[low]:+.4f} dB at {frequency[low]:+.4f} "
                              f"of the input rate)")
        if image_db[worst] < BAND_IMAGE_DB:
            self.report.error(f"{self.tag}: image attenuation {image_db[worst]:.2f} dB at the tone at "
                              f"{frequency[worst]:+.4f} of the input rate, limit {BAND_IMAGE_DB} dB")

    # TR output against its input and the floating-point model
    def check_tone_reservation(self):
        if not self.tr_results:
            return
        fixed_outputs = []
        float_outputs = []
        inputs = []
        error_db = []
        for index, result in sorted(self.tr_results.items()):
            symbol = result["symbol"]
            stats = result["stats"]
            n = symbol["n_points"]
            x_i, x_q = result["input"]
            y_i, y_q = self.observed_body(symbol, result)
            x = model.to_real(x_i) + 1j * model.to_real(x_q)
            y = model.to_real(y_i) + 1j * model.to_real(y_q)

            # Spectrum of the change, unitary DFT
            reserved = np.asarray(result["kernel"]["reserved"], dtype=np.int64)
            occupied = symbol.get("occupied")
            carriers = model.ofdm_carriers(n, occupied) if occupied else np.arange(n)
            data = np.setdiff1d(carriers, reserved)
            change = np.fft.fft(y - x) / np.sqrt(n)
            spectrum = np.fft.fft(x) / np.sqrt(n)
            data_error = float(np.sum(np.abs(change[data]) ** 2))
            data_power = float(np.sum(np.abs(spectrum[data]) ** 2))
            worst = float(np.max(np.abs(change[data]))) if len(data) else 0.0
            bound = np.sqrt(n) * model.tr_error_bound(stats["steps"])

            # Change made with the exact kernel, which lies on the reserved tones only
            ideal = np.zeros(n, dtype=np.complex128)
            for peak, (step_i, step_q) in zip(stats["peaks"], stats["steps"]):
                step = (int(step_i) + 1j * int(step_q)) / float(1 << model.SAMPLE_FRAC)
                ideal[reserved] -= step * np.exp(-2j * np.pi * reserved * peak / n)
            ideal *= np.sqrt(n) / len(reserved)
            reserved_miss = float(np.max(np.abs(change[reserved] - ideal[reserved])))
            label = f"{self.tag}: TR symbol {index}"
            if stats["passes"] == 0:
                if not (np.array_equal(y_i, x_i) and np.array_equal(y_q, x_q)):
                    self.report.error(f"{label} ran no pass and its output differs from its input")
            elif stats["saturated"]:
                self.report.note(f"{label}: {stats['saturated']} saturated updates, carrier bound not applied")
            elif worst > bound * (1.0 + 1e-9):
                carrier = int(data[np.argmax(np.abs(change[data]))])
                self.report.error(f"{label}: data carrier {carrier} changed by {worst:.3e}, "
                                  f"bound sqrt(N) delta is {bound:.3e}")
            if stats["passes"] and not stats["saturated"] and reserved_miss > bound * (1.0 + 1e-9):
                self.report.error(f"{label}: reserved tones differ from the exact-kernel change by "
                                  f"{reserved_miss:.3e}, bound sqrt(N) delta is {bound:.3e}")
            level = 10.0 * np.log10(data_error / data_power) if data_error > 0 and data_power > 0 else float("-inf")
            error_db.append(level)
            self.report.note(f"{label}: {stats['passes']} passes, exit {stats['exit']}, peak "
                             f"{stats['peak_before']} to {stats['peak_after']}, data error {level:.1f} dB, "
                             f"worst data carrier {worst:.2e} and reserved tone {reserved_miss:.2e} "
                             f"against bound {bound:.2e}")

            # Floating-point reference with the same clip, gain and passes
            exact_i, exact_q = model.tr_kernel(n, reserved, fixed=False)
            f_i, f_q, _ = model.tone_reservation(
                x.real, x.imag, exact_i, exact_q, result["passes"],
                symbol["tr_clip"] / float(1 << model.SAMPLE_FRAC),
                symbol["tr_step_gain"] / float(1 << model.SAMPLE_FRAC), fixed=False)
            inputs.append(x)
            fixed_outputs.append(y)
            float_outputs.append(f_i + 1j * f_q)

        worst_db = max(error_db)
        papr_in = model.papr_at_ccdf(inputs, PAPR_CCDF)
        papr_fixed = model.papr_at_ccdf(fixed_outputs, PAPR_CCDF)
        papr_float = model.papr_at_ccdf(float_outputs, PAPR_CCDF)
        delta = papr_fixed - papr_float
        self.report.note(f"{self.tag}: PAPR at CCDF {PAPR_CCDF:g} over {len(inputs)} symbols: input "
                         f"{papr_in:.3f} dB, TR output {papr_fixed:.3f} dB, floating-point TR {papr_float:.3f} dB")
        self.report.metrics.append(f"tr_data_error_db {worst_db:.2f}")
        self.report.metrics.append(f"tr_papr_delta_db {delta:+.4f}")
        if self.checker.expected.get("tr_targets"):
            if worst_db > TARGET_DATA_ERROR_DB:
                self.report.error(f"{self.tag}: TR data-carrier error {worst_db:.2f} dB, target "
                                  f"{TARGET_DATA_ERROR_DB:.0f} dB")
            if abs(delta) > TARGET_PAPR_DELTA_DB:
                self.report.error(f"{self.tag}: TR PAPR {papr_fixed:.3f} dB is {delta:+.3f} dB from the "
                                  f"floating-point model, target {TARGET_PAPR_DELTA_DB} dB")

    def observed_body(self, symbol, result):
        """TR output of a symbol as seen at the DAC, or the model's where unseen.

        With the limiter and the DPD transparent, the direct image of every
        slot reaches the DAC unchanged, so the body samples can be read back.
        """
        y_i, y_q = result["output"]
        start = self.symbol_start.get(symbol["index"])
        if self.expected_dac is None or start is None:
            return y_i, y_q
        expected_i, expected_q, observed_i, observed_q, compare = self.expected_dac
        slots = start + symbol["g_points"] + np.arange(symbol["n_points"])
        position = 8 * slots + model.INTERP_IMAGE_OFFSET - self.offset
        if position.min() < 0 or position.max() >= compare:
            self.report.note(f"{self.tag}: TR symbol {symbol['index']} not wholly at the DAC, model output used")
            return y_i, y_q
        if not (np.array_equal(expected_i[position], y_i) and np.array_equal(expected_q[position], y_q)):
            self.report.note(f"{self.tag}: TR symbol {symbol['index']} is altered after guard insertion, "
                             f"model output used")
            return y_i, y_q
        return observed_i[position], observed_q[position]

    def kernels_loaded(self):
        for operation, transfer in self.transfers:
            name = model.register_name(operation["addr"]) or ""
            if operation["write"] and name.startswith("SLOT[") and operation["data"] >> 31 and not transfer["pslverr"]:
                return True
        return False

    # Register changes that take effect at markers
    def control_items(self):
        """Writes that act at a marker, each with its candidate markers."""
        items = []
        cycles = self.marker_cycles[:len(self.sent)]
        timeout = model.REGISTERS["SWITCH_TIMEOUT"][2]
        for operation, transfer in self.transfers:
            if not operation["write"] or transfer["pslverr"]:
                continue
            addr, data, cycle = operation["addr"], operation["data"], transfer["cycle"]
            if addr == SWITCH_TIMEOUT:
                timeout = data
                continue
            first = next((k for k, mark in enumerate(cycles) if mark > cycle), len(cycles))
            near = first < len(cycles) and cycles[first] - cycle <= self.checker.ambiguity
            candidates = [first, first + 1] if near else [first]
            if addr == CTRL:
                items.append({"cycle": cycle, "unit": "lim", "key": "lim_bypass",
                              "value": bool(data >> 4 & 1), "candidates": candidates})
                items.append({"cycle": cycle, "unit": "dpd", "key": "mode",
                              "value": data & 3, "candidates": candidates})
            elif addr == LIM_CLIP:
                items.append({"cycle": cycle, "unit": "lim", "key": "clip",
                              "value": data & 0xFFFF, "candidates": candidates})
            elif addr == DPD_SWITCH and data & 1:
                options = []
                for k in candidates:
                    wait = (cycles[k] - cycle) if k < len(cycles) else None
                    if wait is None or wait > timeout + self.checker.ambiguity:
                        options.append(None)
                    elif wait >= timeout - self.checker.ambiguity:
                        options.extend([k, None])
                    else:
                        options.append(k)
                items.append({"cycle": cycle, "unit": "dpd", "key": "switch", "value": 1,
                              "candidates": list(dict.fromkeys(options))})
        return items

    def hypotheses(self):
        items = self.control_items()
        choices = [item["candidates"] for item in items]
        ambiguous = sum(1 for options in choices if len(options) > 1)
        combos = itertools.product(*choices)
        count = 0
        for combo in combos:
            if not self._monotonic(items, combo):
                continue
            count += 1
            if count > MAX_HYPOTHESES:
                return
            plan = self.control_plan(list(zip(items, combo)))
            plan["ambiguous"] = ambiguous
            plan["choice"] = [k for k, options in zip(combo, choices) if len(options) > 1]
            yield plan

    @staticmethod
    def _monotonic(items, combo):
        latest = {}
        for item, k in zip(items, combo):
            if k is None:
                continue
            if k < latest.get(item["unit"], -1):
                return False
            latest[item["unit"]] = k
        return True

    def control_plan(self, assigned):
        """Per-marker controls and bank versions for one assignment."""
        count = len(self.sent)
        clip = model.REGISTERS["LIM_CLIP"][2]
        lim_bypass = False
        mode = 0
        active = 0
        banks = [model.DpdBank.identity(), model.DpdBank.identity()]
        contents = [model.DpdBank.identity(), model.DpdBank.identity()]
        version = [0, 1]
        per_marker = {"clip": [], "lim_bypass": [], "bank": [], "dpd_bypass": [], "active": []}
        switches = []
        timeouts = 0

        # Bank writes in time order, snapshots at each switch request
        bank_writes = []
        for operation, transfer in self.transfers:
            name = model.register_name(operation["addr"]) or ""
            if operation["write"] and name.startswith("BANK") and not transfer["pslverr"]:
                bank_writes.append((transfer["cycle"], int(name[4]), int(name[6:-1]), operation["data"]))
        snapshots = []
        for item, k in assigned:
            if item["key"] == "switch":
                snapshot = [bank.copy() for bank in contents]
                for cycle, bank, index, data in bank_writes:
                    if cycle < item["cycle"]:
                        snapshot[bank].write_word(index, data)
                snapshots.append((item, k, snapshot))
                if k is None:
                    timeouts += 1

        by_marker = {}
        for item, k in assigned:
            if k is not None and k < count:
                by_marker.setdefault(k, []).append(item)
        for k in range(count):
            for item in sorted(by_marker.get(k, []), key=lambda entry: entry["cycle"]):
                if item["key"] == "clip":
                    clip = item["value"]
                elif item["key"] == "lim_bypass":
                    lim_bypass = item["value"]
                elif item["key"] == "mode":
                    mode = item["value"]
                elif item["key"] == "switch":
                    snapshot = next(snap for entry, _, snap in snapshots if entry is item)
                    active = 1 - active
                    banks.append(snapshot[active])
                    version[active] = len(banks) - 1
                    switches.append(k)
            per_marker["clip"].append(clip)
            per_marker["lim_bypass"].append(lim_bypass)
            per_marker["bank"].append(version[active])
            per_marker["dpd_bypass"].append(mode == 0)
            per_marker["active"].append(active)
        pending = any(k is not None and k >= count for _, k in assigned if _["key"] == "switch")
        return {"per_marker": per_marker, "banks": banks, "switches": len(switches),
                "timeouts": timeouts, "active": active, "mode": mode, "pending": pending,
                "ambiguous": 0, "choice": []}

    def control_tables(self, plan, marker_at):
        """Value of each control after 0, 1, 2 ... markers, as model.per_marker builds it."""
        per_marker = plan["per_marker"]
        reset = {"clip": model.REGISTERS["LIM_CLIP"][2], "lim_bypass": False, "bank": 0, "dpd_bypass": True,
                 "active": 0}
        tables = {}
        for key, initial in reset.items():
            values = per_marker[key] + [per_marker[key][-1] if per_marker[key] else initial] * (
                max(0, len(marker_at) - len(per_marker[key])))
            tables[key] = np.asarray([initial] + list(values[:len(marker_at)]))
        return tables

    # APB results
    def check_apb(self):
        registers = {name: entry[2] for name, entry in model.REGISTERS.items()}
        written = set()
        banks = [model.DpdBank.identity(), model.DpdBank.identity()]
        cleared = 0
        slots = [0] * model.NUM_SLOTS
        touched = set()
        end_line = self.checker.expected["lines"]
        pointers = IndexTracker(self)
        previous = None
        self.op_cycles = sorted(list(self.events["op_begin"].values()) + list(self.events["op_end"].values()))
        reactive = self.events["reactive"]
        status_writes = (reactive["write"] != 0) & (reactive["addr"] == STATUS) & (reactive["pslverr"] == 0)
        for data in reactive["data"][status_writes].tolist():
            cleared |= data
        for operation, transfer in self.transfers:
            addr, cycle = operation["addr"], transfer["cycle"]
            name = model.register_name(addr & ~3)
            observed_err = bool(transfer["pslverr"])
            label = f"{self.tag}: {'W' if operation['write'] else 'R'} {addr:03x} ({name or 'unmapped'}) at cycle {cycle}"

            if operation["write"]:
                expect = operation["expect_err"]
                if operation.get("strb", 0xF) != 0xF:
                    expect = True
                elif expect == "any":
                    expect = None
                elif name == "ADAPT_CTRL" and expect is None and operation["data"] & 1:
                    expect = (registers["CTRL"] & 3) != 2
                elif expect is None:
                    expect = model.static_write_error(addr, operation["data"], registers["CAP_LEN"])
                    if expect is None:
                        expect = self.dynamic_write_error(name, cycle, registers)
                if expect is not None and expect != observed_err:
                    self.report.error(f"{label}: pslverr {int(observed_err)}, expected {int(expect)}")
                pointers.transfer(operation, transfer, name, label)
                previous = (operation, transfer)
                if observed_err:
                    continue
                data = operation["data"]
                touched.add(name)
                if name == "STATUS":
                    cleared |= data
                elif name.startswith("BANK"):
                    banks[int(name[4])].write_word(int(name[6:-1]), data)
                elif name.startswith("SLOT["):
                    slots[int(name[5:-1])] = data & 0x8000003F
                elif name in registers and model.REGISTERS[name][1] == "RW":
                    mask = model.REGISTERS[name][3]
                    registers[name] = data if mask is None else data & mask
                    written.add(name)
                continue

            # Reads
            self.check_capture_waits(operation, transfer, name, previous, label)
            previous = (operation, transfer)
            expect_err = not (name is not None and (addr & 3) == 0)
            if name in ("CAP_X", "CAP_U", "CAP_Y") or operation["expect_err"] == "any":
                expect_err = None
            if expect_err is not None and observed_err != expect_err:
                self.report.error(f"{label}: pslverr {int(observed_err)}, expected {int(expect_err)}")
            tracked = pointers.transfer(operation, transfer, name, label)
            if operation["data"] is not None:
                value, mask = operation["data"], operation.get("read_mask", 0xFFFFFFFF)
            elif tracked is not None:
                value, mask = tracked, 0xFFFFFFFF
            elif operation["at_beat"] == end_line and self.last:
                value, mask = self.end_value(name, registers, cleared, touched, transfer)
            else:
                value, mask = self.static_value(name, registers, written, banks, slots, touched)
            if value is not None and not observed_err and (transfer["data"] ^ value) & mask:
                self.report.error(f"{label}: read {transfer['data']:08x}, expected {value:08x}"
                                  f"{'' if mask == 0xFFFFFFFF else f' under mask {mask:08x}'}")
        pointers.finish()

    def check_capture_waits(self, operation, transfer, name, previous, label):
        """Wait states of a capture read that follows another transfer back to back.

        The testbench starts a transfer in the cycle after the one before it
        completes when both are due at the same beat and no reactive
        operation lies between them, so the wait states are the completing
        cycles apart less two. A refused capture read has none and an
        answered one exactly three (interface, sections 6.1 and 6.2).
        """
        if name not in IndexTracker.CAPTURE_NAMES or previous is None:
            return
        last_operation, last_transfer = previous
        if last_operation["at_beat"] != operation["at_beat"]:
            return
        low = bisect.bisect_left(self.op_cycles, last_transfer["cycle"])
        if low < len(self.op_cycles) and self.op_cycles[low] <= transfer["cycle"]:
            return
        waits = transfer["cycle"] - last_transfer["cycle"] - 2
        expected = 0 if transfer["pslverr"] else CAPTURE_READ_WAITS
        if waits != expected:
            kind = "a refused" if transfer["pslverr"] else "an answered"
            self.report.error(f"{label}: {waits} wait states, expected {expected} for {kind} capture read")

    def static_value(self, name, registers, written, banks, slots, touched):
        if name is None:
            return None, 0
        if name == "ID":
            return model.ID_VALUE, 0xFFFFFFFF
        if name.startswith("BANK"):
            if self.sent and any(key.startswith("DPD_SWITCH") for key in touched):
                return None, 0
            return banks[int(name[4])].read_word(int(name[6:-1])), 0xFFFFFFFF
        if name.startswith("SLOT["):
            if "KDATA" in touched:
                return None, 0
            return slots[int(name[5:-1])], 0x8000003F
        entry = model.REGISTERS.get(name)
        if entry and entry[1] == "RW" and name not in ("KADDR", "KDATA", "CAP_ADDR"):
            if entry[3] is None and name in written:
                return None, 0
            return registers[name], 0xFFFFFFFF
        return None, 0

    def end_value(self, name, registers, cleared, touched, transfer):
        """Expected value of an end-of-run read."""
        sent = self.sent
        valid = [symbol for symbol in self.symbols if symbol["valid"]]
        plan = self.plan
        switches = plan["switches"] if plan else 0
        counters = {
            "CNT_SYM_IN": len(valid),
            "CNT_SYM_OUT": len(sent),
            "CNT_EARLY_LAST": sum(symbol["early_last"] for symbol in valid),
            "CNT_LATE_BEATS": sum(symbol["late_beats"] for symbol in valid),
            "CNT_BAD_CODE": sum(symbol["bad_code"] for symbol in self.symbols),
            "CNT_SWITCH": switches,
        }
        if name in counters:
            return counters[name], 0xFFFFFFFF
        if name == "TIMESTAMP":
            self.end_timestamp = transfer["data"]
            if abs(transfer["data"] - len(self.dac)) > 1024:
                self.report.error(f"{self.tag}: TIMESTAMP read {transfer['data']} at the end, "
                                  f"{len(self.dac)} DAC transfers recorded")
            return None, 0
        trailing = self.trailing_underflow()
        if name == "CNT_UNDERFLOW":
            if trailing is None:
                if transfer["data"] not in (self.underflows, self.underflows + 1):
                    self.report.error(f"{self.tag}: CNT_UNDERFLOW {transfer['data']}, expected "
                                      f"{self.underflows} or {self.underflows + 1}")
                return None, 0
            return self.underflows + int(trailing), 0xFFFFFFFF
        if name in ("TR_STAT0", "TR_STAT1", "KSTATUS") and self.kernel_exact:
            return self.tr_end_value(name)
        if name in ("STATUS", "IRQ_STATUS"):
            bits = {
                "IN_EARLY_LAST": any(symbol["early_last"] for symbol in valid),
                "IN_LATE_LAST": any(symbol["late_last"] for symbol in valid),
                "IN_BAD_CODE": any(symbol["bad_code"] for symbol in self.symbols),
                "UNDERFLOW": self.underflows > 0 or bool(trailing),
                "SIZE_CHANGE": self.size_changes > 0,
                "SWITCH_DONE": switches > 0,
                "SWITCH_TIMEOUT": bool(plan and plan["timeouts"]),
                "KERNEL_INVALID": any(symbol["tr_wanted"] and not symbol.get("kernel_valid") for symbol in valid),
                "TR_DEADLINE": self.deadline_hit,
                "KERNEL_REFUSED": any(operation.get("kernel_refused") for operation in self.operations),
            }
            value = sum(1 << STATUS_BITS[key] for key, flag in bits.items() if flag)
            mask = 0xFFFFFFFF & ~cleared
            if trailing is None:
                mask &= ~(1 << STATUS_BITS["UNDERFLOW"])
            if "KDATA" in touched and not self.kernel_exact:
                mask &= ~(1 << STATUS_BITS["KERNEL_REFUSED"])
            if any(key.startswith("SLOT[") for key in touched) and not self.kernel_exact:
                mask &= ~((1 << STATUS_BITS["KERNEL_INVALID"]) | (1 << STATUS_BITS["TR_DEADLINE"]))
            if "ADAPT_CTRL" in touched:
                mask &= ~ADAPT_STATUS_MASK
            if name == "IRQ_STATUS":
                return value & registers["IRQ_MASK"], mask
            return value, mask
        if name == "DPD_SWITCH" and plan and self.sequencer:
            return (plan["active"] << 8) | (plan["mode"] << 16), 0x00030100
        if name == "DPD_SWITCH" and plan:
            active = plan["active"]
            locked = 3 if plan["pending"] else 1 << active
            value = (int(plan["pending"]) << 4) | (active << 8) | (locked << 12) | (plan["mode"] << 16)
            return value, 0xFFFFFFFF
        if name in registers and model.REGISTERS[name][1] == "RW":
            return registers[name], 0xFFFFFFFF if model.REGISTERS[name][3] is not None else 0
        return None, 0

    def tr_end_value(self, name):
        """TR statistics and kernel queue state read at the end."""
        if name == "KSTATUS":
            return 1, 0xFFFFFFFF
        last = self.last_reduced()
        if last is None or self.sent[-1]["index"] != last["index"]:
            # Whether a symbol that skips TR replaces the statistics is left open
            return None, 0
        result = self.tr_results.get(last["index"])
        if result is None:
            return None, 0
        stats = result["stats"]
        if name == "TR_STAT0":
            return stats["passes"] | (stats["exit"] << 8), 0x0000033F
        return stats["peak_before"] | (stats["peak_after"] << 16), 0xFFFFFFFF

    def trailing_underflow(self):
        """Whether the zero slot after the last symbol was due by the end reads."""
        if not self.sent:
            return False
        stamp = getattr(self, "end_timestamp", None)
        if stamp is None:
            return None
        last = self.sent[-1]
        end = int(self.marker_pos[len(self.sent) - 1]) + 8 * (last["n_points"] + last["g_points"])
        latency = self.constants["L_TX"]
        earliest = end - (latency if latency is not None else LATENCY_BOUND)
        if stamp > end + 8:
            return True
        if stamp < earliest - 8:
            return False
        return None

    def dynamic_write_error(self, name, cycle, registers):
        """PSLVERR of a switch request or bank write where it is certain."""
        if name is None or not (name == "DPD_SWITCH" or name.startswith("BANK")):
            return None
        if (registers["CTRL"] & 3) == 2:
            return True
        cycles = self.marker_cycles
        margin = self.checker.ambiguity
        timeout = registers["SWITCH_TIMEOUT"]
        active = 0
        for operation, transfer in self.transfers:
            if transfer["cycle"] >= cycle:
                break
            if operation["addr"] != DPD_SWITCH or not operation["data"] & 1 or transfer["pslverr"]:
                continue
            request = transfer["cycle"]
            after = [mark for mark in cycles if mark > request]
            if not after:
                if cycle - request < timeout - margin:
                    return True
                if cycle - request <= timeout + margin:
                    return None
                continue
            if after[0] - request > timeout + margin:
                continue
            if after[0] - request >= timeout - margin:
                return None
            if cycle < after[0] - margin:
                return True
            if cycle <= after[0] + 16:
                return None
            active = 1 - active
        if name == "DPD_SWITCH":
            return False
        return int(name[4]) == active


# =============================================================================
# Main
# =============================================================================

def main(argv):
    if len(argv) != 2:
        print("usage: check_top.py RUN_DIR", file=sys.stderr)
        return 2
    run_dir = argv[1]
    name = os.path.basename(os.path.normpath(run_dir))
    try:
        checker = TopChecker(run_dir)
        name = checker.name
        report = checker.run()
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"FAIL {name}: cannot check run ({type(error).__name__}: {error})")
        return 1

    constants = checker.constants
    print(f"timing constants: D_F {constants['D_F']}, L_TX {constants['L_TX']}")
    for line in report.notes:
        print(f"  {line}")
    for line in report.metrics:
        print(line)
    for line in report.errors[:20]:
        print(f"  error: {line}")
    if len(report.errors) > 20:
        print(f"  ... {len(report.errors) - 20} more errors")
    if report.errors:
        print(f"FAIL {name}: {report.errors[0]}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
