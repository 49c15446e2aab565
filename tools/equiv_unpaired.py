#!/usr/bin/env python3
# ============================================================================
# equiv_unpaired.py : unpaired registers in an equivalence report
# ============================================================================
"""Prints the number of registers without a partner in an eqcheck report.

The count comes from the register lists of the report, else from the reason
unmatched-registers, else from the last count in the verbose log given as
the second argument. A proof with none of these prints 0; a run that says
nothing of registers and is no proof prints unknown.
"""

import json
import re
import sys

LOG_COUNTS = (
    re.compile(r"(\d+) registers have no partner"),
    re.compile(r"(\d+) of \d+ stores on their own"),
)


def register_lists(node):
    """Yields every register record that holds an unpaired list."""
    if isinstance(node, dict):
        registers = node.get("registers")
        if isinstance(registers, dict) and isinstance(registers.get("unpaired"), list):
            yield registers
        for value in node.values():
            yield from register_lists(value)
    elif isinstance(node, list):
        for value in node:
            yield from register_lists(value)


def main():
    with open(sys.argv[1], encoding="utf-8") as handle:
        report = json.load(handle)

    # Last record wins, as later steps of the search repeat the count
    records = list(register_lists(report))
    if records:
        print(len(records[-1]["unpaired"]))
        return 0

    for reason in report.get("reasons") or []:
        if reason.get("code") == "unmatched-registers":
            print(reason.get("objects_count", "unknown"))
            return 0

    if len(sys.argv) > 2:
        with open(sys.argv[2], encoding="utf-8", errors="replace") as handle:
            log = handle.read()
        for pattern in LOG_COUNTS:
            counts = pattern.findall(log)
            if counts:
                print(counts[-1])
                return 0

    print(0 if report.get("exit_code") == 0 else "unknown")
    return 0


if __name__ == "__main__":
    sys.exit(main())
