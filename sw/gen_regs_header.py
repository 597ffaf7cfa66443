#!/usr/bin/env python3
# =============================================================================
# gen_regs_header.py : C register header from the register tables
# =============================================================================
"""Write sw/tdv_regs.h from the list-table blocks of section 7 of
doc/interface.rst (register map, fields, status bits, bank layout)."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "tdv_regs.h"
PREFIX = "TDV_"


# -----------------------------------------------------------------------------
# reStructuredText list tables
# -----------------------------------------------------------------------------
def section(text, number):
    """Return the text of one top-level numbered section."""
    start = re.search(rf"^{number} \S.*\n=+\n", text, re.M)
    if not start:
        sys.exit(f"section {number} not found")
    end = re.search(rf"^{number + 1} \S.*\n=+\n", text[start.end():], re.M)
    return text[start.end():start.end() + end.start()] if end else text[start.end():]


def list_tables(text):
    """Yield (title, header, rows) for every list-table, cells as plain text."""
    lines = text.splitlines()
    i = 0
    while i < len(lines):
        match = re.match(r"\s*\.\. list-table::\s*(.*)", lines[i])
        if not match:
            i += 1
            continue
        title = match.group(1).strip()
        options = {}
        rows = []
        i += 1
        while i < len(lines) and (not lines[i].strip() or lines[i].lstrip().startswith(":")):
            option = re.match(r"\s*:(\S+):\s*(.*)", lines[i])
            if option:
                options[option.group(1)] = option.group(2)
            i += 1
        while i < len(lines) and (not lines[i].strip() or lines[i].startswith(" ")):
            line = lines[i]
            if re.match(r"\s*\* - ", line):
                rows.append([line.split("* - ", 1)[1].strip()])
            elif re.match(r"\s*- ", line) and rows:
                rows[-1].append(line.split("- ", 1)[1].strip())
            elif line.strip() and rows:
                rows[-1][-1] += " " + line.strip()
            i += 1
        header_rows = int(options.get("header-rows", "0"))
        yield title, rows[0] if header_rows else [], rows[header_rows:]


def names(cell):
    """Register or field names in a cell, with STATE0..2 expanded."""
    found = []
    for name in re.findall(r"``([^`]+)``", cell):
        name = re.sub(r"\[.*\]$", "", name)
        ranged = re.match(r"(\w*?)(\d+)\.\.(\d+)$", name)
        if ranged:
            found += [f"{ranged.group(1)}{n}"
                      for n in range(int(ranged.group(2)), int(ranged.group(3)) + 1)]
        else:
            found.append(name)
    return found


def number(text):
    """Integer from a decimal or 0x literal with underscores, or None."""
    match = re.fullmatch(r"\s*(0x[0-9A-Fa-f_]+|\d+)\s*", text)
    return int(match.group(1).replace("_", ""), 0) if match else None


def bit_ranges(cell):
    """(msb, lsb) pairs from '1:0', '2' or '2:0, 6:4, 10:8'."""
    ranges = []
    for part in cell.split(","):
        bounds = [int(b) for b in part.strip().split(":")]
        ranges.append((bounds[0], bounds[-1]))
    return ranges


# -----------------------------------------------------------------------------
# Header contents
# -----------------------------------------------------------------------------
class Header:
    def __init__(self):
        self.lines = []
        self.resets = {}

    def define(self, name, value, comment=""):
        text = f"#define {PREFIX}{name:<34} {value}"
        self.lines.append(f"{text}  /* {comment} */" if comment else text)

    def title(self, text):
        self.lines += ["", f"/* {text} */"]

    def field(self, register, field, msb, lsb, reset):
        width = msb - lsb + 1
        self.define(f"{register}_{field}_SHIFT", f"{lsb}u")
        self.define(f"{register}_{field}_MASK", f"0x{((1 << width) - 1) << lsb:08X}u")
        if reset is not None:
            self.resets[register] = self.resets.get(register, 0) | (reset << lsb)


def register_map(header, rows):
    header.title("Register offsets")
    for offset, name_cell, _access, description in rows:
        found = names(name_cell)
        if not found:
            continue
        span = re.match(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", offset)
        array = re.search(r"\[(\d+):(\d+)\]", name_cell)
        if span and array:
            first, last = int(span.group(1), 16), int(span.group(2), 16)
            count = int(array.group(2)) - int(array.group(1)) + 1
            stride = (last - first) // (count - 1)
            header.define(f"{found[0]}_OFFSET(i)", f"(0x{first:03X}u + {stride}u * (i))")
            header.define(f"{found[0]}_COUNT", f"{count}u")
            continue
        for name, value in zip(found, re.findall(r"0x[0-9A-Fa-f]+", offset)):
            header.define(f"{name}_OFFSET", f"0x{int(value, 16):03X}u")
        fixed = re.search(r"reads (0x[0-9A-Fa-f_]+)", description)
        if fixed:
            header.define(f"{found[0]}_VALUE", f"0x{number(fixed.group(1)):08X}u")


def adaptation_map(header, rows):
    header.title("Adaptation registers")
    for offset, name_cell, _access, reset, _description in rows:
        for name, value in zip(names(name_cell), re.findall(r"0x[0-9A-Fa-f]+", offset)):
            header.define(f"{name}_OFFSET", f"0x{int(value, 16):03X}u")
            if number(reset) is not None:
                header.resets[name] = number(reset)


def field_table(header, title, head, rows):
    column = {name: index for index, name in enumerate(head)}
    header.title(title)
    for row in rows:
        registers = names(row[column["Register"]])
        fields = names(row[column["Field"]])
        ranges = bit_ranges(row[column["Bits"]])
        reset = number(row[column["Reset"]]) if "Reset" in column else None
        for field, (msb, lsb) in zip(fields, ranges):
            header.field(registers[0], field, msb, lsb, reset)


def status_table(header, rows):
    header.title("Status bits")
    for bit, name_cell, _meaning in rows:
        header.field("STATUS", names(name_cell)[0], int(bit), int(bit), None)
    header.resets.setdefault("STATUS", 0)


def bank_layout(header, rows):
    header.title("Bank word layout")
    for word, content, reset in rows:
        words = content.split(",")[0].split()
        cut = next((i for i, w in enumerate(words) if len(w) == 1), len(words))
        name = "_".join(words[:cut]).upper()
        first = word.split(",")[0].strip()
        variable = re.search(r"[a-z]", first)
        if variable:
            letter = variable.group(0)
            expression = re.sub(rf"(\d+){letter}", rf"\1u * ({letter})", first)
            expression = re.sub(r"^(\d+) \+", r"\1u +", expression)
            header.define(f"BANK_{name}_WORD({letter})", f"({expression})", f"reset: {reset}")
        else:
            header.define(f"BANK_{name}_WORD", f"{int(first)}u")
            value = re.search(r"0x[0-9A-Fa-f_]+", reset)
            if value:
                header.define(f"BANK_{name}_RESET", f"0x{number(value.group(0)):08X}u")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", type=pathlib.Path, default=SPEC)
    parser.add_argument("--out", type=pathlib.Path, default=HEADER)
    args = parser.parse_args()

    header = Header()
    for title, head, rows in list_tables(section(args.spec.read_text(), 7)):
        if title == "Register map":
            register_map(header, rows)
        elif title == "Adaptation registers":
            adaptation_map(header, rows)
        elif head[:2] == ["Register", "Bits"]:
            field_table(header, title, head, rows)
        elif head[:2] == ["Bit", "Name"]:
            status_table(header, rows)
        elif head[:1] == ["Word"]:
            bank_layout(header, rows)
        else:
            sys.exit(f"unrecognised table '{title}'")

    header.title("Reset values")
    for register, value in header.resets.items():
        header.define(f"{register}_RESET", f"0x{value:08X}u")

    guard = "TDV_REGS_H"
    text = [
        "/* ========================================================================= */",
        "/* tdv_regs.h : Turtledove-DFE register map                                  */",
        "/* ========================================================================= */",
        "/* Generated by sw/gen_regs_header.py from section 7 of the interface specification.",
        "   Edit the specification and run the generator again, not this file. */",
        f"#ifndef {guard}",
        f"#define {guard}",
    ] + header.lines + ["", f"#endif /* {guard} */", ""]
    args.out.write_text("\n".join(text))


if __name__ == "__main__":
    main()
