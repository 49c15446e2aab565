#!/usr/bin/env python3
# ============================================================================
# offset_sweep.py : picks offset(q, nm) and writes the RTL reset tables
# ============================================================================
import argparse
import concurrent.futures
import json
import math
import os
import sys
import textwrap
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)

import numpy as np  # noqa: E402

from bxbmodel import channel  # noqa: E402
from bxbmodel.code import read_code  # noqa: E402
from bxbmodel.decoder import Decoder  # noqa: E402
from bxbmodel.sim import make_frames  # noqa: E402

# Code and seed base per field
SETUP = {
    16:  ("gf16_z32_n384.code", 1601),
    64:  ("ref_gf64_n384.code", 6401),
    256: ("gf256_z16_n128.code", 25601),
}

# Chains of nm per field, each from its own first nm, Eb/N0 and offset
CHAINS = (
    (16,  range(4, 11),  3.50, 0),
    (16,  range(11, 17), 3.00, 4),
    (64,  range(4, 16),  2.75, 0),
    (64,  range(16, 33), 1.75, 6),
    (256, range(4, 16),  3.00, 0),
    (256, range(16, 33), 2.00, 6),
)
CHAINS_MIN_MAX = (
    (16,  range(4, 11),  3.00, 4),
    (16,  range(11, 17), 2.75, 2),
    (64,  range(4, 16),  2.75, 7),
    (64,  range(16, 33), 1.75, 3),
    (256, range(4, 16),  3.00, 7),
    (256, range(16, 33), 2.00, 5),
)
ITERATIONS = 10
OFFSETS = range(16)
FULL_FRAMES = 500
FULL_SEARCH_FRAMES = 250
POINTS = os.path.join(HERE, "offset_points.json")
CHUNK = 100
ROUNDS = 2

# Eb/N0 search
TARGET_FER = 1e-2
SEARCH_STEP = 0.25
SEARCH_LOW = 0.5 * TARGET_FER
SEARCH_HIGH = 2.0 * TARGET_FER
SEARCH_TRIES = 6
ACCEPT_LOW = 0.25 * TARGET_FER
ACCEPT_HIGH = 4.0 * TARGET_FER


# ----------------------------------------------------------------------------
# Frames and decoding, in worker processes
# ----------------------------------------------------------------------------
_CODES = {}


def code_of(q):
    if q not in _CODES:
        _CODES[q] = read_code(os.path.join(ROOT, "dv", "tests", "cases", SETUP[q][0]))
    return _CODES[q]


def decode_chunk(q, nm, offset, ebn0, seed, chunk, count, min_max=False):
    """Per-frame failure flags and symbol errors of one chunk of frames.

    The frames depend only on (Eb/N0, seed, chunk), so every offset decodes
    the same frames when called with the same seed.
    """
    code = code_of(q)
    words, _, quant = make_frames(code, ebn0, seed, chunk, count)
    hard, mags, forced = channel.channel_record(code, quant, np.zeros(code.n, dtype=bool))
    result = Decoder(code, nm, offset, iter_max=ITERATIONS, min_max=min_max).decode(
        hard, mags, forced)
    wrong = result.decisions != words
    return wrong.any(axis=1), wrong.sum(axis=1), result.iterations


# ----------------------------------------------------------------------------
# Points
# ----------------------------------------------------------------------------
class Outcome:
    """Decoding outcome of one offset over the frames of one point."""

    def __init__(self, offset, parts):
        self.offset = offset
        self.failed = np.concatenate([p[0] for p in parts])
        self.symbol_errors = int(sum(p[1].sum() for p in parts))
        self.iterations = float(np.concatenate([p[2] for p in parts]).mean())

    @property
    def frame_errors(self):
        return int(self.failed.sum())

    def key(self):
        return (self.frame_errors, self.symbol_errors, self.offset)


def paired(best, other):
    """Discordant frames (best fails only, other fails only) and whether they resolve."""
    only_best = int((best.failed & ~other.failed).sum())
    only_other = int((other.failed & ~best.failed).sum())
    resolved = only_other - only_best >= 2.0 * math.sqrt(only_best + only_other) > 0
    return only_best, only_other, resolved


def run_offsets(pool, q, nm, offsets, ebn0, seed, frames, min_max=False):
    chunks = [(c, min(CHUNK, frames - c * CHUNK)) for c in range((frames + CHUNK - 1) // CHUNK)]
    futures = {off: [pool.submit(decode_chunk, q, nm, off, ebn0, seed, c, n, min_max)
                     for c, n in chunks]
               for off in offsets}
    return {off: Outcome(off, [f.result() for f in futs]) for off, futs in futures.items()}


def search_ebn0(pool, q, nm, offset, start, frames, log, min_max=False):
    """Eb/N0 on a 0.25 dB grid, halved after a reversal, near FER 1e-2."""
    seed = SETUP[q][1] * 100 + nm
    tried = {}
    ebn0, step = start, SEARCH_STEP
    for _ in range(SEARCH_TRIES):
        errors = run_offsets(pool, q, nm, [offset], ebn0, seed, frames,
                             min_max)[offset].frame_errors
        tried[ebn0] = errors
        log(f"search  q={q:3d} nm={nm:2d} Eb/N0 {ebn0:6.3f} offset {offset:2d} "
            f"errors {errors:3d}/{frames}")
        if SEARCH_LOW * frames <= errors <= SEARCH_HIGH * frames:
            return ebn0
        direction = 1 if errors > SEARCH_HIGH * frames else -1
        following = round(ebn0 + direction * step, 4)
        if following in tried:
            step /= 2
            following = round(ebn0 + direction * step, 4)
        ebn0 = following
    return min(tried, key=lambda e: abs(math.log((tried[e] + 0.5) / (TARGET_FER * frames))))


def local_search(pool, q, nm, ebn0, offset_start, frames, min_max=False):
    """Offsets around the start until the best has both neighbours decoded."""
    seed = SETUP[q][1] * 100 + 50 + nm
    outcomes = {}
    wanted = {o for o in (offset_start - 1, offset_start, offset_start + 1) if o in OFFSETS}
    while wanted:
        outcomes.update(run_offsets(pool, q, nm, sorted(wanted), ebn0, seed, frames, min_max))
        best = min(outcomes.values(), key=Outcome.key)
        wanted = {o for o in (best.offset - 1, best.offset + 1)
                  if o in OFFSETS and o not in outcomes}
    return outcomes, min(outcomes.values(), key=Outcome.key)


def sweep_point(pool, q, nm, ebn0_start, offset_start, args, log):
    ebn0, offset = ebn0_start, offset_start
    for attempt in range(ROUNDS):
        ebn0 = search_ebn0(pool, q, nm, offset, ebn0, args.search_frames, log, args.min_max)
        outcomes, best = local_search(pool, q, nm, ebn0, offset, args.frames, args.min_max)
        if ACCEPT_LOW * args.frames <= best.frame_errors <= ACCEPT_HIGH * args.frames:
            break
        if best.offset == offset:
            break
        offset = best.offset

    row = {"q": q, "nm": nm, "ebn0": ebn0, "frames": args.frames, "offset": best.offset,
           "rounds": attempt + 1, "iterations": round(best.iterations, 3),
           "tried": {o: [r.frame_errors, r.symbol_errors] for o, r in sorted(outcomes.items())}}
    for side, neighbour in (("below", best.offset - 1), ("above", best.offset + 1)):
        if neighbour in outcomes:
            row[side] = paired(best, outcomes[neighbour])
    log("chosen  " + json.dumps(row))
    return row


def chain(pool, q, nm_order, ebn0, offset, args, log, results):
    for nm in nm_order:
        row = sweep_point(pool, q, nm, ebn0, offset, args, log)
        results.append(row)
        ebn0, offset = row["ebn0"], row["offset"]


def chains_for(fields, nm_list, min_max=False):
    out = []
    for q, order, ebn0, offset in (CHAINS_MIN_MAX if min_max else CHAINS):
        part = [nm for nm in order if nm in nm_list and nm <= q]
        if q in fields and part:
            out.append((q, part, ebn0, offset))
    return out


# ----------------------------------------------------------------------------
# Package
# ----------------------------------------------------------------------------
def resolution(frames):
    """Smallest FER difference told apart at FER 1e-2, two standard errors."""
    return 2.0 * math.sqrt(2.0 * TARGET_FER * frames) / frames


def bank_record(rows, frames, search_frames, chains):
    return {"frames": frames, "search_frames": search_frames,
            "chains": [[q, order[0], ebn0, offset] for q, order, ebn0, offset in chains],
            "rows": rows}


def load_points(path=POINTS):
    with open(path) as handle:
        return json.load(handle)


def save_points(points, path=POINTS):
    with open(path, "w") as handle:
        json.dump(points, handle, indent=1)
        handle.write("\n")


def bank_table(bank):
    fields = list(SETUP)
    table = {(fields.index(r["q"]), r["nm"]): r["offset"] for r in bank["rows"]}
    missing = [(q, nm) for q in fields for nm in range(4, min(32, q) + 1)
               if (fields.index(q), nm) not in table]
    if missing:
        raise ValueError(f"sweep misses {missing}")
    return table


def rule_text(bank):
    frames, search_frames = bank["frames"], bank["search_frames"]
    rule = [
        f"Every field and every nm from 4 to min(32, q), {ITERATIONS} iterations, early stop.",
        "nm is swept in chains, each point starting from the Eb/N0 and offset chosen for",
        "the nm before it.",
        f"Eb/N0: {search_frames} search frames at the starting offset, in steps of",
        f"{SEARCH_STEP} dB (halved after a reversal), until FER lies between {SEARCH_LOW:g}",
        f"and {SEARCH_HIGH:g}.",
        f"Offsets: the same {frames} frames for every offset of one (q, nm). The starting",
        "offset and its neighbours are decoded, then neighbours of the best until both",
        "are decoded. Best: fewest frame errors, then fewest symbol errors, then the",
        f"smaller offset. Where the best FER falls outside {ACCEPT_LOW:g} to {ACCEPT_HIGH:g},",
        "and the best is not the starting offset, Eb/N0 is searched again at the best",
        "offset and the offsets are decoded again,",
        f"at most {ROUNDS} times.",
        "Resolution: with b and c the frames that only the best and only the neighbour",
        "fail, the best is resolved from the neighbour when c - b >= 2 sqrt(b + c).",
        f"At FER 1e-2 this resolves a FER difference of about {resolution(frames):.4f}.",
    ]
    if frames < FULL_FRAMES or search_frames < FULL_SEARCH_FRAMES:
        rule.append(f"This bank comes from a reduced sweep, with fewer frames than the "
                    f"{FULL_SEARCH_FRAMES} search frames and {FULL_FRAMES} frames per offset "
                    f"of the full sweep.")
    return rule


def bank_lines(bank):
    lines = []
    for q, (name, seed) in SETUP.items():
        starts = ", ".join(f"nm {first} from {ebn0:.2f} dB offset {offset}"
                           for qq, first, ebn0, offset in bank["chains"] if qq == q)
        lines.append(f"// GF({q}): {name[:-5]}, seed base {seed}, {starts}.")
    lines += [
        "//",
        "// Sweep points: Eb/N0, frame errors at offset - 1, offset and offset + 1, and",
        "// r where the chosen offset is resolved from a neighbour.",
        "//",
        "//   q    nm  Eb/N0   offset  errors          resolved",
    ]
    rows = sorted(bank["rows"], key=lambda r: (r["q"], r["nm"]))
    for r in rows:
        tried = {int(k): v for k, v in r["tried"].items()}
        counts = " ".join(f"{tried[o][0]:4d}" if o in tried else "   -"
                          for o in (r["offset"] - 1, r["offset"], r["offset"] + 1))
        marks = "".join("r" if (r.get(side) or (0, 0, False))[2] else "-"
                        for side in ("below", "above"))
        lines.append(f"//   {r['q']:<4d} {r['nm']:<3d} {r['ebn0']:6.3f}  {r['offset']:<6d}  "
                     f"{counts}  {marks}")
    top = [f"GF({r['q']}) nm {r['nm']}" for r in rows if r["offset"] == OFFSETS[-1]]
    if top:
        text = (f"The chosen offset is {OFFSETS[-1]}, the top of the range, so the best "
                f"value may lie above it, at: {', '.join(top)}.")
        lines += ["//"] + ["// " + line for line in textwrap.wrap(text, 76)]
    return lines


def write_package(path, points):
    ems, min_max = points["ems"], points["min_max"]
    tables = {"OFFSET_RESET": bank_table(ems), "OFFSET_MM_RESET": bank_table(min_max)}

    lines = [
        "// " + "=" * 76,
        "// bxb_offset_table_pkg.sv : offset reset values, generated",
        "// " + "=" * 76,
        "",
        "// Generated by dv/model/offset_sweep.py; do not edit by hand.",
    ]
    lines += ["// " + line for line in textwrap.wrap(" ".join(rule_text(ems)), 76)]
    lines += bank_lines(ems)
    lines += [
        "//",
        "// Indexed OFFSET_RESET[f][nm] with f = 0 GF(16), 1 GF(64), 2 GF(256) and",
        "// nm = 0 to 32. Entries with nm below 4 or above q are 0 and never used.",
        "//",
        "// " + "-" * 76,
    ]
    mm_rule = ["OFFSET_MM_RESET holds offset_mm(q, nm) of min-max check nodes, chosen",
               "by offset_sweep.py --min-max with the same codes, seeds and rule in",
               "min-max mode and the same index as OFFSET_RESET."] + rule_text(min_max)
    lines += ["// " + line for line in textwrap.wrap(" ".join(mm_rule), 76)]
    lines += bank_lines(min_max)
    lines += [
        "",
        "package bxb_offset_table_pkg;",
        "",
        "  // verilog_format: off",
    ]
    for name, table in tables.items():
        lines.append(f"  localparam logic [3:0] {name}[3][33] = '{{")
        body = []
        for f in range(3):
            values = [table.get((f, nm), 0) for nm in range(33)]
            body.append("      '{" + ", ".join(f"4'd{v}" for v in values) + "}")
        lines.append(",\n".join(body))
        lines.append("  };")
    lines += ["  // verilog_format: on", "", "endpackage", ""]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="offset sweep over the fixed-point model")
    parser.add_argument("--min-max", action="store_true", help="sweep offset_mm")
    parser.add_argument("--frames", type=int, default=FULL_FRAMES, help="frames per offset")
    parser.add_argument("--search-frames", type=int, default=FULL_SEARCH_FRAMES)
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--fields", type=int, nargs="+", default=list(SETUP))
    parser.add_argument("--nm", type=int, nargs="+", default=list(range(4, 33)))
    parser.add_argument("--results", default=None, help="JSON rows of every point")
    parser.add_argument("--points", default=POINTS, help="sweep points of both banks")
    parser.add_argument("--write-only", action="store_true",
                        help="write the package from --points without sweeping")
    parser.add_argument("--out", default=os.path.join(ROOT, "rtl", "bxb_offset_table_pkg.sv"))
    args = parser.parse_args()

    if args.write_only:
        write_package(args.out, load_points(args.points))
        return 0

    lock = threading.Lock()
    start = time.time()

    def log(text):
        with lock:
            print(f"{time.time() - start:7.0f} s  {text}", flush=True)

    rows = []
    plan = chains_for(args.fields, args.nm, args.min_max)
    with concurrent.futures.ProcessPoolExecutor(args.workers) as pool:
        with concurrent.futures.ThreadPoolExecutor(len(plan)) as threads:
            jobs = [threads.submit(chain, pool, *item, args, log, rows) for item in plan]
            for job in jobs:
                job.result()

    rows.sort(key=lambda r: (r["q"], r["nm"]))
    if args.results:
        with open(args.results, "w") as handle:
            json.dump(rows, handle, indent=1)
    full = all((q, nm) in {(r["q"], r["nm"]) for r in rows}
               for q in SETUP for nm in range(4, min(32, q) + 1))
    log(f"sweep of {len(rows)} points took {time.time() - start:.0f} s")
    if full:
        points = load_points(args.points)
        points["min_max" if args.min_max else "ems"] = bank_record(
            rows, args.frames, args.search_frames,
            CHAINS_MIN_MAX if args.min_max else CHAINS)
        save_points(points, args.points)
        write_package(args.out, points)
        log(f"wrote {args.points} and {args.out}")
    else:
        log("partial sweep, package not written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
