#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw RTL lines and faults for mutation testing
# =============================================================================
import argparse
import fnmatch
import pathlib
import random
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.md"
TOTAL = 30
SEED = 20261220


def data(name):
    return [line.split() for line in (HERE / name).read_text().splitlines() if line.strip() and line[0] != "#"]


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------
UNIT_MAP = {}
SHARES = []
for unit, test, *patterns in data("units.txt"):
    if unit == "share":
        SHARES.append((test, patterns[0]))
    elif unit == "default":
        DEFAULT_UNITS = [test] + patterns
    else:
        UNIT_MAP.setdefault(unit, []).extend((test, p) for p in patterns)

WORDS = {}
for name, *words in data("lines.txt"):
    WORDS.setdefault(name, []).extend(words)
DECLARATION = re.compile(r"^(" + "|".join(WORDS["declaration"]) + r")\b")
VERIFICATION = re.compile("|".join(WORDS["verification"]))
CONTROL_NAME = re.compile("|".join(WORDS["control"]), re.IGNORECASE)

TYPED_DECLARATION = re.compile(r"^\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*[,;]$")
ENUM_ITEM = re.compile(r"^[A-Z][A-Z0-9_]*\s*=\s*[^;]*,?$")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|while)\b")
ASSIGNMENT = re.compile(r"^(assign\s+)?([\w\.\[\]\s:+\-\{\},']+?)\s*(<=|=)(?!=)\s*(.+);$")
DECLARED = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(logic|bit|wire|reg)\s+(?:signed\s+)?"
    r"((?:\[[^\]]*\]\s*)*)(\w+)\s*((?:\[[^\]]*\]\s*)*)[,;=]?"
)
LOGICAL = re.compile(r"^[\w\s\.\[\]!&|=<>()']+$")


def expression_region(text):
    """Span of a line that holds an expression, never an assignment operator."""
    if re.match(r"^(end\s+)?(else\s+)?(if|while)\s*\(", text):
        depth, start = 0, text.index("(")
        for pos in range(start, len(text)):
            depth += {"(": 1, ")": -1}.get(text[pos], 0)
            if depth == 0:
                return start + 1, pos
        return None
    match = ASSIGNMENT.match(text)
    return (match.start(4), match.end(4)) if match else None


def classify(text):
    match = ASSIGNMENT.match(text)
    control = CONDITION.match(text) or re.match(r"^\w+\s*:", text) or (match and CONTROL_NAME.search(match.group(2)))
    return "control" if control else "datapath"


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
def keeps_width(expr, start, stop):
    """False when the span touches a range select [a:b] or a cast width W'(...)."""
    spans, stack = [], []
    for pos, char in enumerate(expr):
        if char == "[":
            stack.append(pos)
        elif char == "]" and stack:
            first = stack.pop()
            if re.search(r"(?<![+\-]):|[+\-]:", expr[first + 1 : pos]):
                spans.append((first, pos))
    for cast in re.finditer(r"'\(", expr):
        end = cast.start()
        if end > 0 and expr[end - 1] == ")":
            depth = 0
            for pos in range(end - 1, -1, -1):
                depth += {")": 1, "(": -1}.get(expr[pos], 0)
                if depth == 0:
                    spans.append((pos, end))
                    break
        else:
            spans.append((re.search(r"\w*$", expr[:end]).start(), end))
    return all(stop <= a or start > b for a, b in spans)


def one_bit(expr, declared):
    """True only when the expression is known to be exactly one bit wide."""
    select = re.fullmatch(r"(\w+(?:\.\w+)?)((?:\[[^\]:]*\])*)", expr)
    if re.fullmatch(r"1'b[01]", expr):
        return True
    if select:
        dims = declared.get(select.group(1))
        return dims is not None and select.group(2).count("[") == sum(dims)
    # Logical and relational results, with no bitwise operator at the top
    if LOGICAL.match(expr) and re.search(r"&&|\|\||==|!=|^!", expr):
        return not re.search(r"(?<![&|])[&|](?![&|])", expr)
    return False


def swap(expr, rng, declared, pattern, pair):
    hits = [h for h in re.finditer(pattern, expr) if keeps_width(expr, h.start(1), h.end(1))]
    if not hits:
        return None
    hit = rng.choice(hits)
    return expr[: hit.start(1)] + pair[hit.group(1)] + expr[hit.end(1) :]


def constant(expr, rng, *_):
    hits = [
        h
        for h in re.finditer(r"(?<![\w'.])(\d+'[dh])?(\d+)\b(?!')", expr)
        if not expr[h.end() :].lstrip().startswith("'") and keeps_width(expr, h.start(), h.end())
    ]
    if not hits:
        return None
    hit = rng.choice(hits)
    hexadecimal = bool(hit.group(1)) and hit.group(1).endswith("h")
    value = int(hit.group(2), 16 if hexadecimal else 10)
    new = value - 1 if value > 0 and rng.random() < 0.5 else value + 1
    return expr[: hit.start(2)] + (format(new, "x") if hexadecimal else str(new)) + expr[hit.end(2) :]


def stuck(expr, rng, declared, *_):
    # A constant bit flips. The OR goes only on one-bit values, because on a
    # wider operand it breaks builds that treat width warnings as errors.
    if expr in ("1'b0", "1'b1"):
        return "1'b1" if expr == "1'b0" else "1'b0"
    if re.search(r"'0|'1|state|mode|\b[A-Z][A-Z0-9_]*\b", expr) or not one_bit(expr.strip(), declared):
        return None
    return f"({expr}) | 1'b1"


def ternary(expr, *_):
    match = re.match(r"^(.*\?\s*)([^?:]+?)(\s*:\s*)([^?:]+)$", expr)
    return match and match.group(1) + match.group(4).strip() + match.group(3) + match.group(2).strip()


def minus(expr, *_):
    match = re.search(r"([\w\.\[\]]+)\s+-\s+([\w\.\[\]]+)", expr)
    if not match or match.group(1) == match.group(2) or not keeps_width(expr, match.start(), match.end()):
        return None
    return expr[: match.start()] + f"{match.group(2)} - {match.group(1)}" + expr[match.end() :]


APPLY = {"invert": lambda expr, *_: f"!({expr})", "swap": swap, "constant": constant,
         "stuck": stuck, "ternary": ternary, "minus": minus}  # fmt: skip
OPERATORS = []
for kind, apply, pair, pattern, *name in data("operators.txt"):
    pair = pair.split(",")
    OPERATORS.append((" ".join(name), kind, APPLY[apply], pattern, dict(zip(pair, reversed(pair)))))


def mutate(text, rng, declared):
    """One fault for a line, or None when no operator fits."""
    start, stop = expression_region(text)
    expr = text[start:stop]
    kind = "condition" if CONDITION.match(text) else "enum" if re.search(r"state|mode", text) else "assignment"
    choices = [op for op in OPERATORS if op[1] in ("any", kind)]
    rng.shuffle(choices)
    for name, _, apply, pattern, pair in choices:
        new = apply(expr, rng, declared, pattern, pair)
        if new is not None and new != expr:
            return name, text[:start] + new + text[stop:]
    return None


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def unit_files(unit, keep):
    """Source files of a unit in path order, each with its test."""
    files = {}
    for test, pattern in UNIT_MAP[unit]:
        for path in ROOT.glob(pattern):
            files.setdefault(path.relative_to(ROOT).as_posix(), test)
    return {rel: files[rel] for rel in sorted(files) if keep(rel)}


def candidates(unit, rel):
    rows, in_property, in_checks = [], False, False
    for number, raw in enumerate((ROOT / rel).read_text().splitlines(), 1):
        text = raw.split("//")[0].strip()
        # Assertion-only code is not taped out
        if text.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        elif in_checks and text.startswith("`endif"):
            in_checks = False
        if in_checks or not text or text.startswith(("/*", "*", ".", "(", ")")) and not in_property:
            continue
        if in_property or VERIFICATION.search(text):
            in_property = not text.endswith(";")
            continue
        if DECLARATION.match(text) and not re.match(r"^(end\s+)?else\s+if\b", text):
            continue
        # A trailing comment keeps the line out of the table
        if TYPED_DECLARATION.match(text) or ENUM_ITEM.match(text) or text != raw.strip():
            continue
        if expression_region(text) is not None:
            rows.append(f"{unit}\t{rel}\t{number}\t{classify(text)}\t{text}")
    return rows


def declarations(rel):
    """Packed and unpacked dimension counts of the signals declared in a file,
    with the fields of its packed structs as signal.field."""
    source = [line.split("//")[0] for line in (ROOT / rel).read_text().splitlines()]
    lines = [DECLARED.match(line) for line in source]
    declared = {m.group(3): (m.group(2).count("["), m.group(4).count("[")) for m in lines if m}
    fields = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", "\n".join(source)):
        found = [DECLARED.match(item + ";") for item in body.split(";")]
        fields[name] = {m.group(3): (m.group(2).count("["), m.group(4).count("[")) for m in found if m}
    for line in source:
        variable = re.match(r"^\s*(\w+)\s+(\w+)\s*;", line)
        if variable and variable.group(1) in fields:
            for field, dims in fields[variable.group(1)].items():
                declared[f"{variable.group(2)}.{field}"] = dims
    return declared


def draw(seed, taken, quota, units, keep):
    files = {unit: unit_files(unit, keep) for unit in units}
    present = [unit for unit in units if files[unit]]
    pools = {}
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 20))
        source.flush()
        for unit in present:
            lines = [r for rel in files[unit] for r in candidates(unit, rel)]
            lines = [r for r in lines if not {tuple(r.split("\t")[1:3]), tuple(r.split("\t")[1::3])} & taken]
            for cls in ("control", "datapath"):
                text = "".join(r + "\n" for r in lines if r.split("\t")[3] == cls)
                shuf = subprocess.run(["shuf", f"--random-source={source.name}"], input=text, capture_output=True, text=True, check=True)
                pools[(unit, cls)] = shuf.stdout.splitlines() if text else []

    # Alternate classes, then units, so both halves spread over every unit.
    # A class that runs out of lines passes the rest of its quota on.
    picked, rng = [], random.Random(seed)
    for cls, other in (("control", "datapath"), ("datapath", "control"), ("control", "datapath")):
        turn = 0
        while quota[cls] > 0 and any(pools[(u, cls)] for u in present):
            unit = present[turn % len(present)]
            turn += 1
            while pools[(unit, cls)]:
                _, rel, number, _, text = pools[(unit, cls)].pop(0).split("\t")
                declared = declarations(rel)
                fault = mutate(text, rng, declared)
                if fault:
                    picked.append((unit, f"{rel}:{number}", cls, fault[0], text, fault[1], files[unit][rel]))
                    quota[cls] -= 1
                    break
        quota[other] += quota[cls]
        quota[cls] = 0
    return present, picked


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def cells(line):
    return [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]


def add_rows(text, count, units, keep):
    """Table lines with count new rows drawn after the last row, the new rows
    and the units that hold RTL."""
    rows = [k for k, line in enumerate(text) if re.match(r"^\| M\d+ ", line)]

    # Drawn lines stay out of later draws, found by location or by their text
    taken, control = set(), 0
    for row in map(cells, (text[k] for k in rows)):
        path, number = row[2].rsplit(":", 1)
        taken |= {(path, number), (path, row[5].strip("`").replace("\\|", "|"))}
        control += row[3] == "control"

    # New rows bring the whole table back towards half control
    count = count if rows else TOTAL
    quota = {"control": min(count, max(0, (len(rows) + count) // 2 - control))}
    quota["datapath"] = count - quota["control"]

    present, picked = draw(SEED + len(rows), taken, quota, units, keep)
    first = max((int(cells(text[k])[0][1:]) for k in rows), default=0) + 1
    quoted = [[f"`{c.replace('|', chr(92) + '|')}`" if k in (4, 5) else c.replace("|", "\\|") for k, c in enumerate(p)] for p in picked]
    lines = [f"| M{k:02d} | " + " | ".join(row) + " |  |" for k, row in enumerate(quoted, first)]

    # Rows go after the last one, and every other line is kept as it is
    heading = "| Id | Unit | Line | Class | Operator | Old text | New text | Test | Result |"
    text = text or ["# Mutation Table", "", heading, "|" + " --- |" * 9]
    position = rows[-1] + 1 if rows else len(text)
    return text[:position] + lines + text[position:], lines, present


# -----------------------------------------------------------------------------
# Rows on the current RTL
# -----------------------------------------------------------------------------
def git(*words, check=True):
    done = subprocess.run(["git", *words], cwd=ROOT, capture_output=True, text=True)
    if check and done.returncode:
        sys.exit(f"git {' '.join(words)} failed: {done.stderr.strip()}")
    return done.stdout


def line_at(commit, path, number):
    # A commit that does not hold the file has no line to match
    source = git("show", f"{commit}:{path}", check=False).split("\n")
    return source[number - 1].split("//")[0].strip() if number <= len(source) else None


def row_history(row, versions):
    """Commit time of the draw of a row, and the commit time after which its
    line is no longer in the RTL (None while it is). A row whose drawn line
    cannot be found in the history counts as changed at once."""
    path, number = row[2].rsplit(":", 1)
    number, old = int(number), row[5].strip("`").replace("\\|", "|")
    drawn = None
    for commit, table in versions:
        match = [line for line in table if line.startswith(f"| {row[0]} |")]
        same = match and cells(match[0])[2] == row[2] and cells(match[0])[5] == row[5]
        drawn = (drawn or commit) if same else None
    if drawn is None:
        return float("inf"), float("inf")
    drawn_time = int(git("log", "-1", "--format=%ct", drawn))
    # The RTL of the draw is the newest version of the file at or before the
    # table commit that holds the line, or else the first one after it
    earlier = git("rev-list", "--max-count=20", drawn, "--", path).split()
    later = git("rev-list", "--reverse", f"{drawn}..HEAD", "--", path).split()
    base = next((c for c in [drawn] + earlier + later if line_at(c, path, number) == old), None)
    if base is None:
        return drawn_time, drawn_time
    # A line read at the table's own commit is current
    if git("rev-parse", base).strip() == git("rev-parse", "HEAD").strip():
        return drawn_time, None
    last = git("blame", "--reverse", "--porcelain", "-L", f"{number},{number}", f"{base}..HEAD", "--", path).split()
    if last and last[0] == git("rev-parse", "HEAD").strip():
        return drawn_time, None
    return drawn_time, int(git("log", "-1", "--format=%ct", last[0])) if last else drawn_time


def share_of(unit, path):
    return next((name for name, pattern in SHARES if fnmatch.fnmatch(path, pattern)), unit)


def fill(text, target, units, dry_run):
    """Rows needed in each share of the units named: one for each row whose
    line has changed since its draw and that no later draw in the share has
    replaced, and at least enough for target rows that are current and killed
    or not yet run."""
    changed = git("status", "--porcelain", "--", "rtl", str(TABLE.relative_to(ROOT)))
    if changed.strip():
        print("fill needs the RTL and the table committed:\n" + changed)
        return None
    versions = []
    for commit in git("log", "--format=%H", "--reverse", "--", str(TABLE.relative_to(ROOT))).split():
        versions.append((commit, git("show", f"{commit}:{TABLE.relative_to(ROOT)}").splitlines()))
    shares = {}
    for row in (cells(line) for line in text if re.match(r"^\| M\d+ ", line)):
        if row[1] not in units:
            continue
        drawn, gone = row_history(row, versions)
        result = row[8] if len(row) > 8 else ""
        live = result == "" or result.startswith("killed")
        shares.setdefault((row[1], share_of(row[1], row[2].rsplit(":", 1)[0])), []).append((drawn, gone, live))
    for unit in units:
        shares.setdefault((unit, unit), [])
        for name, pattern in SHARES:
            if any(fnmatch.fnmatch(rel, pattern) for rel in unit_files(unit, lambda rel: True)):
                shares.setdefault((unit, name), [])

    needs = []
    for (unit, name), entries in sorted(shares.items()):
        current = sum(1 for _, gone, live in entries if gone is None and live)
        replaced = sorted(drawn for drawn, _, _ in entries)
        open_rows = 0
        for _, gone, live in sorted(e for e in entries if e[1] is not None):
            later = [d for d in replaced if d > gone]
            if later:
                replaced.remove(later[0])
            elif live:
                open_rows += 1
        count = max(open_rows, target - current)
        print(f"{name}: {current} current rows, {open_rows} to draw again, {max(0, count)} to add")
        if count > 0:
            needs.append((unit, name, count))

    for unit, name, count in needs:
        others = [pattern for share, pattern in SHARES if share != name]
        mine = [pattern for share, pattern in SHARES if share == name] or ["*"]

        def keep(rel, mine=mine, others=others):
            return any(fnmatch.fnmatch(rel, g) for g in mine) and not any(fnmatch.fnmatch(rel, g) for g in others)

        text, lines, _ = add_rows(text, count, [unit], keep)
        print("\n".join(lines))
    return text


def main():
    parser = argparse.ArgumentParser(description="Draw mutation lines into the mutation table")
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--fill", type=int, default=0, metavar="N", help="draw again the rows whose line has changed and bring every share of the units to N rows")
    parser.add_argument("--units", nargs="+", choices=list(UNIT_MAP), help="draw added rows only from these units")
    parser.add_argument("--only", nargs="+", default=["*"], metavar="GLOB", help="draw only from source files that match")
    parser.add_argument("--exclude", nargs="+", default=[], metavar="GLOB", help="leave out source files that match")
    parser.add_argument("--dry-run", action="store_true", help="print the rows and leave the table as it is")
    args = parser.parse_args()
    units = [u for u in UNIT_MAP if u in (args.units or DEFAULT_UNITS)]
    if args.units and not (args.add or args.fill):
        print("--units only applies to a draw with --add or --fill")
        return 2
    text = TABLE.read_text().splitlines() if TABLE.exists() else []
    rows = [k for k, line in enumerate(text) if re.match(r"^\| M\d+ ", line)]
    if rows and not (args.add or args.fill):
        print(f"{TABLE.relative_to(ROOT)} already holds {len(rows)} rows; use --add N to draw more")
        return 1

    if args.fill:
        text = fill(text, args.fill, units, args.dry_run)
        if text is None:
            return 1
        if not args.dry_run:
            TABLE.write_text("\n".join(text) + "\n")
        return 0

    def keep(rel):
        return any(fnmatch.fnmatch(rel, g) for g in args.only) and not any(fnmatch.fnmatch(rel, g) for g in args.exclude)

    new_text, lines, present = add_rows(text, args.add, units, keep)
    if args.dry_run:
        print("\n".join(lines))
    else:
        TABLE.write_text("\n".join(new_text) + "\n")
    missing = [u for u in units if u not in present]
    print(f"{len(lines)} rows drawn from {', '.join(present)}" + (f"; no RTL in {', '.join(missing)}" if missing else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
