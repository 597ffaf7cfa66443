#!/usr/bin/env python3
# =============================================================================
# area_table.py : cells and area of every unit from synthesis
# =============================================================================
import pathlib
import re
import sys

UNITS = [
    "tdv_intake",
    "tdv_tr_engine",
    "tdv_tr_step",
    "tdv_guard",
    "tdv_interp",
    "tdv_dpd",
    "tdv_obs_align",
    "tdv_regress",
    "tdv_solver",
    "tdv_adapt",
    "tdv_regs",
]

MACRO = re.compile(r"^\s*(\d+)\s+([0-9.E+]+)\s+(RM_IHPSG13_\w+)$")
CELLS = re.compile(r"^\s*(\d+)\s+([0-9.E+]+)\s+cells$")
UNIT = re.compile(r"^\s*(\d+)\s+-\s+(tdv_\w+)$")
CHIP = re.compile(r"^\s*Chip area for (?:top )?module '\\?(\w+)': ([0-9.]+)$")
PLACED_CELLS = re.compile(r"^design cells (\d+)$")
PLACED_AREA = re.compile(r"^Design area ([0-9.]+) (?:um|u)\^2")


def read_stat(path, design):
    """Cells, macros and areas of the design's own statistics."""
    text = path.read_text().splitlines()

    # A hierarchical run ends with the totals of the whole design.
    start = 0
    for index, line in enumerate(text):
        if line.strip() == "=== design hierarchy ===":
            start = index
    cells = None
    units = 0
    macros = 0
    macro_um2 = 0.0
    chip_um2 = None
    for line in text[start:]:
        match = CELLS.match(line)
        if match and cells is None:
            cells = int(match.group(1))
        match = UNIT.match(line)
        if match:
            units += int(match.group(1))
        match = MACRO.match(line)
        if match:
            macros += int(match.group(1))
            macro_um2 += float(match.group(2))
        match = CHIP.match(line)
        if match and match.group(1) == design:
            chip_um2 = float(match.group(2))
    if cells is None or chip_um2 is None:
        return None
    return cells - units - macros, macros, chip_um2 - macro_um2, macro_um2


def read_placed(path):
    """Cells and area after placement and repair_design, where the unit was placed."""
    if not path.exists():
        return None
    cells = area = None
    for line in path.read_text().splitlines():
        match = PLACED_CELLS.match(line)
        cells = int(match.group(1)) if match else cells
        match = PLACED_AREA.match(line)
        area = float(match.group(1)) if match else area
    return (cells, area) if cells is not None and area is not None else "unparsed"


def main():
    if len(sys.argv) != 2:
        print("usage: area_table.py SYNTH_BUILD", file=sys.stderr)
        return 1
    root = pathlib.Path(sys.argv[1])
    print(f"{'module':<16} {'cells':>10} {'macros':>6} {'logic mm2':>10} {'macro mm2':>10} {'total mm2':>10}"
          f" {'placed cells':>12} {'placed mm2':>10}")
    status = 0
    total = [0, 0, 0.0, 0.0]

    # The whole block is its top-level glue plus every unit.
    for design in UNITS + ["tdv_top"]:
        stat = root / design / "reports" / "ihp-sg13g2" / design / "base" / "synth_stat.txt"
        figures = read_stat(stat, design) if stat.exists() else None
        if figures is None:
            print(f"{design:<16} FAIL no synthesis report ({stat})")
            status = 1
            continue
        total = [sum(pair) for pair in zip(total, figures)]
        if design == "tdv_top":
            print_row("top glue", *figures)
            if status == 0:
                print_row("whole block", *total)
            else:
                print(f"{'whole block':<16} FAIL a unit has no report")
        else:
            placed = read_placed(root / design / "timing_place.txt")
            if placed == "unparsed":
                status = 1
            print_row(design, *figures, placed)
    return status


def print_row(name, cells, macros, logic_um2, macro_um2, placed=None):
    if placed is None:
        after = f" {'not placed':>12}"
    elif placed == "unparsed":
        after = f" {'FAIL unparsed timing_place.txt':>12}"
    else:
        after = f" {placed[0]:>12,} {placed[1] / 1e6:>10.3f}"
    print(
        f"{name:<16} {cells:>10,} {macros:>6} {logic_um2 / 1e6:>10.3f}"
        f" {macro_um2 / 1e6:>10.3f} {(logic_um2 + macro_um2) / 1e6:>10.3f}"
        + (after if name.startswith("tdv_") else "")
    )


if __name__ == "__main__":
    sys.exit(main())
