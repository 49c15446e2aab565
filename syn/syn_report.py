#!/usr/bin/env python3
# ============================================================================
# syn_report.py : area, flops, macros and worst paths of synthesis
# ============================================================================
"""Summary of synthesis folders; FOLDER:N counts a lane N times."""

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
    return run


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", metavar="FOLDER[:COPIES]")
    parser.add_argument("--paths", type=int, default=20)
    args = parser.parse_args()

    try:
        runs = [read_run(argument) for argument in args.runs]
    except (OSError, ValueError, ReportError) as error:
        print(f"syn_report: {error}", file=sys.stderr)
        return 1

    # Runs and kept modules
    print(
        f"{'Unit':<34} {'Copies':>6} {'Cells':>10} {'Flops':>9} {'Area um2':>11} "
        f"{'Slack ps':>9} {'Estimate':>9}"
    )
    total = {"cells": 0, "flops": 0, "area": 0.0}
    for run in runs:
        results, copies = run["results"], run["copies"]
        cells, flops, area = int(results["cells"]), int(results["registers"]), float(results["area"])
        print(
            f"{run['name']:<34} {copies:>6} {cells * copies:>10} {flops * copies:>9} "
            f"{area * copies:>11.1f} {float(results['worst slack']):>9.1f} {run['estimate']:>9.1f}"
        )
        total["cells"] += cells * copies
        total["flops"] += flops * copies
        total["area"] += area * copies
        if len(run["modules"]) > 1:
            for name, module in run["modules"].items():
                module_flops, _latches, _macros = leaf_counts(module, run["modules"])
                print(f"  {name:<32} {'':>6} {module['cells']:>10} {module_flops:>9} {module['area']:>11.1f}")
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
