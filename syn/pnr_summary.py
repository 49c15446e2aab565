#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : sign-off figures of one layout run
# ============================================================================
"""Prints the figures of one layout and fails on a missing report, key or
line, or on a figure out of bounds. Words: run folder, top."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Report, key, label, bound
CHECKS = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "router DRC errors", "zero"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna nets", "zero"),
    ("6_report.json", "finish__timing__drv__setup_violation_count", "setup violations", "zero"),
    ("6_report.json", "finish__timing__drv__hold_violation_count", "hold violations", "zero"),
] + [
    ("6_report.json", f"finish__timing__{check}__{kind}__corner:{corner}",
     f"{corner} {check} {'worst' if kind == 'ws' else 'total'} slack (ps)", "nonnegative")
    for corner in CORNERS for check in ("setup", "hold") for kind in ("ws", "tns")
]

FIGURES = [
    ("5_2_route.json", "detailedroute__route__wirelength", "wire length (um)"),
    ("6_report.json", "finish__design__instance__count__stdcell", "cells (without fill)"),
    ("6_report.json", "finish__design__instance__count__macros", "macros"),
    ("6_report.json", "finish__design__instance__utilization", "utilization"),
]

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.", re.M)
DIE = re.compile(r"^DIEAREA \( 0 0 \) \( (\d+) (\d+) \) ;$", re.M)
UNITS = re.compile(r"^UNITS DISTANCE MICRONS (\d+) ;$", re.M)


class Missing(Exception):
    pass


def load(path: Path) -> dict:
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise Missing(f"{path}: {error}") from error


def pick(reports: dict, file_name: str, key: str):
    value = reports[file_name].get(key)
    if not isinstance(value, (int, float)):
        raise Missing(f"{file_name} has no figure {key}")
    return value


def run_time(log_dir: Path) -> float:
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise Missing(f"{log_dir} holds no log")
    seconds = 0.0
    for log in logs:
        found = ELAPSED.findall(log.read_text())
        if len(found) != 1:
            raise Missing(f"{log}: {len(found)} elapsed-time lines, one expected")
        hours, minutes, secs = found[0]
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def die_size(def_path: Path) -> tuple:
    try:
        text = def_path.read_text()
    except OSError as error:
        raise Missing(f"{def_path}: {error}") from error
    die, units = DIE.search(text), UNITS.search(text)
    if not die or not units:
        raise Missing(f"{def_path}: no DIEAREA or UNITS line")
    scale = int(units.group(1))
    return int(die.group(1)) / scale, int(die.group(2)) / scale


def main() -> int:
    run_dir, top = Path(sys.argv[1]), sys.argv[2]
    log_dir = run_dir / "logs" / "asap7" / top / "base"
    result_dir = run_dir / "results" / "asap7" / top / "base"
    reports = {}
    failed = False

    def show(label, get, bound=None):
        nonlocal failed
        try:
            value = get()
        except Missing as error:
            print(f"{label:<30} missing: {error}")
            failed = True
            return
        good = bound is None or (value == 0 if bound == "zero" else value >= 0)
        shown = f"{value:.1f}" if isinstance(value, float) else str(value)
        print(f"{label:<30} {shown}{'' if good else '  (fails)'}")
        failed |= not good

    for name in ("5_2_route.json", "6_report.json"):
        try:
            reports[name] = load(log_dir / name)
        except Missing as error:
            print(f"layout summary: {error}")
            reports[name] = {}
            failed = True
    for file_name, key, label in FIGURES:
        show(label, lambda: pick(reports, file_name, key))
    show("die (um)", lambda: "{:.2f} x {:.2f}".format(*die_size(result_dir / "6_final.def")))
    show("run time of the flow (s)", lambda: round(run_time(log_dir)))
    show("nets left to the router", lambda: pick(reports, "6_report.json", "finish__design__nets")
         - pick(reports, "5_2_route.json", "detailedroute__route__net")
         - pick(reports, "5_2_route.json", "detailedroute__route__net__special"), "zero")
    for file_name, key, label, bound in CHECKS:
        show(label, lambda: pick(reports, file_name, key), bound)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
