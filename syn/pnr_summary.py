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

FIGURES = [
    "setup_wns_slow",
    "setup_tns_slow",
    "hold_wns_fast",
    "hold_tns_fast",
    "die_um2",
    "core_um2",
    "utilization",
    "cells",
    "macros",
    "power_w_slow",
]

NUMBER = r"-?[0-9]+(\.[0-9]+)?(e[-+][0-9]+)?"


def summarize(work):
    design = work.name
    results = work / "results" / "ihp-sg13g2" / design / "base"
    reports = work / "reports" / "ihp-sg13g2" / design / "base"

    stage = "none"
    for name, result in STAGES:
        if (results / result).exists():
            stage = name
    if stage != "final":
        return f"{design:<16} stage {stage}", False

    # Flow's corner report, every figure on one line of its own
    figures = {}
    corners = reports / "6_corners.rpt"
    if not corners.exists():
        return f"{design:<16} stage {stage} no corner report", False
    for line in corners.read_text().splitlines():
        match = re.fullmatch(rf"(\w+) +({NUMBER})", line.strip())
        if not match:
            return f"{design:<16} unparsed line: {line}", False
        figures[match.group(1)] = match.group(2)
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        return f"{design:<16} missing: {' '.join(missing)}", False

    # Router's violation report
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.exists():
        return f"{design:<16} no router DRC report", False
    drc = sum(1 for line in drc_report.read_text().splitlines() if line.startswith("violation type"))

    # The router's own count must agree with its report.
    route_log = work / "logs" / "ihp-sg13g2" / design / "base" / "5_2_route.log"
    counts = re.findall(r"Number of violations = (\d+)", route_log.read_text()) if route_log.exists() else []
    if not counts or int(counts[-1]) != drc:
        return f"{design:<16} router DRC count not found or not {drc} in {route_log}", False

    line = (
        f"{design:<16} {stage:<6}"
        f" {float(figures['setup_wns_slow']):8.3f} {float(figures['setup_tns_slow']):9.3f}"
        f" {float(figures['hold_wns_fast']):8.3f} {float(figures['hold_tns_fast']):9.3f}"
        f" {drc:5d}"
        f" {float(figures['die_um2']) / 1e6:8.4f} {float(figures['core_um2']) / 1e6:8.4f}"
        f" {float(figures['utilization']):5.1f}"
        f" {int(figures['cells']):7d} {int(figures['macros']):3d}"
        f" {float(figures['power_w_slow']) * 1e3:8.2f}"
    )
    met = (
        float(figures["setup_wns_slow"]) >= 0
        and float(figures["hold_wns_fast"]) >= 0
        and float(figures["setup_tns_slow"]) == 0
        and float(figures["hold_tns_fast"]) == 0
        and drc == 0
    )
    return line, met


def main():
    works = [pathlib.Path(arg) for arg in sys.argv[1:]]
    if not works:
        print("usage: pnr_summary.py WORK...", file=sys.stderr)
        return 1
    print(
        f"{'module':<16} {'stage':<6} {'setup':>8} {'setup':>9} {'hold':>8} {'hold':>9}"
        f" {'drc':>5} {'die':>8} {'core':>8} {'util':>5} {'cells':>7} {'mac':>3} {'power':>8}"
    )
    print(
        f"{'':<16} {'':<6} {'wns ns':>8} {'tns ns':>9} {'wns ns':>8} {'tns ns':>9}"
        f" {'':>5} {'mm2':>8} {'mm2':>8} {'%':>5} {'':>7} {'':>3} {'mW':>8}"
    )
    status = 0
    for work in works:
        line, met = summarize(work)
        print(line)
        if not met:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
