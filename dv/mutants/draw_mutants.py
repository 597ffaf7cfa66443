#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw RTL lines and faults for mutation testing
# =============================================================================
import argparse
import pathlib
import random
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.md"

UNITS = ["intake", "guard", "interp", "dpd", "regs", "common", "tr", "align", "regress", "solver", "adapt"]
TOTAL = 30
SEED = 20261220

# Test that each unit's rows run against
UNIT_TESTS = {
    "intake": "dv/unit/intake/run.sh",
    "guard": "dv/unit/guard/run.sh",
    "interp": "dv/unit/interp/run.sh",
    "dpd": "dv/unit/dpd/run.sh",
    "regs": "dv/unit/regs/run.sh",
    "tr": "dv/unit/tr/run.sh",
    "align": "dv/unit/align/run.sh",
    "regress": "dv/unit/regress/run.sh",
    "solver": "dv/unit/solver/run.sh",
    "adapt": "dv/unit/adapt/run.sh",
}

# Shared blocks are caught by the unit that uses them
COMMON_TESTS = {
    "tdv_isqrt.sv": "dv/unit/dpd/run.sh",
    "tdv_div.sv": "dv/unit/interp/run.sh",
    "tdv_ram_1p.sv": "dv/unit/intake/run.sh",
    "tdv_pkg.sv": "dv/unit/guard/run.sh",
}

# -----------------------------------------------------------------------------
# Line filters
# -----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|input|output|inout|localparam|parameter|typedef|"
    r"module|endmodule|package|endpackage|import|function|endfunction|task|endtask|genvar|"
    r"struct|enum|generate|endgenerate|always_ff|always_comb|always_latch|always|begin|end|"
    r"else|endcase|default|unique|priority|case|initial|final)\b"
)
TYPED_DECLARATION = re.compile(r"^\w+(::\w+)?\s+(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*[,;]$")
ENUM_ITEM = re.compile(r"^[A-Z][A-Z0-9_]*\s*=\s*[^;]*,?$")
VERIFICATION = re.compile(
    r"assert|assume|cover|property|\|->|\|=>|\$past|\$rose|\$fell|\$stable|\$isunknown|"
    r"disable iff|\$error|\$fatal|\$display|\$info|\$warning|`"
)
CONTROL_NAME = re.compile(
    r"state|valid|ready|_en\b|_en_|enable|count|cnt|ptr|pointer|pending|busy|done|start|req|"
    r"lock|timeout|last|full|empty|fill|drain|phase|slot|marker|mode|stall|wait|flag|sel\b|"
    r"grant|ack|err|irq|status|addr|index|idx|rst|level|head|tail|owner|active|switch|evt|"
    r"psel|penable|pready|pslverr|turn|credit|first|wrap|arm|close|clear|hold|run\b|stop|hit|"
    r"mask|zero_r|zero_nxt|kill|abort",
    re.IGNORECASE,
)
ASSIGNMENT = re.compile(r"^(assign\s+)?([\w\.\[\]\s:+\-\{\},']+?)\s*(<=|=)(?!=)\s*(.+);$")


def expression_region(text):
    """Span of a line that holds an expression, never an assignment operator."""
    condition = re.match(r"^(end\s+)?(else\s+)?(if|while)\s*\(", text)
    if condition:
        start = condition.end() - 1
        depth = 0
        for pos in range(start, len(text)):
            if text[pos] == "(":
                depth += 1
            elif text[pos] == ")":
                depth -= 1
                if depth == 0:
                    return start + 1, pos
        return None
    match = ASSIGNMENT.match(text)
    if match:
        return match.start(4), match.end(4)
    return None


def classify(text):
    if re.match(r"^(end\s+)?(else\s+)?(if|while)\b", text) or re.match(r"^\w+\s*:", text):
        return "control"
    match = ASSIGNMENT.match(text)
    if match and CONTROL_NAME.search(match.group(2)):
        return "control"
    return "datapath"


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
def _swap_pair(pattern, table):
    def apply(expr, rng):
        hits = [h for h in re.finditer(pattern, expr) if _keeps_width(expr, h.start(1), h.end(1))]
        if not hits:
            return None
        hit = rng.choice(hits)
        return expr[: hit.start(1)] + table[hit.group(1)] + expr[hit.end(1) :]

    return apply


def _invert(expr, rng):
    return f"!({expr})"


def _width_spans(expr):
    """Spans whose text sets a width: range selects [a:b] and cast widths W'(...)."""
    spans = []
    stack = []
    for pos, char in enumerate(expr):
        if char == "[":
            stack.append(pos)
        elif char == "]" and stack:
            start = stack.pop()
            inner = expr[start + 1 : pos]
            if re.search(r"(?<![+\-]):", inner) or re.search(r"[+\-]:", inner):
                spans.append((start, pos))
    for cast in re.finditer(r"'\(", expr):
        stop = cast.start()
        if stop > 0 and expr[stop - 1] == ")":
            depth = 0
            for pos in range(stop - 1, -1, -1):
                depth += {")": 1, "(": -1}.get(expr[pos], 0)
                if depth == 0:
                    spans.append((pos, stop))
                    break
        else:
            word = re.search(r"\w*$", expr[:stop])
            spans.append((word.start(), stop))
    return spans


def _keeps_width(expr, start, stop):
    return all(stop <= a or start > b for a, b in _width_spans(expr))


def _const(expr, rng):
    hits = list(re.finditer(r"(?<![\w'.])(\d+'[dh])?(\d+)\b(?!')", expr))
    hits = [h for h in hits if not expr[h.end() :].lstrip().startswith("'")]
    hits = [h for h in hits if _keeps_width(expr, h.start(), h.end())]
    if not hits:
        return None
    hit = rng.choice(hits)
    value = int(hit.group(2), 16 if hit.group(1) and hit.group(1).endswith("h") else 10)
    new = value - 1 if value > 0 and rng.random() < 0.5 else value + 1
    if hit.group(1) and hit.group(1).endswith("h"):
        digits = format(new, "x")
    else:
        digits = str(new)
    return expr[: hit.start(2)] + digits + expr[hit.end(2) :]


# Declared widths of the file being drawn, set by candidates()
DECLARED = {}
DECLARATION_NAME = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(logic|bit|wire|reg)\s+(?:signed\s+)?"
    r"((?:\[[^\]]*\]\s*)*)(\w+)\s*((?:\[[^\]]*\]\s*)*)[,;=]?"
)
LOGICAL = re.compile(r"^[\w\s\.\[\]!&|=<>()']+$")


def declared_widths(text):
    """Name to (packed dims, unpacked dims) for plain logic, bit, wire and reg."""
    widths = {}
    for line in text.splitlines():
        match = DECLARATION_NAME.match(line.split("//")[0])
        if match:
            widths[match.group(3)] = (match.group(2).count("["), match.group(4).count("["))
    return widths


def _one_bit(expr):
    """True only when the expression is known to be exactly one bit wide."""
    expr = expr.strip()
    if re.fullmatch(r"1'b[01]", expr):
        return True
    select = re.fullmatch(r"(\w+)((?:\[[^\]:]*\])*)", expr)
    if select:
        dims = DECLARED.get(select.group(1))
        return dims is not None and select.group(2).count("[") == sum(dims)
    # Logical and relational results are one bit, given no bitwise or
    # arithmetic operator at the top
    if LOGICAL.match(expr) and re.search(r"&&|\|\||==|!=|^!", expr):
        return not re.search(r"(?<![&|])[&|](?![&|])", expr)
    return False


def _stuck(expr, rng):
    # A constant bit flips instead. The OR is drawn only on one-bit values,
    # because on a wider operand it widens nothing but breaks width-clean builds.
    if expr in ("1'b0", "1'b1"):
        return "1'b1" if expr == "1'b0" else "1'b0"
    if re.search(r"'0|'1|state|mode|\b[A-Z][A-Z0-9_]*\b", expr) or not _one_bit(expr):
        return None
    return f"({expr}) | 1'b1"


def _swap_ternary(expr, rng):
    match = re.match(r"^(.*\?\s*)([^?:]+?)(\s*:\s*)([^?:]+)$", expr)
    if not match:
        return None
    return match.group(1) + match.group(4).strip() + match.group(3) + match.group(2).strip()


def _swap_minus(expr, rng):
    match = re.search(r"([\w\.\[\]]+)\s+-\s+([\w\.\[\]]+)", expr)
    if not match or match.group(1) == match.group(2):
        return None
    if not _keeps_width(expr, match.start(), match.end()):
        return None
    return expr[: match.start()] + f"{match.group(2)} - {match.group(1)}" + expr[match.end() :]


OPERATORS = [
    ("invert condition", "condition", _invert),
    ("swap == and !=", "any", _swap_pair(r"(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("swap < and <=", "any", _swap_pair(r"(?<![<>=!])(<=|<)(?![<=])", {"<": "<=", "<=": "<"})),
    ("swap > and >=", "any", _swap_pair(r"(?<![<>=\-|])(>=|>)(?![>=])", {">": ">=", ">=": ">"})),
    ("swap + and -", "any", _swap_pair(r"(?<=[\w\)\]])\s*([+\-])\s*(?=[\w\(\{])", {"+": "-", "-": "+"})),
    ("swap && and ||", "any", _swap_pair(r"(&&|\|\|)", {"&&": "||", "||": "&&"})),
    ("swap & and |", "any", _swap_pair(r"(?<![&|])([&|])(?![&|])(?=\s)", {"&": "|", "|": "&"})),
    ("constant off by one", "any", _const),
    ("stuck bit", "assignment", _stuck),
    ("swap operands", "any", _swap_ternary),
    ("swap operands", "any", _swap_minus),
]


def mutate(text, rng):
    """One fault for a line, or None when no operator fits."""
    region = expression_region(text)
    if region is None:
        return None
    start, stop = region
    expr = text[start:stop]
    kind = "condition" if re.match(r"^(end\s+)?(else\s+)?(if|while)\b", text) else "assignment"
    if re.search(r"state|mode", text):
        kind = "condition" if kind == "condition" else "enum"
    choices = [op for op in OPERATORS if op[1] in ("any", kind)]
    rng.shuffle(choices)
    for name, _, apply in choices:
        new = apply(expr, rng)
        if new is not None and new != expr:
            return name, text[:start] + new + text[stop:]
    return None


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def candidates(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        in_property = False
        in_checks = False
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            text = raw.split("//")[0].strip()
            # Assertion-only code is not taped out
            if text.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            elif in_checks and text.startswith("`endif"):
                in_checks = False
            if in_checks:
                continue
            if in_property:
                in_property = not text.endswith(";")
                continue
            if not text or text.startswith(("/*", "*", ".", "(", ")")):
                continue
            if VERIFICATION.search(text):
                in_property = not text.endswith(";")
                continue
            if DECLARATION.match(text) and not re.match(r"^(end\s+)?else\s+if\b", text):
                continue
            if TYPED_DECLARATION.match(text) or ENUM_ITEM.match(text):
                continue
            if text != raw.strip():
                continue  # a trailing comment keeps the line out of the table
            if expression_region(text) is None:
                continue
            rel = path.relative_to(ROOT).as_posix()
            rows.append(f"{unit}\t{rel}\t{number}\t{classify(text)}\t{text}")
    return rows


def shuffled(lines, source):
    """Order the lines with shuf and the fixed random source."""
    if not lines:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
HEADER = """# Mutation Table

Every row below is a deliberate test bug: a one-line fault that is applied to a
copy of the RTL under the build folder, never to the product sources. Each copy
is run against the test named in its row, which must fail for the mutant to
count as killed. A mutant that does not build is not a kill.

The lines were drawn once with `shuf` and a fixed random source by
`dv/mutants/draw_mutants.py`, half in control logic (state, handshakes,
counters and enables) and half in the datapath, spread across the units. A
line counts as control when it is a condition or a case item, or when the
signal it assigns is named for state, a handshake, a count or an enable. Each
fault comes from a fixed list of operators. The table is committed before any
mutant is run. A row leaves the table only if it does not build or its line is
gone, and later draws only add rows. `dv/mutants/run_mutants.sh` runs the rows
of the units whose own tests pass (for example `make mutants UNITS="dpd
interp"`).

The mutants are listed in the following table.

| Id | Unit | Line | Class | Operator | Old text | New text | Test | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
"""


def cell(text):
    return "`" + text.replace("|", "\\|") + "`"


def existing_rows():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if re.match(r"^\| M\d+ ", line):
            rows.append(line)
    return rows


def test_for(unit, rel):
    if unit == "common":
        return COMMON_TESTS.get(pathlib.Path(rel).name, UNIT_TESTS["intake"])
    return UNIT_TESTS[unit]


def draw(count, seed, taken, quota, units):
    present = [u for u in units if list((ROOT / "rtl" / u).glob("*.sv"))]
    pools = {}
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 20))
        source.flush()
        for unit in present:
            lines = [
                r
                for r in candidates(unit)
                if tuple(r.split("\t")[1:3]) not in taken and tuple(r.split("\t")[1::3]) not in taken
            ]
            for cls in ("control", "datapath"):
                pools[(unit, cls)] = shuffled([r for r in lines if r.split("\t")[3] == cls], source.name)

    # Alternate classes, then units, so both halves spread over every unit
    picked = []
    rng = random.Random(seed)
    for cls in ("control", "datapath"):
        turn = 0
        while quota[cls] > 0 and any(pools[(u, cls)] for u in present):
            unit = present[turn % len(present)]
            turn += 1
            while pools[(unit, cls)]:
                unit_name, rel, number, _, text = pools[(unit, cls)].pop(0).split("\t")
                DECLARED.clear()
                DECLARED.update(declared_widths((ROOT / rel).read_text()))
                fault = mutate(text, rng)
                if fault is None:
                    continue
                picked.append((unit_name, rel, int(number), cls, fault[0], text, fault[1]))
                quota[cls] -= 1
                break
    return present, picked


def row_cells(line):
    return [c.strip() for c in re.split(r"(?<!\\)\|", line.strip())[1:-1]]


def main():
    parser = argparse.ArgumentParser(description="Draw mutation lines into the mutation table")
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--units", nargs="+", choices=UNITS, help="draw added rows only from these units")
    args = parser.parse_args()
    units = [u for u in UNITS if u in (args.units or UNITS)]
    if args.units and not args.add:
        print("--units only applies to a draw with --add")
        return 2

    rows = existing_rows()
    if rows and not args.add:
        print(f"{TABLE.relative_to(ROOT)} already holds {len(rows)} rows; use --add N to draw more")
        return 1

    # Drawn lines stay out of later draws, found by location or by their text
    taken = set()
    classes = {"control": 0, "datapath": 0}
    for row in rows:
        cells = row_cells(row)
        rel, number = cells[2].rsplit(":", 1)
        taken.add((rel, number))
        taken.add((rel, cells[5].strip("`").replace("\\|", "|")))
        classes[cells[3]] = classes.get(cells[3], 0) + 1

    # New rows bring the whole table back towards half control
    count = args.add if rows else TOTAL
    total = len(rows) + count
    control = min(count, max(0, total // 2 - classes["control"]))
    quota = {"control": control, "datapath": count - control}
    present, picked = draw(count, SEED + len(rows), taken, quota, units)

    first = max((int(row_cells(r)[0][1:]) for r in rows), default=0) + 1
    lines = []
    for k, (unit, rel, number, cls, op, old, new) in enumerate(picked, first):
        lines.append(
            f"| M{k:02d} | {unit} | {rel}:{number} | {cls} | {op.replace('|', chr(92) + '|')} | "
            f"{cell(old)} | {cell(new)} | {test_for(unit, rel)} |  |"
        )

    # Rows are appended after the last one, and every other line is kept as it is
    if rows:
        text = TABLE.read_text().splitlines()
        last = max(k for k, line in enumerate(text) if re.match(r"^\| M\d+ ", line))
        text[last + 1 : last + 1] = lines
        TABLE.write_text("\n".join(text) + "\n")
    else:
        TABLE.write_text(HEADER + "\n".join(lines) + "\n")
    missing = [u for u in units if u not in present]
    print(f"{len(picked)} rows drawn from {', '.join(present)}" + (f"; no RTL in {', '.join(missing)}" if missing else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
