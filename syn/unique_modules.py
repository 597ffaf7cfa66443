#!/usr/bin/env python3
# =============================================================================
# unique_modules.py : prefix a unit netlist's submodules with the unit
# =============================================================================
import pathlib
import re
import sys

DECLARATION = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.MULTILINE)
INSTANCE = re.compile(r"^(\s+)(\\\S+|\w+)(\s+\\?\S+\s*\()", re.MULTILINE)


def main(argv):
    if len(argv) != 4:
        print("usage: unique_modules.py UNIT NETLIST OUTPUT", file=sys.stderr)
        return 2
    unit, source, target = argv[1], pathlib.Path(argv[2]), pathlib.Path(argv[3])
    text = source.read_text()

    declared = [name for name in DECLARATION.findall(text)]
    if unit not in declared:
        print(f"FAIL {unit}: module not found in {source}")
        return 1

    # Escaped names keep their backslash and the space that ends them.
    renamed = {}
    for name in declared:
        if name != unit:
            bare = name[1:] if name.startswith("\\") else name
            renamed[name] = f"\\{unit}__{bare}"

    def declaration(match):
        name = match.group(1)
        return match.group(0).replace(name, renamed[name] + " ", 1) if name in renamed else match.group(0)

    def instance(match):
        name = match.group(2)
        if name not in renamed:
            return match.group(0)
        return match.group(1) + renamed[name] + " " + match.group(3).lstrip()

    text = DECLARATION.sub(declaration, text)
    text = INSTANCE.sub(instance, text)
    target.write_text(text)
    print(f"{unit}: {len(renamed)} submodules renamed")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
