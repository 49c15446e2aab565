#!/usr/bin/env python3
# ============================================================================
# fer_target.py : fixed-point FER at the float 1e-2 point
# ============================================================================
import argparse
import math
import multiprocessing
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)

from bxbmodel.rtl_tables import reset_offsets  # noqa: E402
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
    print(f"{label:30s} Eb/N0 {point.ebn0:5.3f} dB  frames {point.frames:5d}  "
          f"errors {point.frame_errors:4d}  FER {point.fer:.4f}  undetected "
          f"{point.undetected}  mean iterations {point.iterations:.2f}  "
          f"{point.seconds:.0f} s", flush=True)


def find_crossing(point, kind, label, offset, args):
    """Eb/N0 where the float decoder crosses FER 1e-2, and its bracket points."""
    ebn0 = args.start
    previous = point(kind, ebn0, args.search_frames, SEED_SEARCH, offset)
    report(f"{label} search", previous)
    while previous.fer < TARGET_FLOAT:
        ebn0 -= args.step
        previous = point(kind, ebn0, args.search_frames, SEED_SEARCH, offset)
        report(f"{label} search", previous)
    while True:
        current = point(kind, ebn0 + args.step, args.search_frames, SEED_SEARCH, offset)
        report(f"{label} search", current)
        if current.fer < TARGET_FLOAT:
            break
        ebn0 += args.step
        previous = current

    low = point(kind, previous.ebn0, args.frames, SEED_FLOAT, offset)
    high = point(kind, current.ebn0, args.frames, SEED_FLOAT, offset)
    report(f"{label} bracket", low)
    report(f"{label} bracket", high)
    if low.fer >= TARGET_FLOAT > high.fer:
        return crossing(low, high)
    return crossing(previous, current)


def main():
    parser = argparse.ArgumentParser(description="FER target on the reference code")
    parser.add_argument("--frames", type=int, default=3000)
    parser.add_argument("--search-frames", type=int, default=600)
    parser.add_argument("--nm", type=int, default=16)
    parser.add_argument("--iterations", type=int, default=10)
    parser.add_argument("--min-max", action="store_true",
                        help="min-max check nodes with the offset_mm table")
    parser.add_argument("--gap", action="store_true",
                        help="with --min-max, also find the float EMS crossing")
    parser.add_argument("--float-offset", type=float, default=None,
                        help="float offset of the mode (default: the fixed table value)")
    parser.add_argument("--start", type=float, default=2.0)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--bench", type=float, default=None, metavar="EBN0",
                        help="only time the fixed-point model on --frames frames")
    args = parser.parse_args()

    offset = reset_offsets(args.min_max)[64][args.nm]
    float_offset = offset if args.float_offset is None else args.float_offset
    fixed_kind, float_kind = ("fixed-minmax", "float-minmax") if args.min_max else \
        ("fixed", "float")
    name = "min-max" if args.min_max else "EMS"
    print(f"reference code, nm {args.nm}, {args.iterations} iterations, {name}, fixed offset "
          f"{offset}, float offset {float_offset}")
    pool = multiprocessing.Pool(args.workers)

    if args.bench is not None:
        result = run_point(REFERENCE, fixed_kind, args.nm, offset, args.bench, args.frames,
                           SEED_FIXED, args.iterations, pool=pool)
        report("fixed-point bench", result)
        print(f"{args.frames / result.seconds:.1f} frames/s on {args.workers} workers, "
              f"{result.frames * result.iterations / result.seconds:.1f} frame iterations/s")
        pool.close()
        return 0

    def point(kind, ebn0, frames, seed, off):
        return run_point(REFERENCE, kind, args.nm, off, ebn0, frames, seed,
                         args.iterations, pool=pool)

    label = "float min-max" if args.min_max else "float EMS"
    target = find_crossing(point, float_kind, label, float_offset, args)
    float_at = point(float_kind, target, args.frames, SEED_FLOAT, float_offset)
    fixed_at = point(fixed_kind, target, args.frames, SEED_FIXED, offset)
    report(f"{label} at target", float_at)
    report("fixed-point min-max at target" if args.min_max else "fixed-point at target",
           fixed_at)
    verdict = "PASS" if fixed_at.fer <= LIMIT_FIXED else "FAIL"
    if args.min_max:
        print(f"{verdict} fer_target_mm: fixed-point min-max FER {fixed_at.fer:.4f} at "
              f"{target:.3f} dB (limit {LIMIT_FIXED}), float min-max FER {float_at.fer:.4f}")
    else:
        print(f"{verdict} fer_target: fixed-point FER {fixed_at.fer:.4f} at {target:.3f} dB "
              f"(limit {LIMIT_FIXED}), float EMS FER {float_at.fer:.4f}")

    if args.min_max and args.gap:
        ems_offset = reset_offsets()[64][args.nm]
        ems_target = find_crossing(point, "float", "float EMS", ems_offset, args)
        print(f"gap: float min-max crosses FER 1e-2 at {target:.3f} dB (offset_mm "
              f"{float_offset}), float EMS at {ems_target:.3f} dB (offset {ems_offset}), "
              f"min-max needs {target - ems_target:+.3f} dB")
    pool.close()
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
