#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : timing and routing results of a layout run
# ============================================================================
"""Prints the sign-off figures of one layout and fails where one is missing
or out of bounds."""

import json
import sys
from pathlib import Path

CHECKS = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "router DRC errors", "zero"),
    ("5_2_route.json", "detailedroute__antenna__violating__nets", "antenna nets", "zero"),
    ("6_report.json", "finish__timing__setup__ws", "worst setup slack (ps)", "nonnegative"),
    ("6_report.json", "finish__timing__hold__ws", "worst hold slack (ps)", "nonnegative"),
    ("6_report.json", "finish__timing__setup__tns", "total setup slack (ps)", "nonnegative"),
    ("6_report.json", "finish__timing__drv__setup_violation_count", "setup violations", "zero"),
    ("6_report.json", "finish__timing__drv__hold_violation_count", "hold violations", "zero"),
]


def main() -> int:
    log_dir = Path(sys.argv[1])
    failed = False
    for file_name, key, label, bound in CHECKS:
        path = log_dir / file_name
        try:
            value = json.loads(path.read_text())[key]
        except (OSError, ValueError, KeyError):
            print(f"{label:<28} missing ({path})")
            failed = True
            continue
        good = value == 0 if bound == "zero" else value >= 0
        print(f"{label:<28} {value}{'' if good else '  (fails)'}")
        failed |= not good
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
