#!/usr/bin/env python3
# =============================================================================
# signed_select.py : selects of signed typedefs that synthesis widens wrongly
# =============================================================================
# slang types a bit, part or element select of a variable of a named signed
# type as signed, and Yosys read_slang then sign-extends it where Verilator
# zero-extends it as the language says. Every such select is listed unless it
# sits where its sign cannot reach the value, such as under $unsigned(),
# $signed(), a same-width target or a concatenation.
import json
import re
import sys

# Parents under which the sign of a select is lost
SIGN_FREE_CALLS = {"$signed", "$unsigned", "$bits", "$clog2", "$countones", "$onehot", "$onehot0", "$isunknown"}
SIGN_FREE_BINARY = {
    "Equality",
    "Inequality",
    "CaseEquality",
    "CaseInequality",
    "WildcardEquality",
    "WildcardInequality",
    "LogicalAnd",
    "LogicalOr",
    "LogicalImplication",
    "LogicalEquivalence",
}
SIGN_FREE_UNARY = {
    "LogicalNot",
    "BitwiseAnd",
    "BitwiseOr",
    "BitwiseXor",
    "BitwiseNand",
    "BitwiseNor",
    "BitwiseXnor",
}
SIGNED_UNNAMED = re.compile(r"^(logic|bit|reg) signed(\[\d+:\d+\])*$")
ALIAS = re.compile(r"^(\d+) \S+$")


def width(type_name):
    if not re.match(r"^(logic|bit|reg)( signed)?(\[\d+:\d+\])*$", type_name):
        return None
    bits = 1
    for left, right in re.findall(r"\[(\d+):(\d+)\]", type_name):
        bits *= abs(int(left) - int(right)) + 1
    return bits


def collect_aliases(node, aliases):
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            if item.get("kind") == "TypeAlias" and "addr" in item:
                aliases[str(item["addr"])] = item.get("target", "")
            stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)


def resolve(type_name, aliases):
    for _ in range(16):
        match = ALIAS.match(type_name)
        if not match or match.group(1) not in aliases:
            return type_name
        type_name = aliases[match.group(1)]
    return type_name


def wrongly_signed(node, aliases):
    if not SIGNED_UNNAMED.match(node.get("type", "")):
        return False
    if node["kind"] == "RangeSelect":
        return True
    base = resolve(node.get("value", {}).get("type", ""), aliases)
    return "$[" not in base and "$queue" not in base


def sign_free(node, parent, role):
    kind = parent.get("kind")
    if role == "left" and kind == "Assignment":
        return True
    if kind == "Assignment" and role == "right":
        return True
    if kind in ("Concatenation", "Replication"):
        return True
    if kind == "Call":
        name = parent.get("subroutine", "")
        return name in SIGN_FREE_CALLS or not name.startswith("$")
    if kind == "Conversion":
        return width(parent.get("type", "")) == width(node["type"])
    if kind == "BinaryOp":
        return parent.get("op") in SIGN_FREE_BINARY
    if kind == "UnaryOp":
        return parent.get("op") in SIGN_FREE_UNARY
    if kind == "ConditionalOp":
        return role == "conditions"
    if kind in ("Conditional", "ConditionalStatement", "WhileLoop", "DoWhileLoop", "ImmediateAssertion"):
        return True
    if kind in ("ElementSelect", "RangeSelect", "MemberAccess"):
        return role == "value"
    return False


def find(tree):
    aliases = {}
    collect_aliases(tree, aliases)
    hits = set()
    stack = [(tree, None, None)]
    while stack:
        node, parent, role = stack.pop()
        if isinstance(node, list):
            stack.extend((item, parent, role) for item in node)
            continue
        if not isinstance(node, dict):
            continue
        kind = node.get("kind")
        if kind in ("RangeSelect", "ElementSelect") and parent is not None and wrongly_signed(node, aliases):
            if not sign_free(node, parent, role):
                hits.add(
                    (
                        node.get("source_file_start", "?"),
                        int(node.get("source_line_start", 0)),
                        int(node.get("source_column_start", 0)),
                        int(node.get("source_column_end", 0)),
                    )
                )
        here = node if kind else parent
        for key, value in node.items():
            stack.append((value, here, key if kind else role))
    return hits


def main():
    if len(sys.argv) < 2:
        print("FAIL signed_select: usage signed_select.py AST.json ...")
        return 1
    hits = set()
    for path in sys.argv[1:]:
        try:
            with open(path) as handle:
                tree = json.load(handle)
        except (OSError, ValueError) as error:
            print(f"FAIL signed_select: cannot read {path}: {error}")
            return 1
        if not tree.get("design", {}).get("members"):
            print(f"FAIL signed_select: {path} holds no elaborated design")
            return 1
        hits |= find(tree)
    for file_name, line, first, last in sorted(hits):
        text = ""
        try:
            with open(file_name) as handle:
                text = handle.read().splitlines()[line - 1][first - 1 : last - 1]
        except (OSError, IndexError):
            pass
        print(f"{file_name}:{line}:{first}: signed select widened: {text}")
    if hits:
        print(f"FAIL signed_select: {len(hits)} selects need $unsigned() or $signed()")
        return 1
    print("PASS signed_select")
    return 0


if __name__ == "__main__":
    sys.exit(main())
