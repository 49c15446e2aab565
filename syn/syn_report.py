#!/usr/bin/env python3
# ============================================================================
# syn_report.py : area, flops, macros and worst paths of synthesis
# ============================================================================
"""Summary of synthesis folders; FOLDER:N counts a lane N times.

With --units, one table of the worst slack of units synthesized alone, which
fails on a negative slack or a missing report.
"""

import argparse
import re
import sys
from pathlib import Path

RESULT_KEYS = ("cells", "registers", "area", "worst slack")
SECTION = re.compile(r"^=== (\S+) ===$")
CELL_ROW = re.compile(r"^\s*(\d+)\s+([0-9.]+)\s+(\S+)$")
PORT_ROW = re.compile(r"^\s*(\d+)\s+-\s+(ports|port bits|submodules)$")
SUBMODULE_ROW = re.compile(r"^\s*(\d+)\s+-\s+(\S+)$")
HIERARCHY = "design hierarchy"
AREA_NOTE = re.compile(r"^\s*(Chip area for (top )?module |of which used for sequential elements)")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
ESTIMATE = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)$")

# ASAP7 standard cells end in this suffix, the project's modules (black
# boxes) begin with its prefix, and any other leaf cell is a macro
STD_SUFFIX = re.compile(r"_ASAP7_75t_[RLS]$")
PROJECT_MODULE = re.compile(r"^bxb_")
FLOP = re.compile(r"^(DFF|SDF)")
LATCH = re.compile(r"^(DHL|DLL)")

# Clock gate cell and the one-input cells that a clock may pass through
CLOCK_GATE = re.compile(r"^ICGx\d+_ASAP7_75t_R$")
CLOCK_BUFFER = re.compile(r"^(BUF|INV|HB\d)\w*_ASAP7_75t_[RLS]$")
FLOP_CLOCK_PIN = "CLK"
NETLIST_TOKEN = re.compile(
    r"\s*(?:(/\*.*?\*/)|(//[^\n]*)|(\\\S+)|([A-Za-z_][A-Za-z0-9_$]*)"
    r"|(\d+'[bBhHdDoO][0-9a-fA-FxXzZ_]+)|(\d+)|([()\[\]{},;.:=#]))",
    re.S,
)


class ReportError(Exception):
    pass


def read_results(path):
    values = {}
    for line in path.read_text().splitlines():
        for key in RESULT_KEYS:
            if line.startswith(key + " "):
                values[key] = line[len(key) + 1 :].strip()
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return values


def read_cells(path):
    modules = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        header = SECTION.match(line) or re.match(r"^=== (design hierarchy) ===$", line)
        if header:
            current = {"cells": None, "area": None, "leaves": {}}
            modules[header.group(1)] = current
            continue
        if current is None:
            raise ReportError(f"{path}:{number}: line before the first module")
        if PORT_ROW.match(line) or AREA_NOTE.match(line) or SUBMODULE_ROW.match(line):
            continue
        row = CELL_ROW.match(line)
        if not row:
            raise ReportError(f"{path}:{number}: unread line: {line.strip()}")
        count, area, name = int(row.group(1)), float(row.group(2)), row.group(3)
        if name == "cells":
            current["cells"], current["area"] = count, area
        else:
            current["leaves"][name] = count
    if not modules:
        raise ReportError(f"{path}: no module")
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"{path}: module {name} has no total row")
    # The flat totals of a hierarchical report repeat results.rpt
    modules.pop(HIERARCHY, None)
    return modules


def read_paths(path, run):
    paths = []
    pending = None
    for line in path.read_text().splitlines():
        end = ENDPOINT.match(line)
        if end:
            pending = {"end": end.group(1), "slack": float(end.group(2)), "run": run}
            continue
        start = STARTPOINT.match(line)
        if start and pending is not None:
            pending["start"] = start.group(1)
            paths.append(pending)
            pending = None
    if pending is not None:
        raise ReportError(f"{path}: endpoint {pending['end']} without a startpoint")
    return paths


def read_estimate(path):
    slacks = [float(match.group(3)) for match in map(ESTIMATE.match, path.read_text().splitlines()) if match]
    if not slacks:
        raise ReportError(f"{path}: no estimated path")
    return min(slacks)


# ============================================================================
# Netlist
# ============================================================================
def tokenize(text, path):
    tokens = []
    position = 0
    line = 1
    end = len(text)
    while position < end:
        match = NETLIST_TOKEN.match(text, position)
        if not match or match.end() == position:
            rest = text[position:].lstrip()
            if not rest:
                break
            line += text.count("\n", position, end - len(rest))
            raise ReportError(f"{path}:{line}: unread netlist text: {rest[:40]!r}")
        line_here = line + text.count("\n", position, match.start(match.lastindex))
        line += text.count("\n", position, match.end())
        position = match.end()
        kind = match.lastindex
        if kind in (1, 2):
            continue
        # Escaped names keep their backslash, which marks them as names
        tokens.append((match.group(kind), line_here))
    return tokens


class TokenStream:
    def __init__(self, tokens, path):
        self.tokens = tokens
        self.index = 0
        self.path = path

    def peek(self):
        if self.index >= len(self.tokens):
            return None
        return self.tokens[self.index][0]

    def take(self, expected=None):
        if self.index >= len(self.tokens):
            raise ReportError(f"{self.path}: netlist ends early")
        value, line = self.tokens[self.index]
        if expected is not None and value != expected:
            raise ReportError(f"{self.path}:{line}: expected {expected!r}, read {value!r}")
        self.index += 1
        return value

    def line(self):
        if self.index >= len(self.tokens):
            return "end"
        return self.tokens[self.index][1]


def parse_range(stream):
    """Reads [msb:lsb] and returns the bit indices, msb first."""
    stream.take("[")
    msb = int(stream.take())
    lsb = msb
    if stream.peek() == ":":
        stream.take(":")
        lsb = int(stream.take())
    stream.take("]")
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def parse_bits(stream, widths):
    """Reads a connection expression and returns its bits, msb first."""
    token = stream.peek()
    if token == "{":
        stream.take("{")
        bits = []
        while True:
            bits.extend(parse_bits(stream, widths))
            if stream.peek() == ",":
                stream.take(",")
                continue
            stream.take("}")
            return bits
    value = stream.take()
    if "'" in value:
        size, _, digits = value.partition("'")
        return [("const", value)] * int(size)
    if not value.startswith("\\") and not re.match(r"^[A-Za-z_][A-Za-z0-9_$]*$", value):
        raise ReportError(f"{stream.path}:{stream.line()}: unread connection {value!r}")
    if stream.peek() == "[":
        return [(value, bit) for bit in parse_range(stream)]
    if value in widths and widths[value] is not None:
        return [(value, bit) for bit in widths[value]]
    return [(value, None)]


def parse_netlist(path):
    tokens = tokenize(path.read_text(), path)
    stream = TokenStream(tokens, path)
    modules = {}
    while stream.peek() is not None:
        stream.take("module")
        name = stream.take()
        ports = []
        if stream.peek() == "(":
            stream.take("(")
            while stream.peek() != ")":
                ports.append(stream.take())
                if stream.peek() == ",":
                    stream.take(",")
            stream.take(")")
        stream.take(";")
        module = {"ports": ports, "widths": {}, "instances": [], "assigns": []}
        widths = module["widths"]
        while True:
            keyword = stream.peek()
            if keyword == "endmodule":
                stream.take()
                break
            if keyword in ("input", "output", "inout", "wire"):
                stream.take()
                bits = parse_range(stream) if stream.peek() == "[" else None
                while True:
                    widths[stream.take()] = bits
                    if stream.peek() == ",":
                        stream.take(",")
                        continue
                    stream.take(";")
                    break
                continue
            if keyword == "assign":
                stream.take()
                left = parse_bits(stream, widths)
                stream.take("=")
                right = parse_bits(stream, widths)
                stream.take(";")
                if len(left) != len(right):
                    raise ReportError(f"{path}:{stream.line()}: assignment of unequal widths")
                module["assigns"].extend(zip(left, right))
                continue
            cell = stream.take()
            if not re.match(r"^\\?[A-Za-z_][A-Za-z0-9_$]*$", cell):
                raise ReportError(f"{path}:{stream.line()}: unread statement at {cell!r}")
            # Parameters of a black box instance are constants
            if stream.peek() == "#":
                stream.take("#")
                stream.take("(")
                while stream.peek() != ")":
                    stream.take(".")
                    stream.take()
                    stream.take("(")
                    parse_bits(stream, {})
                    stream.take(")")
                    if stream.peek() == ",":
                        stream.take(",")
                stream.take(")")
            instance = stream.take()
            stream.take("(")
            pins = {}
            while stream.peek() != ")":
                stream.take(".")
                pin = stream.take()
                stream.take("(")
                pins[pin] = parse_bits(stream, widths) if stream.peek() != ")" else []
                stream.take(")")
                if stream.peek() == ",":
                    stream.take(",")
            stream.take(")")
            stream.take(";")
            module["instances"].append((cell, instance, pins))
        modules[name] = module
    if not modules:
        raise ReportError(f"{path}: no module in the netlist")
    return modules


def port_bits(module, port):
    bits = module["widths"].get(port)
    if bits is None:
        return [(port, None)]
    return [(port, bit) for bit in bits]


def clock_gating(path, top, kept):
    """Flops and gated flops of the top and of each kept module below it."""
    modules = parse_netlist(path)
    if top not in modules:
        raise ReportError(f"{path}: no module {top}")

    # Flatten into global nets: a module net maps to its driver's net id
    parent = {}

    def find(net):
        while parent.get(net, net) != net:
            parent[net] = parent.get(parent[net], parent[net])
            net = parent[net]
        return net

    def join(first, second):
        first, second = find(first), find(second)
        if first != second:
            parent[second] = first

    flops = []  # (unit, clock net)
    drivers = {}  # net -> (kind, input net)

    def walk(name, scope, unit, depth):
        if depth > 64:
            raise ReportError(f"{path}: hierarchy deeper than 64 below {top}")
        module = modules[name]
        for left, right in module["assigns"]:
            if right[0] != "const":
                join((scope, right), (scope, left))
        for cell, instance, pins in module["instances"]:
            if cell in modules:
                child = f"{scope}/{instance}"
                child_module = modules[cell]
                for pin, bits in pins.items():
                    inner = port_bits(child_module, pin)
                    if len(inner) != len(bits):
                        raise ReportError(f"{path}: {scope}/{instance} pin {pin} width differs from its port")
                    for outer_bit, inner_bit in zip(bits, inner):
                        if outer_bit[0] != "const":
                            join((scope, outer_bit), (child, inner_bit))
                walk(cell, child, cell if cell in kept else unit, depth + 1)
                continue
            if FLOP.match(cell):
                clock = pins.get(FLOP_CLOCK_PIN)
                if not clock or len(clock) != 1:
                    raise ReportError(f"{path}: flop {scope}/{instance} without one clock pin")
                flops.append((unit, (scope, clock[0])))
            elif CLOCK_GATE.match(cell):
                gated, source = pins.get("GCLK"), pins.get("CLK")
                if not gated or not source or len(gated) != 1 or len(source) != 1:
                    raise ReportError(f"{path}: clock gate {scope}/{instance} without GCLK and CLK")
                drivers[(scope, gated[0])] = ("gate", (scope, source[0]))
            elif CLOCK_BUFFER.match(cell):
                outputs = pins.get("Y")
                inputs = pins.get("A")
                if outputs and inputs and len(outputs) == 1 and len(inputs) == 1:
                    drivers[(scope, outputs[0])] = ("buffer", (scope, inputs[0]))

    walk(top, top, top, 0)
    driver_of = {find(net): value for net, value in drivers.items()}

    def gated(net):
        seen = 0
        net = find(net)
        while net in driver_of and seen < 64:
            kind, source = driver_of[net]
            if kind == "gate":
                return True
            net = find(source)
            seen += 1
        return False

    counts = {}
    for unit, clock in flops:
        total, through_gate = counts.get(unit, (0, 0))
        counts[unit] = (total + 1, through_gate + int(gated(clock)))
    totals = (sum(total for total, _ in counts.values()), sum(g for _, g in counts.values()))
    counts[top] = totals
    return counts


def share(total, gated):
    return f"{100.0 * gated / total:5.1f}%" if total else "  n/a"


def leaf_counts(module, modules):
    flops = latches = 0
    macros = {}
    for name, count in module["leaves"].items():
        if name in modules or PROJECT_MODULE.match(name):
            continue
        if STD_SUFFIX.search(name):
            flops += count if FLOP.match(name) else 0
            latches += count if LATCH.match(name) else 0
        else:
            macros[name] = count
    return flops, latches, macros


def read_run(argument):
    folder, _, copies = argument.partition(":")
    folder = Path(folder)
    run = {"name": folder.name, "copies": int(copies or 1)}
    run["results"] = read_results(folder / "results.rpt")
    run["modules"] = read_cells(folder / "cells.rpt")
    run["paths"] = read_paths(folder / "timing.rpt", folder.name)
    run["estimate"] = read_estimate(folder / "estimate.rpt")
    kept = set(run["modules"]) - {folder.name}
    run["gating"] = clock_gating(folder / f"{folder.name}.v", folder.name, kept)
    if run["gating"][folder.name][0] != int(run["results"]["registers"]):
        raise ReportError(f"{folder}: netlist flops differ from the registers of results.rpt")
    return run


def report_units(folders):
    """Worst slack of each unit alone; fails on a negative or missing one."""
    print(f"{'Unit':<16} {'Cells':>9} {'Flops':>8} {'Gated':>8} {'Share':>6} {'Slack ps':>9}  Result")
    failed = []
    for folder in map(Path, folders):
        try:
            results = read_results(folder / "results.rpt")
            gating = clock_gating(folder / f"{folder.name}.v", folder.name, set())
        except (OSError, ValueError, ReportError) as error:
            print(f"{folder.name:<16} {'':>9} {'':>8} {'':>8} {'':>6} {'':>9}  missing ({error})")
            failed.append(folder.name)
            continue
        slack = float(results["worst slack"])
        total, through_gate = gating[folder.name]
        if total != int(results["registers"]):
            print(f"{folder.name:<16} netlist flops {total} differ from the {results['registers']} registers reported")
            failed.append(folder.name)
            continue
        verdict = "met" if slack >= 0 else "VIOLATED"
        if slack < 0:
            failed.append(folder.name)
        print(
            f"{folder.name:<16} {int(results['cells']):>9} {total:>8} {through_gate:>8} "
            f"{share(total, through_gate):>6} {slack:>9.1f}  {verdict}"
        )
    if failed:
        print(f"units failing alone: {' '.join(failed)}")
        return 1
    print("every unit meets the clock alone")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", metavar="FOLDER[:COPIES]")
    parser.add_argument("--paths", type=int, default=20)
    parser.add_argument("--units", action="store_true", help="slack table of units synthesized alone")
    args = parser.parse_args()

    if args.units:
        return report_units(args.runs)

    try:
        runs = [read_run(argument) for argument in args.runs]
    except (OSError, ValueError, ReportError) as error:
        print(f"syn_report: {error}", file=sys.stderr)
        return 1

    # Runs and kept modules
    print(
        f"{'Unit':<34} {'Copies':>6} {'Cells':>10} {'Flops':>9} {'Area um2':>11} "
        f"{'Slack ps':>9} {'Estimate':>9} {'Gated':>9} {'Share':>6}"
    )
    total = {"cells": 0, "flops": 0, "area": 0.0}
    for run in runs:
        results, copies = run["results"], run["copies"]
        cells, flops, area = int(results["cells"]), int(results["registers"]), float(results["area"])
        print(
            f"{run['name']:<34} {copies:>6} {cells * copies:>10} {flops * copies:>9} "
            f"{area * copies:>11.1f} {float(results['worst slack']):>9.1f} {run['estimate']:>9.1f} "
            f"{run['gating'][run['name']][1] * copies:>9} {share(*run['gating'][run['name']]):>6}"
        )
        total["cells"] += cells * copies
        total["flops"] += flops * copies
        total["area"] += area * copies
        if len(run["modules"]) > 1:
            for name, module in run["modules"].items():
                module_flops, _latches, _macros = leaf_counts(module, run["modules"])
                gate_total, gate_count = run["gating"].get(name, (0, 0))
                print(
                    f"  {name:<32} {'':>6} {module['cells']:>10} {module_flops:>9} {module['area']:>11.1f} "
                    f"{'':>9} {'':>9} {gate_count:>9} {share(gate_total, gate_count):>6}"
                )
    print(f"{'total':<34} {'':>6} {total['cells']:>10} {total['flops']:>9} {total['area']:>11.1f}")

    # Macros and latches
    print()
    print(f"{'Unit':<34} Macros and latches (per copy)")
    for run in runs:
        for name, module in run["modules"].items():
            _flops, latches, macros = leaf_counts(module, run["modules"])
            listed = [f"{count} {macro}" for macro, count in sorted(macros.items())]
            if latches:
                listed.insert(0, f"{latches} latches")
            if listed:
                print(f"{name:<34} {', '.join(listed)}")

    # Worst paths
    paths = sorted((path for run in runs for path in run["paths"]), key=lambda path: path["slack"])
    print()
    print(f"{'Slack ps':>9}  {'Unit':<20} Startpoint -> Endpoint")
    for path in paths[: args.paths]:
        print(f"{path['slack']:>9.1f}  {path['run']:<20} {path['start']} -> {path['end']}")
    if len(paths) < args.paths:
        print(f"only {len(paths)} paths were reported")
    return 0


if __name__ == "__main__":
    sys.exit(main())
