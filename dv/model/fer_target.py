#!/usr/bin/env python3
# ============================================================================
# fer_target.py : fixed-point FER at the float EMS 1e-2 point
# ============================================================================
import argparse
import math
import multiprocessing
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)

from bxbmodel.rtl_tables import read_tables  # noqa: E402
from bxbmodel.sim import run_point  # noqa: E402

REFERENCE = os.path.join(ROOT, "dv", "tests", "cases", "ref_gf64_n384.code")
TARGET_FLOAT = 1e-2
LIMIT_FIXED = 2e-2
SEED_SEARCH = 7001
SEED_FLOAT = 7002
SEED_FIXED = 7003


def crossing(low, high):
    """Eb/N0 where log FER crosses the target between two points."""
    la, lb = math.log10(max(low.fer, 1e-6)), math.log10(max(high.fer, 1e-6))
    if la == lb:
        return low.ebn0
    frac = (la - math.log10(TARGET_FLOAT)) / (la - lb)
    return low.ebn0 + frac * (high.ebn0 - low.ebn0)


def report(label, point):
    print(f"{label:28s} Eb/N0 {point.ebn0:5.3f} dB  frames {point.frames:5d}  "
          f"errors {point.frame_errors:4d}  FER {point.fer:.4f}  undetected "
          f"{point.undetected}  mean iterations {point.iterations:.2f}  "
          f"{point.seconds:.0f} s", flush=True)


def main():
    parser = argparse.ArgumentParser(description="FER target on the reference code")
    parser.add_argument("--frames", type=int, default=3000)
    parser.add_argument("--search-frames", type=int, default=600)
    parser.add_argument("--nm", type=int, default=16)
    parser.add_argument("--iterations", type=int, default=10)
    parser.add_argument("--float-offset", type=float, default=None,
                        help="float EMS offset (default: the fixed table value)")
    parser.add_argument("--start", type=float, default=2.0)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--bench", type=float, default=None, metavar="EBN0",
                        help="only time the fixed-point model on --frames frames")
    args = parser.parse_args()

    offset = read_tables(os.path.join(ROOT, "rtl", "bxb_offset_table_pkg.sv"))[
        "OFFSET_RESET"][1][args.nm]
    float_offset = offset if args.float_offset is None else args.float_offset
    print(f"reference code, nm {args.nm}, {args.iterations} iterations, fixed offset "
          f"{offset}, float offset {float_offset}")
    pool = multiprocessing.Pool(args.workers)

    if args.bench is not None:
        result = run_point(REFERENCE, "fixed", args.nm, offset, args.bench, args.frames,
                           SEED_FIXED, args.iterations, pool=pool)
        report("fixed-point bench", result)
        print(f"{args.frames / result.seconds:.1f} frames/s on {args.workers} workers, "
              f"{result.frames * result.iterations / result.seconds:.1f} frame iterations/s")
        pool.close()
        return 0

    def point(kind, ebn0, frames, seed, off):
        return run_point(REFERENCE, kind, args.nm, off, ebn0, frames, seed,
                         args.iterations, pool=pool)

    ebn0 = args.start
    previous = point("float", ebn0, args.search_frames, SEED_SEARCH, float_offset)
    report("float EMS search", previous)
    while previous.fer < TARGET_FLOAT:
        ebn0 -= args.step
        previous = point("float", ebn0, args.search_frames, SEED_SEARCH, float_offset)
        report("float EMS search", previous)
    while True:
        current = point("float", ebn0 + args.step, args.search_frames, SEED_SEARCH,
                        float_offset)
        report("float EMS search", current)
        if current.fer < TARGET_FLOAT:
            break
        ebn0 += args.step
        previous = current

    low = point("float", previous.ebn0, args.frames, SEED_FLOAT, float_offset)
    high = point("float", current.ebn0, args.frames, SEED_FLOAT, float_offset)
    report("float EMS bracket", low)
    report("float EMS bracket", high)
    target = crossing(low, high) if low.fer >= TARGET_FLOAT > high.fer else \
        crossing(previous, current)
    float_at = point("float", target, args.frames, SEED_FLOAT, float_offset)
    fixed_at = point("fixed", target, args.frames, SEED_FIXED, offset)
    report("float EMS at target", float_at)
    report("fixed-point at target", fixed_at)
    verdict = "PASS" if fixed_at.fer <= LIMIT_FIXED else "FAIL"
    print(f"{verdict} fer_target: fixed-point FER {fixed_at.fer:.4f} at {target:.3f} dB "
          f"(limit {LIMIT_FIXED}), float EMS FER {float_at.fer:.4f}")
    pool.close()
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
