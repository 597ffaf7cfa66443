#!/usr/bin/env python3
# =============================================================================
# check_closing.py : closing operations of a closed-loop run
# =============================================================================
"""Check that a closed-loop run ends its operations inside the stream.

Usage: check_closing.py RUN_DIR

The stream ends with the last DAC transfer of the last symbol. Every operation of
the case that acts on the stream or waits for it must end before then: the
status and register waits, the writes, the amplifier changes and recorded
windows, and the scheduled observation gaps and DAC stalls. Dumps and reads
look at held state and may follow the stream, but every one of them must be
logged. A sequence started by ``ADAPT_CTRL.START`` must be seen to end, by a
STATUS read that holds ``ADAPT_DONE`` or by a ``STOP`` write, and where the
run has a sequencer log every capture, event, switch and step change in it
must fall inside the stream.

The margin is the part of the stream left after the last closing operation,
as a share of the span from the first status wait to that operation. The
verification plan (section 2.2) sizes every stream to leave 10% under the
longest switch and boundary waits and three rollbacks. The measured margin
can only be larger than that, so a run below 10% fails.
"""

import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tdv_model as tm  # noqa: E402

STREAM_MARGIN = 0.10

STATUS_NAMES = {
    5: "SWITCH_DONE",
    16: "CAPTURE_DONE",
    17: "CAPTURE_REJECT",
    18: "KNOT_REJECT",
    19: "SOLVER_REJECT",
    20: "ROUND_DONE",
    21: "ROLLBACK",
    22: "ADAPT_DONE",
    23: "CHECK_FAILED",
    24: "ADAPT_TIMEOUT",
}
ADAPT_DONE_BIT = 22
ADAPT_START = 1
ADAPT_STOP = 2

# Operations that only read held state, and the idle wait
READBACKS = ("R", "DUMPCAP", "DUMPBANKS", "IDLE")


# =============================================================================
# Logs
# =============================================================================

class Operation:
    """One line of apb.txt and what the run logged for it."""

    def __init__(self, fields):
        self.index = int(fields[0])
        self.kind = fields[4]
        self.fields = fields[5:]
        self.begin = None
        self.end = None
        self.done = None
        self.value = None
        self.pslverr = None
        self.timed_out = False

    @property
    def addr(self):
        return int(self.fields[0], 16) if self.kind in ("R", "W", "WAITREG", "POLLW") else None

    def describe(self):
        if self.kind in ("R", "W"):
            name = tm.register_name(self.addr) or f"0x{self.addr:03x}"
            text = f"{'write' if self.kind == 'W' else 'read'} {name}"
            return text + (f" {int(self.fields[1], 16):#x}" if self.kind == "W" else "")
        if self.kind == "WAIT":
            mask = int(self.fields[0], 16)
            names = [STATUS_NAMES.get(bit, str(bit)) for bit in range(32) if mask >> bit & 1]
            return f"wait for {' or '.join(names)}"
        if self.kind in ("WAITREG", "POLLW"):
            return f"{self.kind.lower()} {tm.register_name(self.addr) or hex(self.addr)}"
        return f"{self.kind.lower()} {' '.join(self.fields)}".strip()


def read_operations(run_dir):
    operations = []
    for line in (run_dir / "apb.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) >= 5:
            operations.append(Operation(fields))
    return operations


def read_events(run_dir, operations):
    """Place every logged event on its operation. Returns markers, resets and errors."""
    by_index = {operation.index: operation for operation in operations}
    transfers = iter([operation for operation in operations if operation.kind in ("R", "W")])
    markers = []
    resets = 0
    errors = []
    inside = None
    with open(run_dir / "events.txt") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "apb":
                if inside is None:
                    operation = next(transfers, None)
                    if operation is None:
                        errors.append(f"APB transfer at cycle {fields[1]} matches no operation")
                        continue
                    operation.done = operation.end = int(fields[1])
                    operation.value = int(fields[4], 16)
                    operation.pslverr = fields[5] == "1"
                continue
            if kind == "marker":
                markers.append(int(fields[1]))
            elif kind == "reset":
                resets += 1
            elif kind == "op" and len(fields) == 4:
                operation = by_index.get(int(fields[2]))
                if operation is None:
                    errors.append(f"events.txt: operation {fields[2]} is not in apb.txt")
                elif fields[3] == "begin":
                    operation.begin = int(fields[1])
                    inside = operation
                else:
                    operation.end = int(fields[1])
                    if operation.done is None:
                        operation.done = operation.end
                    inside = None
            elif kind in ("status", "regwait", "pollwrite") and len(fields) >= 4:
                operation = by_index.get(int(fields[2]))
                if operation is None:
                    continue
                if fields[3] in ("timeout", "left"):
                    operation.timed_out = True
                else:
                    operation.done = int(fields[1])
                    if kind != "pollwrite":
                        operation.value = int(fields[3], 16)
            elif kind == "amp" and inside is not None:
                if fields[2] == "record":
                    inside.done = int(fields[1]) + int(float(fields[3]))
                else:
                    inside.done = int(fields[1])
            elif kind in ("obs_gap", "dac_stall") and inside is not None:
                inside.done = int(fields[1]) + int(fields[2])
    return markers, resets, errors


def dac_cycle_after(path, first_cycle, count):
    """Cycle of the count-th DAC transfer from the one at first_cycle, or of the last logged.

    dac.txt is ordered by cycle, so the first transfer is found by bisection
    on byte offsets rather than by reading the whole file.
    """
    with open(path, "rb") as handle:
        handle.seek(0, 2)
        size = handle.tell()

        def cycle_at(offset):
            handle.seek(offset)
            if offset:
                handle.readline()
            while True:
                line = handle.readline()
                if not line:
                    return None
                fields = line.split()
                if len(fields) == 3:
                    return int(fields[2])

        low, high = 0, size
        while high - low > 4096:
            middle = (low + high) // 2
            found = cycle_at(middle)
            if found is None or found >= first_cycle:
                high = middle
            else:
                low = middle
        handle.seek(low)
        if low:
            handle.readline()
        seen = 0
        last = None
        for line in handle:
            fields = line.split()
            if len(fields) != 3:
                continue
            cycle = int(fields[2])
            if cycle < first_cycle:
                continue
            last = cycle
            seen += 1
            if seen == count:
                break
    return last, seen


# =============================================================================
# Check
# =============================================================================

def stream_end(run_dir, markers):
    """Last cycle of the stream, whether the simulation stopped first, and an error or None.

    With the DAC ready held high the last symbol drains one sample a cycle,
    so where the simulation stops inside it, its end is placed that many
    cycles after its last logged transfer.
    """
    expected = json.loads((run_dir / "expected.json").read_text())
    symbols = [symbol for symbol in expected["symbols"] if symbol["valid"]]
    if not symbols:
        return None, False, "no valid symbol in the case"
    if len(markers) != len(symbols):
        return None, False, f"{len(markers)} DAC markers for {len(symbols)} symbols"
    last = symbols[-1]
    samples = 8 * (last["n_points"] + last["g_points"])
    end, seen = dac_cycle_after(run_dir / "dac.txt", markers[-1], samples)
    if end is None:
        return None, False, "the last marker is not in dac.txt"
    if seen == samples:
        return end, False, None
    if int(expected["config"].get("dac_ready_pct", 100)) != 100:
        return None, True, "the simulation stopped inside the last symbol under DAC backpressure"
    return end + samples - seen, True, None


def sequence_ends(operations, end):
    """Errors for sequences that are not seen to end inside the stream."""
    errors = []
    adapt_ctrl = tm.register_address("ADAPT_CTRL")
    status = tm.register_address("STATUS")
    for position, operation in enumerate(operations):
        if operation.kind != "W" or operation.addr != adapt_ctrl or operation.pslverr:
            continue
        data = int(operation.fields[1], 16)
        if not data & ADAPT_START or data & ADAPT_STOP:
            continue
        seen = None
        for later in operations[position + 1:]:
            if later.kind == "W" and later.addr == adapt_ctrl and int(later.fields[1], 16) & ADAPT_STOP:
                seen = (later.done, "STOP written")
                break
            reads_status = later.kind == "WAIT" or (later.kind == "R" and later.addr == status)
            if reads_status and later.value is not None and later.value >> ADAPT_DONE_BIT & 1:
                seen = (later.done, "ADAPT_DONE read")
                break
        if seen is None or seen[0] is None:
            errors.append(f"the sequence started at cycle {operation.done} is never seen to end")
        elif seen[0] > end:
            errors.append(f"the sequence started at cycle {operation.done} ends at cycle {seen[0]} "
                          f"({seen[1]}), after the stream ends at cycle {end}")
    return errors


def sequencer_lines(path, end):
    """Last sequencer line in the stream, and errors for those past its end."""
    errors = []
    last = None
    step = "STEP_IDLE"
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] == "tap":
                continue
            cycle = int(fields[1])
            if fields[0] == "step":
                step = fields[2]
            if cycle > end:
                errors.append(f"sequencer {fields[0]} {' '.join(fields[2:3])} at cycle {cycle}, "
                              f"after the stream ends at cycle {end}")
            elif last is None or cycle > last[0]:
                last = (cycle, f"sequencer {fields[0]} {fields[2]}")
    if step != "STEP_IDLE":
        errors.append(f"the sequencer is left in {step}")
    return last, errors[:5]


def check(run_dir):
    """Notes and errors of the closing check of one run folder."""
    run_dir = Path(run_dir)
    notes = []
    operations = read_operations(run_dir)
    markers, resets, errors = read_events(run_dir, operations)
    if resets:
        errors.append("a reset in traffic, which this check does not place")
        return notes, errors
    end, cut, problem = stream_end(run_dir, markers)
    if problem:
        errors.append(f"cannot place the stream end: {problem}")
        return notes, errors

    # Every operation logged
    for operation in operations:
        if operation.timed_out:
            errors.append(f"operation {operation.index} ({operation.describe()}) timed out")
        elif operation.done is None:
            errors.append(f"operation {operation.index} ({operation.describe()}) never ended")

    # Stream operations inside the stream
    closing = None
    for operation in operations:
        if operation.kind in READBACKS or operation.done is None:
            continue
        if operation.done > end:
            errors.append(f"operation {operation.index} ({operation.describe()}) ends at cycle "
                          f"{operation.done}, after the stream ends at cycle {end}")
        if closing is None or operation.done > closing[0]:
            closing = (operation.done, f"operation {operation.index}, {operation.describe()}")
    errors += sequence_ends(operations, end)
    if (run_dir / "adapt.txt").exists():
        last, late = sequencer_lines(run_dir / "adapt.txt", end)
        errors += late
        if last is not None and (closing is None or last[0] > closing[0]):
            closing = last

    # Margin
    waits = [operation.begin for operation in operations
             if operation.kind == "WAIT" and operation.begin is not None]
    if closing is None or not waits:
        errors.append("no status wait or closing operation to measure the margin from")
        return notes, errors
    span = closing[0] - waits[0]
    margin = (end - closing[0]) / span if span > 0 else 0.0
    notes.append(f"CLOSING last at cycle {closing[0]} ({closing[1]}), stream end {end}"
                 f"{' (placed past the simulation end)' if cut else ''}, margin {100 * margin:.1f}% of "
                 f"{span} cycles from the first wait")
    if closing[0] <= end and margin < STREAM_MARGIN:
        errors.append(f"stream margin {100 * margin:.1f}% after the closing operations, "
                      f"below {100 * STREAM_MARGIN:.0f}%")
    return notes, errors


def main(argv):
    if len(argv) != 1:
        print(__doc__)
        return 2
    name = Path(argv[0]).name
    try:
        notes, errors = check(argv[0])
    except (OSError, ValueError, KeyError, IndexError) as problem:
        print(f"FAIL {name}: cannot check closing operations ({type(problem).__name__}: {problem})")
        return 1
    for line in notes:
        print(line)
    for line in errors[1:]:
        print(f"  {line}")
    if errors:
        print(f"FAIL {name}: {errors[0]}")
        return 1
    print(f"PASS {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
