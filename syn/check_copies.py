#!/usr/bin/env python3
# =============================================================================
# check_copies.py : flip-flop count of per-bank registers in a netlist
# =============================================================================
import pathlib
import re
import sys

TABLE = pathlib.Path(__file__).with_name("register_copies.txt")
FLOP = re.compile(r"^\s*sg13g2_s?df\w*\s+\\?(\S+)\s*\(")


def main(argv):
    if len(argv) != 3:
        print("usage: check_copies.py MODULE NETLIST", file=sys.stderr)
        return 2
    design, netlist = argv[1], pathlib.Path(argv[2])
    rows = [line.split() for line in TABLE.read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    rows = [row for row in rows if row[0] == design]
    if not rows:
        return 0
    if not netlist.is_file():
        print(f"FAIL {design} register copies: no netlist {netlist}")
        return 1

    # Flip-flops of a register in a bank scope are named g_bank[j].NAME[bit]
    flops = [match.group(1) for match in map(FLOP.match, netlist.read_text().splitlines()) if match]
    failed = False
    for _, name, expected in rows:
        pattern = re.compile(r"g_bank\[\d+\]\." + re.escape(name) + r"(\[\d+\])?\$")
        count = sum(1 for flop in flops if pattern.search(flop))
        status = "PASS" if count == int(expected) else "FAIL"
        failed |= status == "FAIL"
        print(f"{status} {design} {name}: {count} flip-flops, {expected} expected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
