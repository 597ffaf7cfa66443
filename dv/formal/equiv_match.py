#!/usr/bin/env python3
# =============================================================================
# equiv_match.py : pair gold and gate ports, wrappers and registers
# =============================================================================
import json
import re
import sys
from collections import defaultdict


def load(path, top):
    design = json.load(open(path))["modules"]
    return design, design[top]


def fail(messages):
    for message in messages:
        print(f"MISMATCH {message}")
    sys.exit(2)


# -----------------------------------------------------------------------------
# Ports and wrapper instances
# -----------------------------------------------------------------------------
def port_table(module):
    return {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}


def compare_tables(gold, gate, label, differs):
    """Entries missing on either side, and those whose values differ."""
    problems = []
    for name in sorted(set(gold) | set(gate)):
        if name not in gate:
            problems.append(f"{label} {name} is missing in the gate")
        elif name not in gold:
            problems.append(f"{label} {name} is missing in the gold")
        elif gold[name] != gate[name]:
            problems.append(f"{label} {name} {differs(gold[name], gate[name])}")
    return problems


def compare_ports(gold, gate, where):
    return compare_tables(port_table(gold), port_table(gate), f"{where}: port",
                          lambda a, b: f"is {a} in the gold, {b} in the gate")


def wrappers(design, top, types):
    """Instances of the black-box wrappers, by path, with type and parameters."""
    found = {}
    for name, cell in design[top]["cells"].items():
        if cell["type"] in types:
            found[name] = (cell["type"], json.dumps(cell.get("parameters", {}), sort_keys=True))
    return found


def compare_wrappers(gold_design, gate_design, top, types):
    problems = []
    for kind in types:
        if kind in gold_design and kind in gate_design:
            problems += compare_ports(gold_design[kind], gate_design[kind], f"wrapper {kind}")
    gold_cells = wrappers(gold_design, top, types)
    gate_cells = wrappers(gate_design, top, types)
    problems += compare_tables(gold_cells, gate_cells, "wrapper instance",
                               lambda a, b: "differs in type or parameters")
    return problems, len(gold_cells)


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def state_names(module):
    """Public wire names that carry register outputs, with their widths, and
    the register bits with no public name."""
    flop_bits = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"] or "dlatch" in cell["type"]:
            flop_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    names = {}
    named_bits = set()
    for name, net in module["netnames"].items():
        if net.get("hide_name") or name in module["ports"]:
            continue
        if any(bit in flop_bits for bit in net["bits"]):
            names[name] = len(net["bits"])
            named_bits.update(net["bits"])
    return names, len(flop_bits), len(flop_bits - named_bits)


def split(name):
    return name.split(".")


def pair_by_suffix(gold_left, gate_left, gate_all):
    """Pair the names left over after the exact match by the longest path
    suffix that is unique on both sides and has the same width."""
    pairs = {}
    depth = max([len(split(name)) for name in list(gold_left) + list(gate_left)] or [0])
    for keep in range(depth, 0, -1):
        gold_keys = defaultdict(list)
        gate_keys = defaultdict(list)
        for name in gold_left:
            if name not in pairs and len(split(name)) >= keep:
                gold_keys[".".join(split(name)[-keep:])].append(name)
        taken = set(pairs.values())
        for name in gate_left:
            if name not in taken and len(split(name)) >= keep:
                gate_keys[".".join(split(name)[-keep:])].append(name)
        for key, gold_names in gold_keys.items():
            gate_names = gate_keys.get(key, [])
            if len(gold_names) != 1 or len(gate_names) != 1:
                continue
            gold_name, gate_name = gold_names[0], gate_names[0]
            if gold_left[gold_name] != gate_left[gate_name] or gold_name in gate_all:
                continue
            pairs[gold_name] = gate_name
    return pairs


def escape(name):
    return "\\" + name + " "


def identifier(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else escape(name)


def pair(top, gold_path, gate_path, bb_types, out):
    types = set(bb_types.split()) if bb_types.strip() else set()

    gold_design, _ = load(f"{gold_path}_pre.json", top)
    gate_design, _ = load(f"{gate_path}_pre.json", top)
    problems, instances = compare_wrappers(gold_design, gate_design, top, types)
    _, gold = load(f"{gold_path}.json", "gold")
    _, gate = load(f"{gate_path}.json", "gate")
    problems += compare_ports(gold, gate, top)
    if problems:
        fail(problems)

    gold_names, gold_flops, gold_hidden = state_names(gold)
    gate_names, gate_flops, gate_hidden = state_names(gate)

    # Same name and width first, then the unique path suffix
    exact = {n for n in gold_names if gate_names.get(n) == gold_names[n]}
    gold_left = {n: w for n, w in gold_names.items() if n not in exact}
    gate_left = {n: w for n, w in gate_names.items() if n not in exact}
    moved = pair_by_suffix(gold_left, gate_left, set(gate["netnames"]))
    gold_unmatched = sorted(n for n in gold_left if n not in moved)
    gate_unmatched = sorted(n for n in gate_left if n not in set(moved.values()))

    # Gate renames and the names equiv_make must leave alone
    with open(f"{out}/rename.ys", "w") as script:
        script.write("cd gate\n")
        for gold_name, gate_name in sorted(moved.items()):
            script.write(f"rename {escape(gate_name)} {escape(gold_name)}\n")
        script.write("cd\n")
    matched = exact | set(moved)
    ports = set(gold["ports"])
    with open(f"{out}/blacklist.txt", "w") as blacklist:
        renamed = {v: k for k, v in moved.items()}
        everything = set(gold["netnames"]) | {renamed.get(n, n) for n in gate["netnames"]}
        for name in sorted(everything - matched - ports):
            if not name.startswith("$"):
                blacklist.write(name + "\n")
    with open(f"{out}/match.txt", "w") as report:
        report.write(f"ports                    {len(ports)}\n")
        report.write(f"wrapper instances        {instances}\n")
        report.write(f"register bits gold       {gold_flops} ({gold_hidden} without a public name)\n")
        report.write(f"register bits gate       {gate_flops} ({gate_hidden} without a public name)\n")
        report.write(f"names matched exactly    {len(exact)}\n")
        report.write(f"names matched by suffix  {len(moved)}\n")
        for gold_name, gate_name in sorted(moved.items()):
            report.write(f"  moved    {gate_name} -> {gold_name}\n")
        report.write(f"names unmatched in gold  {len(gold_unmatched)}\n")
        for name in gold_unmatched:
            report.write(f"  gold     {name}\n")
        report.write(f"names unmatched in gate  {len(gate_unmatched)}\n")
        for name in gate_unmatched:
            report.write(f"  gate     {name}\n")



# -----------------------------------------------------------------------------
# Bounded run harness and its trace
# -----------------------------------------------------------------------------
def harness(miter_path, out):
    """Drive the miter from reset and flag any open point after the first
    cycle. Each open point has its own cmp_ output for the trace."""
    ports = json.load(open(miter_path))["modules"]["miter"]["ports"]
    inputs = [(name, len(port["bits"])) for name, port in ports.items() if port["direction"] == "input"]
    if "i_clk" not in dict(inputs) or "i_rst_n" not in dict(inputs) or "trigger" not in ports:
        print("the miter has no i_clk, i_rst_n or trigger")
        sys.exit(2)
    lines = ["module equiv_open ("]
    lines.append(",\n".join(f"    input logic [{width - 1}:0] {identifier(name)}" for name, width in inputs))
    lines += [");", "", "  logic trigger;", "", "  miter u_miter ("]
    connections = [f"      .{identifier(name)}({identifier(name)})" for name, _ in inputs]
    connections.append("      .trigger(trigger)")
    lines.append(",\n".join(connections))
    lines += [
        "  );",
        "",
        "  logic first = 1'b1;",
        "  always_ff @(posedge i_clk) first <= 1'b0;",
        "",
        "  always_comb begin",
        "    if (first) assume (!i_rst_n);",
        "    else same : assert (!trigger);",
        "  end",
        "",
        "endmodule",
    ]
    with open(out, "w") as file:
        file.write("\n".join(lines) + "\n")


def trace(path):
    """Open points that differ in the first failing cycle of the trace. A
    cmp_ output of the miter is high while its point agrees."""
    names, trigger, current = {}, None, {}
    scope = []
    steps = []
    for line in open(path):
        words = line.split()
        if not words:
            continue
        if words[0] == "$scope":
            scope.append(words[2])
        elif words[0] == "$upscope":
            scope.pop()
        elif words[0] == "$var" and "u_miter" in scope:
            # A dot in a name opens a scope in the trace
            name = ".".join(scope[scope.index("u_miter") + 1 :] + ["".join(words[4:-1])])
            name = name.replace("<", "[").replace(">", "]")
            if name.startswith("cmp_"):
                names[words[3]] = name[4:]
            elif name == "trigger":
                trigger = words[3]
        elif words[0].startswith("#"):
            steps.append((int(words[0][1:]), dict(current)))
        elif words[0][0] in "01" and len(words) == 1:
            current[words[0][1:]] = words[0][0]
        elif words[0][0] == "b" and len(words) == 2:
            current[words[1]] = words[0][1:]
    steps.append((None, dict(current)))
    # The values dumped after a time stamp belong to it
    for index in range(len(steps) - 1):
        time, values = steps[index][0], steps[index + 1][1]
        if values.get(trigger, "0").strip("0"):
            for key in sorted(names, key=names.get):
                if not values.get(key, "0").strip("0"):
                    print(f"differs {names[key]} at trace step {time // 10}")
            return
    print("differs (the trace has no failing cycle)")


def main():
    if sys.argv[1] == "harness":
        harness(sys.argv[2], sys.argv[3])
    elif sys.argv[1] == "trace":
        trace(sys.argv[2])
    else:
        pair(*sys.argv[1:6])


if __name__ == "__main__":
    main()
