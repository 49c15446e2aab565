#!/usr/bin/env python3
# ============================================================================
# equiv_unpaired.py : unpaired registers in an equivalence report
# ============================================================================
"""Prints the registers without a partner in an eqcheck report and log.

unpaired counts those that the verdict rests on: the register lists of the
report, else the reason unmatched-registers, else the last such count in
the verbose log given as the second argument (0 for a proof that names
none, unknown otherwise). ladder_alone counts the registers that the guide
of the synthesis stages could not link by name; the search may still pair
them, so it is no fault by itself. checker_peak_mb is the peak memory that
the report gives.
"""

import json
import re
import sys

UNPAIRED_LOG = re.compile(r"(\d+) registers have no partner")
LADDER_LOG = re.compile(r"(\d+) of \d+ stores on their own")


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


def unpaired_count(report, log):
    """Registers without a partner that the verdict names."""
    # Last record wins, as later steps of the search repeat the count
    records = list(register_lists(report))
    if records:
        return len(records[-1]["unpaired"])

    for reason in report.get("reasons") or []:
        if reason.get("code") == "unmatched-registers":
            return reason.get("objects_count", "unknown")

    counts = UNPAIRED_LOG.findall(log)
    if counts:
        return counts[-1]
    return 0 if report.get("exit_code") == 0 else "unknown"


def main():
    with open(sys.argv[1], encoding="utf-8") as handle:
        report = json.load(handle)
    log = ""
    if len(sys.argv) > 2:
        with open(sys.argv[2], encoding="utf-8", errors="replace") as handle:
            log = handle.read()

    # The checker's own peak counts its helper processes too
    ladder = LADDER_LOG.findall(log)
    peak = (report.get("resources") or {}).get("peak_rss_mb", "unknown")
    print(f"unpaired={unpaired_count(report, log)} ladder_alone={ladder[-1] if ladder else 'unknown'} "
          f"checker_peak_mb={peak}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
