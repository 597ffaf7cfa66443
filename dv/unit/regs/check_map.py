#!/usr/bin/env python3
# =============================================================================
# check_map.py : register header against the specification and the testbench
# =============================================================================
"""The header must be what the generator writes from the interface
specification, and every address and reset value that the register testbench
uses must be the header's. The testbench checks the RTL against those values,
so the three agree."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "tdv_regs.h"
TESTBENCH = ROOT / "dv" / "unit" / "regs" / "tdv_regs_tb.sv"
RESET_TASKS = ("test_reset_values", "test_adapt_reset_values")

# Testbench names whose header define is named differently
ALIASES = {"SLOT0": "SLOT"}


def sv_number(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hd])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), 16 if match.group(1) == "h" else 10)
    return int(text)


def main():
    errors = []

    # Header against the generator's output
    with tempfile.TemporaryDirectory() as scratch:
        fresh = Path(scratch) / "tdv_regs.h"
        subprocess.run([sys.executable, str(ROOT / "sw" / "gen_regs_header.py"), "--out", str(fresh)], check=True)
        if fresh.read_text() != HEADER.read_text():
            errors.append("sw/tdv_regs.h differs from the generator's output")

    header = HEADER.read_text()
    defines = {m.group(1): int(m.group(2), 16) for m in re.finditer(r"#define TDV_(\w+)(?:\(i\))?\s+\(?(0x[0-9A-Fa-f]+)u", header)}

    # Addresses
    bench = TESTBENCH.read_text()
    addresses = {m.group(1): sv_number(m.group(2))
                 for m in re.finditer(r"localparam logic \[11:0\] A_(\w+) = ([0-9']+[hd]?[0-9A-Fa-f_]+);", bench)}
    for name, value in addresses.items():
        key = ALIASES.get(name, name) + "_OFFSET"
        if key not in defines:
            errors.append(f"A_{name}: no TDV_{key} in the header")
        elif defines[key] != value:
            errors.append(f"A_{name} = 0x{value:03X}, header 0x{defines[key]:03X}")

    # Reset values read right after reset
    constants = {m.group(1): sv_number(m.group(2))
                 for m in re.finditer(r"localparam logic \[31:0\] (\w+) = ([0-9']+[hd]?[0-9A-Fa-f_]+);", bench)}
    checked = 0
    for task in RESET_TASKS:
        body = re.search(rf"task automatic {task}\(\);(.*?)endtask", bench, re.S)
        if not body:
            errors.append(f"task {task} not found")
            continue
        for match in re.finditer(r"read\(A_(\w+), ([\w']+)\);", body.group(1)):
            name, value = match.group(1), match.group(2)
            value = constants[value] if value in constants else sv_number(value)
            key = name + "_RESET"
            if key not in defines:
                continue
            checked += 1
            if defines[key] != value:
                errors.append(f"{name} reset read as 0x{value:08X}, header 0x{defines[key]:08X}")
    if checked < 30:
        errors.append(f"only {checked} reset values matched to the header")

    for error in errors:
        print(f"FAIL register map: {error}")
    if not errors:
        print(f"PASS register map: header from the specification, {len(addresses)} addresses and {checked} reset values")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
