#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : sign-off table of the layout runs
# ============================================================================
"""Prints one row per layout run and fails on a missing report, figure or
line, or on a figure out of bounds. Words: build folder, then NAME:TOP of
each run."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ROUTE, FINAL = "5_2_route.json", "6_report.json"
STEPS = ("synthesis", "layout", "equivalence")

# The stated clock, by name and period in ps
CLOCKS = {"clk": 2500.0}

# The synchronizer's own rst_n is asynchronous and false-pathed to its chain
# (syn/bxb.sdc), so its run has no recovery or removal check to report, and
# that false path is the only timing exception of any run
ASYNC_RESET_TOPS = ("bxb_rst_sync",)
RESET_EXCEPTION = re.compile(r"^set_false_path -from \[get_ports \{rst_n\}\] -to ")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups", "set_max_time_borrow")

DIE = re.compile(r"^DIEAREA \( 0 0 \) \( (\d+) (\d+) \) ;$", re.M)
UNITS = re.compile(r"^UNITS DISTANCE MICRONS (\d+) ;$", re.M)
VERDICT = re.compile(r"^(pass|fail \d+|fail, no routed netlist)$")
FLOW_VERDICT = re.compile(r"^(pass|fail \d+)$")
STEP_TIME = re.compile(r"^(\w+) (\d+)$")

# Figures that are bounds only: report, key, label, bound
CHECKS = [
    (ROUTE, "detailedroute__antenna__violating__nets", "antenna nets", "zero"),
    (ROUTE, "detailedroute__route__drc_errors_not_counted", "router violations not counted", "zero"),
    (FINAL, "finish__route__drc_errors", "router violations on the final layout (6_final_drc.rpt)", "zero"),
    (FINAL, "finish__route__design__unrouted", "pins that no wire reaches", "zero"),
    (FINAL, "finish__timing__constraint__gaps", "constraint gaps (6_check_setup.rpt)", "zero"),
    (FINAL, "finish__timing__drv__setup_violation_count", "setup violations", "zero"),
    (FINAL, "finish__timing__drv__hold_violation_count", "hold violations", "zero"),
] + [
    (FINAL, f"finish__timing__{check}__tns__corner:{corner}",
     f"{corner} {check} total negative slack", "nonnegative")
    for corner in CORNERS for check in ("setup", "hold")
] + [
    (FINAL, f"finish__timing__{check}__gate_open__corner:{corner}",
     f"{corner} clock gate enables without {check} check", "zero")
    for corner in CORNERS for check in ("setup", "hold")
]

COLUMNS = ["Run", "Top", "Cells", "Macros", "Die (um)"] + [
    f"{corner} {check} (ps)" for corner in CORNERS for check in ("setup", "hold")
] + [" / ".join(CORNERS) + " recovery, removal (ps)",
     "DRC", "Unrouted", "Equivalence", "Flow (min)", "Total (min)"]


class Missing(Exception):
    pass


class NoFigure(Missing):
    def __init__(self, file_name: str, key: str):
        super().__init__(f"{file_name} has no figure {key}")
        self.file_name, self.key = file_name, key


class Run:
    def __init__(self, build: Path, name: str, top: str):
        self.name, self.top = name, top
        self.folder = build / name
        self.logs = self.folder / "logs" / "asap7" / top / "base"
        self.results = self.folder / "results" / "asap7" / top / "base"
        self.reports = {}
        self.faults = []
        self.absent = {}

    def report(self, file_name: str) -> dict:
        if file_name not in self.reports:
            path = self.logs / file_name
            try:
                self.reports[file_name] = json.loads(path.read_text())
            except OSError:
                self.reports[file_name] = Missing(f"no {file_name}")
            except ValueError as error:
                self.reports[file_name] = Missing(f"{file_name} unparsed ({error})")
        found = self.reports[file_name]
        if isinstance(found, Missing):
            raise found
        return found

    def figure(self, file_name: str, key: str):
        value = self.report(file_name).get(key)
        if not isinstance(value, (int, float)):
            raise NoFigure(file_name, key)
        return value

    def cell(self, label: str, get, bound=None) -> str:
        try:
            value = get()
        except NoFigure as error:
            self.absent.setdefault(error.file_name, []).append(error.key)
            return "missing"
        except Missing as error:
            if f"{error}" not in self.faults:
                self.faults.append(f"{error}")
            return "missing"
        if bound == "zero" and value != 0 or bound == "nonnegative" and value < 0:
            self.faults.append(f"{label} {value}")
        return f"{value:+.1f}" if isinstance(value, float) else str(value)

    def slack(self, corner: str, check: str) -> str:
        key = f"finish__timing__{check}__ws__corner:{corner}"
        return self.cell(f"{corner} {check} worst slack", lambda: float(self.figure(FINAL, key)), "nonnegative")

    def reset_slack(self, corner: str, check: str) -> str:
        """A run without asynchronously reset flops, or whose only reset is
        the asynchronous input of the synchronizer, has no check to report."""
        key = f"finish__timing__{check}__ws__corner:{corner}"
        try:
            self.figure(FINAL, key)
        except NoFigure:
            if self.top in ASYNC_RESET_TOPS:
                return "none"
            try:
                if self.figure(FINAL, "finish__design__async_flop__count") == 0:
                    return "none"
            except NoFigure:
                pass
        except Missing:
            pass
        return self.slack(corner, check)

    def die(self) -> str:
        path = self.results / "6_final.def"
        try:
            text = path.read_text()
        except OSError as error:
            raise Missing(f"no {path.name}") from error
        die, units = DIE.search(text), UNITS.search(text)
        if not die or not units:
            raise Missing(f"{path.name} has no DIEAREA or UNITS line")
        scale = int(units.group(1))
        return f"{int(die.group(1)) / scale:.2f} x {int(die.group(2)) / scale:.2f}"

    def verdict(self) -> str:
        path = self.folder / "equiv.txt"
        try:
            lines = path.read_text().splitlines()
        except OSError as error:
            raise Missing(f"no {path.name}") from error
        if len(lines) != 1 or not VERDICT.match(lines[0]):
            raise Missing(f"{path.name}: unparsed {lines}")
        if lines[0] != "pass":
            self.faults.append(f"equivalence {lines[0]}")
        # A proof older than the routed netlist was made on another one
        netlist = self.results / "6_final.v"
        if netlist.exists() and path.stat().st_mtime < netlist.stat().st_mtime:
            self.faults.append(f"{path.name} is older than {netlist.name}")
        return lines[0]

    def flow(self):
        """The flow's exit status, which fails the run even where every
        report was written."""
        path = self.folder / "flow.txt"
        try:
            lines = path.read_text().splitlines()
        except OSError as error:
            raise Missing(f"no {path.name}") from error
        if len(lines) != 1 or not FLOW_VERDICT.match(lines[0]):
            raise Missing(f"{path.name}: unparsed {lines}")
        if lines[0] != "pass":
            self.faults.append(f"flow {lines[0]}")

    def clocks(self):
        count = self.figure(FINAL, "finish__timing__clock__count")
        if count != len(CLOCKS):
            self.faults.append(f"{count} clocks, not {len(CLOCKS)}")
        for name, period in CLOCKS.items():
            found = self.figure(FINAL, f"finish__timing__clock__period__clock:{name}")
            if abs(found - period) > 0.001:
                self.faults.append(f"clock {name} at {found} ps, not {period}")

    def exceptions(self):
        """Timing exceptions of the constraints that the flow wrote last"""
        path = self.results / "6_final.sdc"
        try:
            text = path.read_text()
        except OSError as error:
            raise Missing(f"no {path.name}") from error
        for line in text.replace("\\\n", " ").splitlines():
            command = " ".join(line.split())
            if command.split(" ", 1)[0] not in EXCEPTIONS:
                continue
            if self.top in ASYNC_RESET_TOPS and RESET_EXCEPTION.match(command):
                continue
            self.faults.append(f"timing exception not in syn/bxb.sdc: {command[:60]}")

    def reset_open(self, corner: str, check: str):
        """Clear and preset pins without their check, which only the false
        path of an asynchronous reset top may leave"""
        key = f"finish__timing__{check}__open__corner:{corner}"
        value = self.figure(FINAL, key)
        if value != 0 and self.top not in ASYNC_RESET_TOPS:
            self.faults.append(f"{corner} {check}: {value} clear and preset pins without the check")

    def times(self) -> dict:
        path = self.folder / "times.txt"
        try:
            lines = path.read_text().splitlines()
        except OSError as error:
            raise Missing(f"no {path.name}") from error
        seconds = {}
        for line in lines:
            match = STEP_TIME.match(line)
            if not match or match.group(1) not in STEPS or match.group(1) in seconds:
                raise Missing(f"{path.name}: unparsed line '{line}'")
            seconds[match.group(1)] = int(match.group(2))
        if set(seconds) != set(STEPS):
            raise Missing(f"{path.name} lacks {sorted(set(STEPS) - set(seconds))}")
        return seconds

    def row(self) -> list:
        cells = [self.name, self.top]
        cells.append(self.cell("cells", lambda: self.figure(FINAL, "finish__design__instance__count__stdcell")))
        cells.append(self.cell("macros", lambda: self.figure(FINAL, "finish__design__instance__count__macros")))
        cells.append(self.cell("die", self.die))
        for corner in CORNERS:
            for check in ("setup", "hold"):
                cells.append(self.slack(corner, check))
        cells.append(" / ".join(", ".join(self.reset_slack(corner, check) for check in ("recovery", "removal"))
                                for corner in CORNERS))
        cells.append(self.cell("router DRC", lambda: self.figure(ROUTE, "detailedroute__route__drc_errors"), "zero"))
        cells.append(self.cell("unrouted nets", lambda: self.figure(FINAL, "finish__route__net__unrouted"), "zero"))
        self.cell("nets the router did not take", lambda: self.figure(FINAL, "finish__design__nets")
                  - self.figure(ROUTE, "detailedroute__route__net")
                  - self.figure(ROUTE, "detailedroute__route__net__special"), "zero")
        for file_name, key, label, bound in CHECKS:
            self.cell(label, lambda file_name=file_name, key=key: self.figure(file_name, key), bound)
        for corner in CORNERS:
            for check in ("recovery", "removal"):
                self.cell(f"{corner} {check} open pins", lambda corner=corner, check=check: self.reset_open(corner, check))
        self.cell("clocks", self.clocks)
        self.cell("timing exceptions", self.exceptions)
        self.cell("flow", self.flow)
        cells.append(self.cell("equivalence", self.verdict))
        cells.append(self.cell("flow time", lambda: f"{self.times()['layout'] / 60:.1f}"))
        cells.append(self.cell("run time", lambda: f"{sum(self.times().values()) / 60:.1f}"))
        for file_name, keys in self.absent.items():
            self.faults.append(f"{file_name} lacks {len(keys)} figures ({keys[0]} first)")
        return cells


def main() -> int:
    build = Path(sys.argv[1])
    runs = [Run(build, *spec.split(":", 1)) for spec in sys.argv[2:]]
    if not runs:
        print("layout table: no runs given")
        return 1

    rows = [COLUMNS] + [run.row() for run in runs]
    widths = [max(len(row[index]) for row in rows) for index in range(len(COLUMNS))]
    for row in rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())

    failing = [run for run in runs if run.faults]
    for run in failing:
        print(f"FAIL {run.name}: " + "; ".join(run.faults))
    print(f"layout table: {len(runs)} runs, {len(failing)} failing")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
