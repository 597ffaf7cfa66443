#!/usr/bin/env python3
# =============================================================================
# table.py : read and apply rows of the mutation table
# =============================================================================
import os
import re
import sys

TABLE = "dv/mutants/mutants.md"


def rows():
    for line in open(TABLE):
        if re.match(r"^\| M\d+ ", line):
            yield [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]


def row(ident):
    for cells in rows():
        if cells[0] == ident:
            return cells
    sys.exit(f"row {ident} not in the table")


def code(text):
    return text.strip().strip("`").replace("\\|", "|")


def mutate(cells, source):
    """Lines of the file with the row applied, or None when its old text is gone.
    The copy of the old text nearest the drawn line takes the fault."""
    path, number = cells[2].rsplit(":", 1)
    lines = open(f"{source}/{path}").read().split("\n")
    hits = [k for k, text in enumerate(lines) if text.split("//")[0].strip() == code(cells[5])]
    if not hits:
        return path, lines, None
    k = min(hits, key=lambda h: abs(h + 1 - int(number)))
    mutant = list(lines)
    mutant[k] = lines[k][: len(lines[k]) - len(lines[k].lstrip())] + code(cells[6])
    return path, lines, mutant


def main():
    command, args = sys.argv[1], sys.argv[2:]

    # Rows of the named units as id, unit, file, line and test; MUTANT_IDS
    # (for example "M31 M32") keeps only the rows named there
    if command == "rows":
        only = set(os.environ.get("MUTANT_IDS", "").split())
        for cells in rows():
            if cells[1] in args and (not only or cells[0] in only):
                print(cells[0], cells[1], *cells[2].rsplit(":", 1), cells[7])

    # Waiver reason of a row, empty unless its result starts with waived
    elif command == "waiver":
        match = re.match(r"^waived:\s*(.+)$", (row(args[0]) + [""] * 9)[8])
        print(match.group(1).strip() if match else "")

    # Apply a row to the copy under a folder
    elif command == "apply":
        path, _, mutant = mutate(row(args[0]), args[1])
        if mutant:
            open(f"{args[1]}/{path}", "w").write("\n".join(mutant))
        print("applied" if mutant else "gone")

    # Unchanged file as gold.sv and the mutant as gate.sv under a folder
    elif command == "pair":
        path, gold, gate = mutate(row(args[0]), ".")
        if not gate:
            sys.exit(f"{args[0]}: old text gone from {path}")
        open(f"{args[1]}/gold.sv", "w").write("\n".join(gold))
        open(f"{args[1]}/gate.sv", "w").write("\n".join(gate))
    else:
        sys.exit(f"unknown command {command}")


if __name__ == "__main__":
    main()
