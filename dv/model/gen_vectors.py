#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : frame vectors and message traces for the testbenches
# ============================================================================
import argparse
import os
import sys
from dataclasses import dataclass, replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)

from bxbmodel import channel, encoder  # noqa: E402
from bxbmodel.code import read_code  # noqa: E402
from bxbmodel.job import (FLAG_CRC_EN, FLAG_EARLY_STOP, FLAG_HARQ_IN,  # noqa: E402
                          FLAG_HARQ_OUT, FLAG_MIN_MAX, FLAG_SYM_OUT, Job, run_jobs)
from bxbmodel.rtl_tables import reset_offsets  # noqa: E402
from bxbmodel.trace import Trace  # noqa: E402
from bxbmodel.vectors import write_vectors  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")


@dataclass
class FrameSet:
    name: str
    code: str
    nm: int
    iter_max: int
    flags: int
    ebn0: float
    seed: int
    frames: int = 8
    rate_match: channel.RateMatch = None
    offset: int = None
    sym_k: int = 0


SETS = [
    FrameSet("ref_awgn", "ref_gf64_n384", 16, 10, FLAG_EARLY_STOP, 2.5, 64001),
    FrameSet("ref_fixed_iter", "ref_gf64_n384", 16, 4, 0, 3.0, 64002),
    FrameSet("ref_rate_harq_crc", "ref_gf64_n384", 16, 10,
             FLAG_EARLY_STOP | FLAG_CRC_EN | FLAG_HARQ_IN | FLAG_HARQ_OUT, 2.0, 64003,
             rate_match=channel.RateMatch(punct_start=320, punct_len=16,
                                          short_start=0, short_len=16)),
    FrameSet("gf16_nm16", "gf16_z16_n64", 16, 8, FLAG_EARLY_STOP, 2.0, 16001),
    FrameSet("gf16_nm4", "gf16_z32_n384", 4, 10, FLAG_EARLY_STOP, 3.5, 16002),
    FrameSet("gf256_nm32", "gf256_z16_n128", 32, 8, FLAG_EARLY_STOP, 2.5, 25601),
    FrameSet("gf256_n576", "gf256_z48_n576", 12, 6, FLAG_EARLY_STOP, 4.5, 25602, frames=4),
    FrameSet("gf64_mixed", "gf64_mixed_z32_n384", 20, 10, FLAG_EARLY_STOP, 4.0, 64004),
    FrameSet("gf16_dv3", "gf16_dv3_z48_n384", 8, 10, FLAG_EARLY_STOP, 3.5, 16003),
    FrameSet("gf64_dv3", "gf64_dv3_z16_n192", 16, 10, FLAG_EARLY_STOP, 4.0, 64005),
    FrameSet("ref_shorten_column", "ref_gf64_n384", 8, 6, FLAG_EARLY_STOP | FLAG_CRC_EN, 2.5,
             64006, rate_match=channel.RateMatch(short_start=64, short_len=64)),
    FrameSet("ref_sym_out", "ref_gf64_n384", 16, 10, FLAG_EARLY_STOP | FLAG_CRC_EN | FLAG_SYM_OUT,
             2.0, 64007, rate_match=channel.RateMatch(punct_start=352, punct_len=32,
                                                      short_start=16, short_len=16), sym_k=16),
    FrameSet("gf16_dv3_sym_out", "gf16_dv3_z48_n384", 16, 6, FLAG_SYM_OUT, 2.5, 16004,
             frames=4, sym_k=7),
]


def build_set(spec, out_dir, trace_frames):
    code = read_code(os.path.join(CASES, spec.code + ".code"))
    m = code.bits_per_symbol
    rm = spec.rate_match or channel.RateMatch()
    offset = spec.offset
    if offset is None:
        offset = reset_offsets(bool(spec.flags & FLAG_MIN_MAX))[code.q][spec.nm]
    job = Job(spec.nm, spec.iter_max, spec.flags, offset, rm, sym_k=spec.sym_k)
    rng = np.random.default_rng(spec.seed)
    info = channel.random_info(rng, spec.frames, code.k, m, rm, bool(spec.flags & FLAG_CRC_EN))
    words = encoder.encoder_for(code)(info)
    if not encoder.check_codewords_galois(code, words).all():
        raise RuntimeError(f"{spec.name}: encoder produced a non-codeword")
    rate = channel.code_rate(code, rm)
    _, quant = channel.awgn_llrs(rng, words, m, spec.ebn0, rate)
    streams = channel.transmitted_stream(quant, code, rm)
    soft_in = None
    if spec.flags & FLAG_HARQ_IN:
        _, first = channel.awgn_llrs(rng, words, m, spec.ebn0, rate)
        keep = np.repeat(rm.transmitted(code.n), m)
        soft_in = np.clip(np.where(keep, first, 0) + rng.integers(-8, 9, size=first.shape),
                          -127, 127)
        soft_in[:, ~keep] = 0

    trace_path = os.path.join(out_dir, spec.name + ".trace")
    with open(trace_path, "w") as handle:
        trace = Trace(handle, frame_ids=np.arange(trace_frames))
        run_jobs(code, job, streams[:trace_frames],
                 None if soft_in is None else soft_in[:trace_frames], trace=trace)
    outcomes = run_jobs(code, job, streams, soft_in)
    path = os.path.join(out_dir, spec.name + ".vec")
    write_vectors(path, code, job, np.arange(spec.frames), streams, soft_in, outcomes)
    ok = sum(o.status == 0 for o in outcomes)
    iters = [o.iterations for o in outcomes]
    print(f"{spec.name:24s} {spec.code:22s} nm={spec.nm:2d} offset={offset:2d} "
          f"frames={spec.frames} ok={ok} iterations={iters}")


def main():
    parser = argparse.ArgumentParser(description="frame vectors and traces")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "model", "vectors"))
    parser.add_argument("--trace-frames", type=int, default=2)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--min-max", action="store_true",
                        help="decode the sets as min-max jobs, named <set>_mm")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for spec in SETS:
        if args.only and spec.name not in args.only:
            continue
        if args.min_max:
            spec = replace(spec, name=spec.name + "_mm", flags=spec.flags | FLAG_MIN_MAX)
        build_set(spec, args.out, args.trace_frames)


if __name__ == "__main__":
    main()
