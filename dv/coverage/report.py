#!/usr/bin/env python3
# ============================================================================
# report.py : line, branch and cover point figures from merged coverage
# ============================================================================
"""Report RTL line and branch coverage per file from a Verilator coverage
database, apply the exclusion list and check the test plan's cover points.
Exits 1 when a total or the line or branch figure of any measured RTL file is
below the minimum, a listed cover point is missing or never hit, an RTL file
has no points and no exclusion, or a record cannot be parsed."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                sys.exit(f"report.py: {path}:{number}: unparsed record")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"report.py: {path}:{number}: a rule needs a pattern, a scope and a reason")
            rules.append(tuple(parts))
    return rules


def assertion_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, nested conditionals included."""
    lines = set()
    depth = 0
    with open(path, encoding="utf-8") as source:
        for number, line in enumerate(source, 1):
            word = line.strip()
            if depth == 0:
                if word.startswith("`ifndef SYNTHESIS"):
                    depth = 1
                    lines.add(number)
                continue
            lines.add(number)
            if word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif word.startswith("`endif"):
                depth -= 1
    return lines


def excluded(rules, name, line, cache):
    for pattern, scope, _ in rules:
        if not fnmatch.fnmatch(name, pattern):
            continue
        if scope in ("file", "empty") and line == 0:
            return True
        if scope == "file":
            return True
        if scope == "assertions":
            if name not in cache:
                cache[name] = assertion_lines(name)
            if line in cache[name]:
                return True
        elif re.fullmatch(r"\d+-\d+", scope):
            first, last = (int(value) for value in scope.split("-"))
            if first <= line <= last:
                return True
    return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage database")
    parser.add_argument("--exclude", required=True, help="exclusion rules")
    parser.add_argument("--points", required=True, help="cover points that must be hit")
    parser.add_argument("--sources", default="", help="RTL files that must be measured or excluded")
    parser.add_argument("--min", type=float, default=90.0,
                        help="minimum of the totals and of every file, in percent")
    parser.add_argument("--out", required=True, help="report file")
    args = parser.parse_args()

    points = read_points(args.data)
    rules = read_exclusions(args.exclude)
    cache = {}

    # A point counts once per source position, hit when any instance hit it
    merged = {}
    user = defaultdict(int)
    for point in points:
        page = point.get("page", "")
        kind = page.split("/")[0]
        if kind == "v_user":
            user[point.get("o", "")] += point["count"]
            continue
        if kind not in ("v_line", "v_branch"):
            continue
        name = point.get("f", "")
        if not name.startswith("rtl/"):
            continue
        first = int(point.get("l", "0"))
        span = set()
        for part in (point.get("S") or str(first)).split(","):
            low, _, high = part.partition("-")
            span.update(range(int(low), int(high or low) + 1))
        key = (name, kind, first, frozenset(span), point.get("n"), point.get("o"))
        merged[key] = merged.get(key, 0) + point["count"]

    # A source line takes the count of the narrowest block or branch that
    # holds it, so a line of an unused branch stays unhit.
    narrowest = {}
    totals = defaultdict(lambda: [0, 0])
    files = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    dropped = 0
    for (name, kind, first, span, _, _), count in merged.items():
        for line in span:
            key = (name, line)
            width = len(span)
            if key not in narrowest or width < narrowest[key][0] or (
                    width == narrowest[key][0] and count > narrowest[key][1]):
                narrowest[key] = (width, count)
        if kind != "v_branch":
            continue
        if excluded(rules, name, first, cache):
            dropped += 1
            continue
        files[name]["branch"][1] += 1
        totals["branch"][1] += 1
        if count > 0:
            files[name]["branch"][0] += 1
            totals["branch"][0] += 1
    for (name, line), (_, count) in narrowest.items():
        if excluded(rules, name, line, cache):
            dropped += 1
            continue
        files[name]["line"][1] += 1
        totals["line"][1] += 1
        if count > 0:
            files[name]["line"][0] += 1
            totals["line"][0] += 1

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    # A file without a single point was built by no run, unless a file rule
    # excludes it with its reason
    seen = {key[0] for key in merged}
    exempt = [rule for rule in rules if rule[1] in ("file", "empty")]
    unmeasured = [name for name in args.sources.split()
                  if name not in seen and not excluded(exempt, name, 0, cache)]

    rows = ["%-34s %15s %15s" % ("File", "Lines", "Branches")]
    for name in sorted(files):
        line, branch = files[name]["line"], files[name]["branch"]
        rows.append("%-34s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%" %
                    (name, line[0], line[1], percent(line), branch[0], branch[1], percent(branch)))
    line, branch = totals["line"], totals["branch"]
    rows.append("%-34s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%" %
                ("total", line[0], line[1], percent(line), branch[0], branch[1], percent(branch)))
    rows.append(f"{dropped} lines and branches excluded by {args.exclude}")

    failed = False
    for name in unmeasured:
        rows.append(f"FAIL {name} has no line or branch point in any run")
        failed = True
    if not line[1] or not branch[1]:
        rows.append("FAIL no RTL line or branch points in the database")
        failed = True
    for kind, pair in (("line", line), ("branch", branch)):
        if percent(pair) < args.min:
            rows.append(f"FAIL {kind} coverage {percent(pair):.1f}% is below {args.min:.0f}%")
            failed = True

    # Every file stands on its own, so a well covered file cannot carry a
    # poor one through the totals
    for name in sorted(files):
        for kind in ("line", "branch"):
            pair = files[name][kind]
            if percent(pair) < args.min:
                rows.append(f"FAIL {name} {kind} coverage {percent(pair):.1f}% "
                            f"({pair[0]} of {pair[1]}) is below {args.min:.0f}%")
                failed = True

    with open(args.points, encoding="utf-8") as text:
        wanted = [line.split()[0] for line in text if line.strip() and not line.startswith("#")]
    rows.append("")
    rows.append("%-24s %s" % ("Cover point", "Count"))
    for label in wanted:
        if label not in user:
            rows.append("%-24s missing" % label)
            failed = True
        else:
            rows.append("%-24s %d" % (label, user[label]))
            failed = failed or user[label] == 0

    rows.append("FAIL coverage" if failed else "PASS coverage")
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(rows) + "\n")
    print("\n".join(rows))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
