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


def problems():
    """Lines of the mutation table that do not parse as a row, and rows that
    break a rule of the table."""
    units = {line.split()[0] for line in open("dv/mutants/units.txt") if line.strip() and line[0] != "#"}
    found, seen, waived, inside = [], set(), 0, False
    for number, line in enumerate(open(TABLE), 1):
        if line.startswith("| Id | Unit |"):
            inside = True
            continue
        if not inside or re.match(r"^\|( --- \|)+$", line.strip()):
            continue
        if not line.startswith("|"):
            inside = False
            continue
        cells = [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]
        where = f"{TABLE}:{number}"
        if not re.match(r"^\| M\d+ \|", line) or len(cells) != 9 or not re.fullmatch(r"\S+:\d+", cells[2]):
            found.append(f"{where}: not a row of nine cells with an id and a file:line")
            continue
        if cells[0] in seen:
            found.append(f"{where}: {cells[0]} appears twice")
        seen.add(cells[0])
        if cells[1] not in units - {"default", "share"}:
            found.append(f"{where}: {cells[0]} names unit {cells[1]}, which dv/mutants/units.txt does not list")
        if not os.path.isfile(cells[7]):
            found.append(f"{where}: {cells[0]} names test {cells[7]}, which does not exist")
        if not code(cells[5]) or not code(cells[6]) or code(cells[5]) == code(cells[6]):
            found.append(f"{where}: {cells[0]} has no fault")
        waived += cells[8].startswith("waived")
    if not seen:
        found.append(f"{TABLE}: no rows")
    if waived > 2:
        found.append(f"{TABLE}: {waived} rows waived, two at the most")
    return found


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
        known = {line.split()[0] for line in open("dv/mutants/units.txt") if line.strip() and line[0] != "#"}
        unknown = [unit for unit in args if unit not in known - {"default", "share"}]
        if unknown:
            sys.exit(f"units not in dv/mutants/units.txt: {' '.join(unknown)}")
        for cells in rows():
            if cells[1] in args and (not only or cells[0] in only):
                print(cells[0], cells[1], *cells[2].rsplit(":", 1), cells[7])

    # Every line of the table parses and the table keeps its rules
    elif command == "check":
        found = problems()
        print("".join(f"{text}\n" for text in found), end="")
        sys.exit(1 if found else 0)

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
