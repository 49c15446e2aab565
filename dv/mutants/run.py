#!/usr/bin/env python3
# ============================================================================
# run.py : applies one mutant to a copy and sums the outcomes
# ============================================================================
import csv
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def read_rows():
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, quotechar=None))


def row_of(ident):
    rows = [row for row in read_rows() if row["id"] == ident]
    if len(rows) != 1:
        sys.exit(f"{ident}: not in {TABLE.relative_to(ROOT)}")
    return rows[0]


def flatten(list_file, copy, lines):
    """Expand -f lists and point every rtl/ path at the copy."""
    for raw in (ROOT / list_file).read_text().splitlines():
        entry = raw.split("//", 1)[0].strip()
        if not entry:
            continue
        if entry.startswith("-f "):
            flatten(entry[3:].strip(), copy, lines)
            continue
        for prefix in ("+incdir+", ""):
            if entry.startswith(prefix + "rtl/"):
                entry = prefix + str(copy / entry[len(prefix):])
                break
        lines.append(entry)
    return lines


def prepare(ident, list_file, out):
    row = row_of(ident)
    out = Path(out).resolve()
    if out == ROOT or ROOT / "rtl" in (out, *out.parents):
        sys.exit(f"{ident}: refusing to write under rtl/")
    shutil.rmtree(out, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", out / "rtl")

    target = out / row["file"]
    text = target.read_text()
    found = text.count(row["old"])
    if found != 1:
        sys.exit(f"{ident}: old text found {found} times in {row['file']}, expected exactly once")
    target.write_text(text.replace(row["old"], row["new"]))

    (out / "files.f").write_text("\n".join(flatten(list_file, out, [])) + "\n")
    print(f"{ident}: {row['file']} in {out.relative_to(ROOT)}")


def outcomes(directory, rows):
    result = {}
    for row in rows:
        path = Path(directory) / row["id"] / "outcome"
        result[row["id"]] = path.read_text().strip() if path.exists() else "no result"
    return result


def summary(directory, units):
    rows = [row for row in read_rows() if row["unit"] in units]
    found = outcomes(directory, rows)
    counts = {}
    bad = 0
    known = 0
    for row in rows:
        aside = row["outcome"] in ("equivalent", "waived")
        outcome = row["outcome"] if aside else found[row["id"]]
        counts[outcome] = counts.get(outcome, 0) + 1
        accepted = aside or outcome == "killed"
        # A row recorded as survived is a known issue of the table, so it
        # is reported but fails the run only if its outcome changes
        listed = not accepted and row["outcome"] == "survived" and outcome == "survived"
        known += listed
        bad += not (accepted or listed)
        shown = f"{outcome}, not simulated" if aside else outcome
        mark = "ok  " if accepted else ("KNOWN" if listed else "FAIL")
        print(f"{mark} {row['id']} {row['unit']:9} {row['test']:24} {shown}")
    print(", ".join(f"{count} {name}" for name, count in sorted(counts.items())) + f" of {len(rows)} rows")
    if known:
        print(f"mutants: {known} rows survive as recorded in the table (known issues)")
    if bad:
        print(f"mutants: {bad} rows neither killed nor waived")
    sys.exit(1 if bad else 0)


def record(directory):
    rows = read_rows()
    found = outcomes(directory, rows)
    for row in rows:
        if found[row["id"]] != "no result" and row["outcome"] not in ("waived", "equivalent"):
            row["outcome"] = found[row["id"]]
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, list(rows[0]), delimiter="\t", quoting=csv.QUOTE_NONE,
                                quotechar=None, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


USAGE = """usage:
  run.py prepare ID LIST OUT   copy rtl/ to OUT/rtl, apply row ID there and
                               write OUT/files.f from LIST
  run.py summary DIR UNITS...  outcomes of the rows of UNITS under DIR
  run.py record DIR            write the outcomes under DIR into the table"""


def main():
    if len(sys.argv) >= 5 and sys.argv[1] == "prepare":
        prepare(*sys.argv[2:5])
    elif len(sys.argv) >= 3 and sys.argv[1] == "summary":
        summary(sys.argv[2], sys.argv[3:])
    elif len(sys.argv) == 3 and sys.argv[1] == "record":
        record(sys.argv[2])
    else:
        sys.exit(USAGE)


if __name__ == "__main__":
    main()
