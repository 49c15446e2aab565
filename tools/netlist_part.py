#!/usr/bin/env python3
# ============================================================================
# netlist_part.py : one module of a netlist with what it holds
# ============================================================================
"""Writes a module of a structural netlist with every module below it.

Arguments: netlist, module, output file, then the names that stay outside
(units proved on their own and black boxes). Their instances are kept, and
the names among them that the written modules hold are printed, one a line.
"""

import re
import sys

MODULE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(?:#\(|\\?\S+\s*\()")


def read_modules(path):
    """Maps each module name to its lines."""
    modules = {}
    name = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    modules[name] = [line]
                continue
            modules[name].append(line)
            if line.strip().startswith("endmodule"):
                name = None
    return modules


def instances(lines, names):
    """Names of modules or boxes that these lines place."""
    found = set()
    for line in lines:
        match = INSTANCE.match(line)
        if match and match.group(1) in names:
            found.add(match.group(1))
    return found


def main():
    netlist, top, output = sys.argv[1:4]
    outside = set(sys.argv[4:]) - {top}
    modules = read_modules(netlist)
    if top not in modules:
        print(f"netlist_part: no module {top} in {netlist}", file=sys.stderr)
        return 1

    # Walk down from the top, stopping at the names that stay outside
    known = set(modules) | outside
    written = []
    held = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in written:
            continue
        written.append(name)
        for child in instances(modules[name], known):
            if child in outside:
                held.add(child)
            elif child in modules and child not in written:
                pending.append(child)

    with open(output, "w", encoding="utf-8") as handle:
        for name in written:
            handle.writelines(modules[name])
    for name in sorted(held):
        print(name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
