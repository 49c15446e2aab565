#!/usr/bin/env python3
# ============================================================================
# load_rate_table.py : load and decode cycles table from a run log
# ============================================================================
import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from gen_vectors import CASES, LOAD_RATE_CODES, LOAD_RATE_NM  # noqa: E402
from bxbmodel.code import read_code  # noqa: E402

LINE = re.compile(r"^load_rate: code (\d+) q (\d+) n (\d+) nm (\d+) load (\d+) decode (\d+) "
                  r"interval (\d+)$")


def main():
    parser = argparse.ArgumentParser(description="load and decode cycles table")
    parser.add_argument("log")
    args = parser.parse_args()

    text = open(args.log).read()
    if not re.search(r"^PASS top_load_rate$", text, re.M):
        sys.exit(f"load_rate_table: {args.log} holds no PASS line")
    rows = {}
    for line in text.splitlines():
        if line.startswith("load_rate: code "):
            match = LINE.match(line)
            if not match:
                sys.exit(f"load_rate_table: unparsed line: {line}")
            code, q, n, nm, load, decode, interval = (int(v) for v in match.groups())
            rows[(code, nm)] = (q, n, load, decode, interval)

    wanted = []
    for index, name in enumerate(LOAD_RATE_CODES):
        code = read_code(os.path.join(CASES, name + ".code"))
        wanted += [(index, name, code, nm) for nm in LOAD_RATE_NM if nm <= code.q]
    missing = [f"{name} nm {nm}" for index, name, _, nm in wanted if (index, nm) not in rows]
    if missing or len(rows) != len(wanted):
        sys.exit(f"load_rate_table: {len(rows)} cases in the log, missing {missing}")

    header = ("| Code | Field | N | nm | Load (cycles) | Decode, 10 iterations (cycles) "
              "| Frame interval (cycles) | Load inside decode |")
    print(header)
    print("|" + "|".join(["---"] * 8) + "|")
    for index, name, code, nm in wanted:
        q, n, load, decode, interval = rows[(index, nm)]
        if (q, n) != (code.q, code.n):
            sys.exit(f"load_rate_table: {name} printed as q {q} n {n}")
        inside = "yes" if interval <= decode else "no"
        print(f"| {name} | GF({q}) | {n} | {nm} | {load:,} | {decode:,} | {interval:,} "
              f"| {inside} |")
    return 0


if __name__ == "__main__":
    sys.exit(main())
