#!/usr/bin/env python3
# =============================================================================
# check_tr_review.py : TR pass counts and budgets of a top-level run
# =============================================================================
"""Check the TR pass count and TR budget of every symbol of a top-level run.

Usage: check_tr_review.py CASE.json RUN_DIR

The case's ``tr_review`` object selects the checks:

``full_passes``
    Every symbol that runs TR is followed by a read of ``TR_STAT0`` that
    shows the symbol's configured pass count with exit 0, and every symbol
    that skips TR by one that shows exit 3.
``budget_max_sixteenths``
    The TR budget of every reduced symbol, from the cycle its buffer leaves
    FILL to its scheduled start, is at most that many sixteenths of the
    symbol period plus one slot.

The budget comes from the events the testbench logs: the closing beat plus
D_F gives the fill-done time, and the DAC marker less L_TX the start. The
table also lists the pass time that the architecture specification predicts
(N/16 + 41 cycles a pass) for comparison with the budget.
"""

import json
import os
import sys

from check_top import timing_constants

TR_STAT0 = 0x060
EXIT_COUNT = 0
EXIT_SKIPPED = 3
SLOT_CYCLES = 8
PASS_OVERHEAD = 41


def read_events(run_dir):
    inlast, markers, transfers = [], [], []
    with open(os.path.join(run_dir, "events.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "inlast":
                inlast.append(int(fields[2]))
            elif fields[0] == "marker":
                markers.append(int(fields[2]))
            elif fields[0] == "apb":
                transfers.append({"cycle": int(fields[1]), "write": fields[2] == "W",
                                  "addr": int(fields[3], 16), "data": int(fields[4], 16),
                                  "pslverr": int(fields[5])})
            elif fields[0] == "reset":
                raise ValueError("runs with a reset are not supported")
    return inlast, markers, transfers


def stat_reads(expected, transfers):
    """TR_STAT0 reads paired with the symbol they describe."""
    operations = expected["apb"]
    if len(operations) != len(transfers):
        raise ValueError(f"{len(transfers)} APB transfers logged, {len(operations)} expected")
    closed = [symbol for symbol in expected["symbols"]
              if symbol["valid"] and symbol["closing_line"] is not None]
    reads = {}
    for operation, transfer in zip(operations, transfers):
        if operation["write"] or operation["addr"] != TR_STAT0 or transfer["pslverr"]:
            continue
        before = [symbol for symbol in closed if symbol["closing_line"] < operation["at_beat"]]
        if before:
            reads[before[-1]["index"]] = transfer["data"]
    return reads


def main(argv):
    if len(argv) != 3:
        print("usage: check_tr_review.py CASE.json RUN_DIR", file=sys.stderr)
        return 2
    with open(argv[1]) as handle:
        options = json.load(handle).get("tr_review", {})
    run_dir = argv[2]
    name = os.path.basename(os.path.normpath(run_dir))
    errors = []

    try:
        with open(os.path.join(run_dir, "expected.json")) as handle:
            expected = json.load(handle)
        inlast, markers, transfers = read_events(run_dir)
        reads = stat_reads(expected, transfers)
    except (OSError, ValueError, KeyError) as problem:
        print(f"FAIL {name} TR statistics: {problem}")
        return 1

    constants = timing_constants()
    fill_delay, latency = constants["D_F"], constants["L_TX"]
    if fill_delay is None or latency is None:
        print(f"FAIL {name} TR statistics: D_F or L_TX missing from the specification")
        return 1
    if expected["config"].get("dac_ready_pct", 100) != 100:
        print(f"FAIL {name} TR statistics: budgets need a DAC that is always ready")
        return 1

    symbols = [symbol for symbol in expected["symbols"] if symbol["valid"]]
    if len(inlast) != len(symbols) or len(markers) != len(symbols):
        print(f"FAIL {name} TR statistics: {len(inlast)} closing beats and {len(markers)} "
              f"markers logged, {len(symbols)} symbols sent")
        return 1

    # Per-symbol table
    limit = options.get("budget_max_sixteenths")
    print(f"{'symbol':>6} {'N':>6} {'G':>5} {'fill done':>10} {'start':>10} {'budget':>8} "
          f"{'half T':>8} {'passes':>6} {'exit':>4} {'predicted':>9}")
    for position, symbol in enumerate(symbols):
        n, g = symbol["n_points"], symbol["g_points"]
        fill_done = inlast[position] + fill_delay
        start = markers[position] - latency
        budget = start - fill_done
        half_period = 4 * (n + g)
        stat = reads.get(symbol["index"])
        passes = None if stat is None else stat & 0x3F
        exit_code = None if stat is None else (stat >> 8) & 3
        pass_time = symbol["tr_passes"] * (n // 16 + PASS_OVERHEAD) if symbol["tr_run"] else 0
        print(f"{symbol['index']:>6} {n:>6} {g:>5} {fill_done:>10} {start:>10} {budget:>8} "
              f"{half_period:>8} {'-' if passes is None else passes:>6} "
              f"{'-' if exit_code is None else exit_code:>4} {pass_time:>9}")

        label = f"symbol {symbol['index']}"
        if options.get("full_passes"):
            if stat is None:
                errors.append(f"{label}: no TR_STAT0 read after it")
            elif symbol["tr_run"] and (passes, exit_code) != (symbol["tr_passes"], EXIT_COUNT):
                errors.append(f"{label}: {passes} passes with exit {exit_code}, expected "
                              f"{symbol['tr_passes']} with exit {EXIT_COUNT}")
            elif not symbol["tr_run"] and exit_code != EXIT_SKIPPED:
                errors.append(f"{label}: exit {exit_code} for a symbol that skips TR")
        if limit is not None and symbol["tr_run"]:
            allowed = limit * (n + g) // 2 + SLOT_CYCLES
            if budget > allowed:
                errors.append(f"{label}: TR budget {budget} cycles exceeds {allowed}, so the case "
                              f"does not hold TR to {limit} sixteenths of the period")

    if errors:
        for text in errors[1:]:
            print(f"  {text}")
        print(f"FAIL {name} TR statistics: {errors[0]}")
        return 1
    print(f"PASS {name} TR statistics")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
