#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : one line of layout figures per routed module
# =============================================================================
import pathlib
import re
import sys

STAGES = [
    ("synth", "1_synth.odb"),
    ("floorplan", "2_floorplan.odb"),
    ("place", "3_place.odb"),
    ("cts", "4_cts.odb"),
    ("grt", "5_1_grt.odb"),
    ("route", "5_route.odb"),
    ("final", "6_final.odb"),
]

# Setup and hold are both checked at both corners.
SLACKS = ["setup_wns_slow", "setup_wns_fast", "hold_wns_slow", "hold_wns_fast"]
TOTALS = ["setup_tns_slow", "setup_tns_fast", "hold_tns_slow", "hold_tns_fast"]
FIGURES = SLACKS + TOTALS + ["die_um2", "core_um2", "utilization", "cells", "macros", "power_w_slow"]

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:e[-+][0-9]+)?"

HEADER = (
    f"{'module':<20} {'stage':<6} {'setup ns':>17} {'hold ns':>15} {'tns ns':>9} {'drc':>5}"
    f" {'die mm2':>8} {'core mm2':>8} {'use %':>5} {'cells':>7} {'mac':>3} {'mW':>7}\n"
    f"{'':<20} {'':<6} {'slow':>8} {'fast':>8} {'slow':>7} {'fast':>7}"
)


class Missing(Exception):
    pass


def corner_figures(path):
    if not path.exists():
        raise Missing(f"no corner report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(rf"(\w+) +({NUMBER})", line.strip())
        if not match or match.group(1) in figures:
            raise Missing(f"unparsed line in {path}: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise Missing(f"{path} lacks {' '.join(missing)}")
    return figures


def drc_count(reports, logs):
    report = reports / "5_route_drc.rpt"
    if not report.exists():
        raise Missing(f"no router DRC report {report}")
    count = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type"))

    # The router's last count must agree with its report.
    log = logs / "5_2_route.log"
    counts = re.findall(r"Number of violations = (\d+)", log.read_text()) if log.exists() else []
    if not counts or int(counts[-1]) != count:
        raise Missing(f"router count {counts[-1:] or 'not found'} in {log}, report has {count}")
    return count


def summarize(work):
    design = work.name
    base = pathlib.Path("ihp-sg13g2") / design / "base"
    results = work / "results" / base
    stage = "none"
    for name, result in STAGES:
        if (results / result).exists():
            stage = name
    if stage != "final":
        failed = [path.name for path in results.glob("*-failed.odb")]
        return f"{design:<20} {stage:<6} {'failed ' + failed[0] if failed else 'not finished'}", False

    try:
        figures = corner_figures(work / "reports" / base / "6_corners.rpt")
        drc = drc_count(work / "reports" / base, work / "logs" / base)
    except Missing as reason:
        return f"{design:<20} {stage:<6} FAIL: {reason}", False

    tns = min(figures[name] for name in TOTALS)
    line = (
        f"{design:<20} {stage:<6}"
        + "".join(f" {figures[name]:8.3f}" for name in SLACKS[:2])
        + "".join(f" {figures[name]:7.3f}" for name in SLACKS[2:])
        + f" {tns:9.3f} {drc:5d}"
        f" {figures['die_um2'] / 1e6:8.4f} {figures['core_um2'] / 1e6:8.4f}"
        f" {figures['utilization']:5.1f} {int(figures['cells']):7d} {int(figures['macros']):3d}"
        f" {figures['power_w_slow'] * 1e3:7.2f}"
    )
    met = min(figures[name] for name in SLACKS) >= 0 and tns == 0 and drc == 0
    return line, met


def main():
    works = [pathlib.Path(arg) for arg in sys.argv[1:]]
    if not works:
        print("FAIL: no layout folders given", file=sys.stderr)
        return 1
    print(HEADER)
    status = 0
    for work in works:
        line, met = summarize(work)
        print(line)
        status |= not met
    return status


if __name__ == "__main__":
    sys.exit(main())
