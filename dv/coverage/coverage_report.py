#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover point totals of a merged run
# =============================================================================
import re
import sys
from pathlib import Path

HERE = Path("dv/coverage")
BRANCH = re.compile(
    r"^C '\|f=(rtl/[^|]*)\|l=([0-9]+)\|n=([0-9]+)\|t=(branch\|[^|]*\|o=[a-z_]+|line\|[^|]*\|o=case)\|.*' ([0-9]+)$"
)
COVER_POINT = re.compile(r"^C '.*\|page=v_user/tdv_cover_points[a-z_]*\|o=([A-Za-z0-9_]+)\|.*' ([0-9]+)$")
IFDEF = re.compile(r"^\s*`if(n?def)\s")
ENDIF = re.compile(r"^\s*`endif")


def entries(name):
    """Name and rest of each line of a list file, without comments."""
    for line in (HERE / name).read_text().splitlines():
        if not re.match(r"^\s*(#|$)", line):
            yield line


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def blocks(source, opening, closing=None):
    """First and last line of each block from an opening line to its `endif,
    or to its `else or `elsif when closing is set."""
    depth = first = 0
    for number, text in enumerate(source, 1):
        if depth == 0:
            if re.match(opening, text):
                first, depth = number, 1
            continue
        if IFDEF.match(text):
            depth += 1
        if closing and depth == 1 and re.match(closing, text):
            depth = 0
            yield first, number
        elif ENDIF.match(text):
            depth -= 1
            if depth == 0:
                yield first, number


def find_marker(marker, source):
    """Line ranges of a marker, or an error text."""
    if marker == "assertions":
        return list(blocks(source, r"^\s*`ifndef\s+SYNTHESIS(\s|$)"))
    if marker.startswith("ifdef:"):
        return list(blocks(source, rf"^\s*`ifdef\s+{marker[6:]}(\s|$)", r"^\s*`(else|elsif)"))
    if marker.startswith("function:"):
        ranges, first = [], 0
        for number, text in enumerate(source, 1):
            if not first and re.search(rf"^\s*function\s.*[^A-Za-z0-9_]{marker[9:]}\s*\(", text):
                first = number
            elif first and re.match(r"^\s*endfunction", text):
                ranges.append((first, number))
                first = 0
        return ranges
    if marker.startswith('text:"'):
        part = marker.split('"') + ["", ""]
        after = re.match(r"\s*([+-]?\d+)", part[2][1:])
        hits = [number for number, text in enumerate(source, 1) if part[1] and part[1] in text]
        if len(hits) > 1:
            return f"text found on {len(hits)} lines"
        return [(hits[0], hits[0] + int(after.group(1) if after else 0))] if hits else []
    return "unknown marker"


def exclusions(out):
    excluded, ranges, errors = set(), [], []
    for entry in entries("exclusions.txt"):
        entry = entry.rstrip()
        text_marker = re.match(r'^\S+\s+(text:"[^"]*"\+[0-9]+)', entry)
        fields = entry.split()
        marker = text_marker.group(1) if text_marker else (fields[1] if len(fields) > 1 else "")
        reason = entry[text_marker.end() :] if text_marker else re.sub(r"^\s*\S+\s+\S+", "", entry, count=1)
        if not reason.strip():
            errors.append(f"{entry}: no reason")
        try:
            source = Path(fields[0]).read_text().split("\n")
        except OSError:
            errors.append(f"{entry}: missing file")
            continue
        if source and source[-1] == "":
            source.pop()
        found = find_marker(marker, source)
        if isinstance(found, str) or not found:
            errors.append(f"{entry}: {found or 'marker not found'}")
            continue
        for first, last in found:
            ranges.append(f"{fields[0]}:{first}-{last} {marker}")
            excluded.update((fields[0], str(n)) for n in range(first, last + 1))
    (out / "excluded_ranges.txt").write_text("".join(r + "\n" for r in ranges))
    (out / "exclusion_errors.txt").write_text("".join(e + "\n" for e in errors))
    return excluded, errors


# -----------------------------------------------------------------------------
# Totals
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 0 if total == 0 else 100 * hit / total


def main():
    out, threshold = Path(sys.argv[1]), float(sys.argv[2])
    excluded, errors = exclusions(out)
    data = (out / "merged.dat").read_text(errors="replace").replace("\001", "|").replace("\002", "=").splitlines()

    # Points are keyed by file and line, and branches also by column and kind.
    # A point is hit when any instance in any build hit it.
    points = {"lines": {}, "branches": {}}
    skipped = {"lines": set(), "branches": set()}
    file = ""
    for line in (out / "merged.info").read_text().splitlines():
        if line.startswith("SF:"):
            file = line[3:]
        elif file.startswith("rtl/") and line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            points["lines"][(file, number)] = points["lines"].get((file, number), False) or int(count) > 0
    for line in data:
        match = BRANCH.match(line)
        if match:
            kind = re.sub(r"^(branch|line)\|page=[^|]*\|o=", "", match.group(4), count=1)
            key = (match.group(1), match.group(2), match.group(3), kind)
            points["branches"][key] = points["branches"].get(key, False) or int(match.group(5)) > 0
    for kind in points:
        for key in [k for k in points[kind] if k[:2] in excluded]:
            skipped[kind].add(key)
            del points[kind][key]

    totals = {}
    for kind, table in points.items():
        for key, hit in table.items():
            for name in (key[0], "Total"):
                totals.setdefault(name, {"lines": [0, 0], "branches": [0, 0]})[kind][0] += hit
                totals[name][kind][1] += 1

    def row(name):
        lines, branches = totals[name]["lines"], totals[name]["branches"]
        return (f"{name:<34s} {lines[0]:5d}/{lines[1]:<5d} {percent(*lines):5.1f}% "
                f"{branches[0]:5d}/{branches[1]:<5d} {percent(*branches):5.1f}%")  # fmt: skip

    totals.setdefault("Total", {"lines": [0, 0], "branches": [0, 0]})
    summary = [f"{'File':<34s} {'Lines':>15s} {'Branches':>15s}"] + sorted(row(n) for n in totals if n != "Total")
    summary += [row("Total"), f"Excluded: {len(skipped['lines'])} lines and {len(skipped['branches'])} branches "
                f"under {len(list(entries('exclusions.txt')))} entries"]  # fmt: skip
    (out / "summary.txt").write_text("\n".join(summary) + "\n")
    print("\n".join(summary))

    gaps = [(k[0], int(k[1]), f"{k[0]}:{k[1]} line") for k, hit in points["lines"].items() if not hit]
    gaps += [(k[0], int(k[1]), f"{k[0]}:{k[1]} branch {k[3]} (column {k[2]})") for k, hit in points["branches"].items() if not hit]
    (out / "gaps.txt").write_text("".join(g[2] + "\n" for g in sorted(gaps)))

    reasons = []
    empty = [kind for kind in ("lines", "branches") if totals["Total"][kind][1] == 0]
    if empty:
        reasons.append(f"no {' or '.join(empty)} of rtl/ found in the merged database")
    below = [f"{kind} {percent(*totals['Total'][kind]):.1f}% below {int(threshold)}%" for kind in ("lines", "branches")
             if percent(*totals["Total"][kind]) < threshold]  # fmt: skip
    if below:
        reasons.append("; ".join(below))
    if errors:
        print("\nExclusions not resolved:\n" + "".join(f"  {e}\n" for e in errors), end="")
        reasons.append(f"{len(errors)} exclusions not resolved")

    # -------------------------------------------------------------------------
    # Cover points
    # -------------------------------------------------------------------------
    # A missed point in the known list is known failing, and a hit one fails
    # the run until its entry is removed.
    hits = {}
    for line in data:
        match = COVER_POINT.match(line)
        if match:
            hits[match.group(1)] = hits.get(match.group(1), 0) + int(match.group(2))
    known = dict((line.split(None, 1) + [""])[:2] for line in entries("known_missed.txt"))
    unreasoned = [name for name, reason in known.items() if not reason.strip()]
    if unreasoned:
        reasons.append(f"known missed cover points without a reason: {' '.join(unreasoned)}")

    # Every point the plan declares must reach the database, hit or missed
    declared = set()
    for plan in sorted(HERE.glob("cover_points*.sv")):
        declared |= set(re.findall(r"^\s*(c_\w+)\s*:\s*$", plan.read_text(), re.MULTILINE))
    absent = sorted(declared - set(hits))
    if not declared:
        reasons.append("no cover points declared in the test plan files")
    if absent:
        reasons.append(f"cover points not in the database: {' '.join(absent)}")
    missed, notes = [], []
    print("\nCover points:")
    for name, count in sorted(hits.items(), key=lambda item: f"{item[0]} {item[1]}"):
        print(f"  {name:<26s} {count if count else 'missed':>8}")
        if count and name in known:
            missed.append(f"{name} (hit, still in the known list)")
        elif not count and name in known:
            notes.append(f"XFAIL cover_point/{name}: {known[name].strip()}")
        elif not count:
            missed.append(name)
    missed += [f"{name} (in the known list, no such point)" for name in known if name not in hits]
    if not hits:
        reasons.append("no cover points in the database")
    if missed:
        reasons.append(f"cover points missed: {' '.join(missed)}")
    print("".join("\n" + note for note in notes))
    (out / "reasons.txt").write_text("".join(r + "\n" for r in reasons))


if __name__ == "__main__":
    main()
