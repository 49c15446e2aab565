#!/usr/bin/env python3
# ============================================================================
# gen_dec_vectors.py : decoder core frames and message traces from the model
# ============================================================================
import argparse
import io
import os
import sys
from dataclasses import dataclass, field, replace
from functools import partial

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from bxbmodel import channel, encoder  # noqa: E402
from bxbmodel.code import Block, Code, read_code  # noqa: E402
from bxbmodel.decoder import Decoder  # noqa: E402
from bxbmodel.job import (FLAG_CRC_EN, FLAG_EARLY_STOP, FLAG_MIN_MAX,  # noqa: E402
                          FLAG_SYM_OUT, Job, run_jobs)
from bxbmodel.rtl_tables import reset_offsets  # noqa: E402
from bxbmodel.trace import (KIND_CNP_IN, KIND_CNP_OUT, KIND_DECISION,  # noqa: E402
                            KIND_ITERATION, KIND_VNU_OUT, KIND_WR_MSG, Trace)

CASES = os.path.join(ROOT, "dv", "tests", "cases")
FORMAT_VERSION = 1
LLR_MAX = 31
BITS_MAX = 8


@dataclass
class Step:
    """Frames of one code and one job description, in decode order."""
    test: int
    code: str
    nm: int
    iter_max: int
    flags: int
    ebn0: float
    seed: int
    frames: int = 1
    rate_match: channel.RateMatch = field(default_factory=channel.RateMatch)
    need_fail: bool = False    # keep drawing until a frame fails at the limit
    dma_err: tuple = ()        # frame positions whose decision write gets SLVERR
    layers: tuple = ()         # block rows of the code in decoding order
    sym_k: int = 0             # entries per symbol record, with FLAG_SYM_OUT


ES = FLAG_EARLY_STOP
SO = FLAG_SYM_OUT

# Block rows 0 and 1 of the rate codes share no column, and neither do rows
# 0 to 5 of the full-credit code of N = 576. These orders end every iteration
# inside such a set, so the next iteration issues its first group without a
# layer hazard, and at nm 4 its first CNP beat is already waiting when the
# zero-test stall begins.
HELD_LAYERS = (1, 2, 3, 0)
HELD_FULL_LAYERS = (5, 6, 7, 8, 9, 10, 11, 0, 1, 2, 3, 4)

# Tests 1 to 6 and 8 of the unit test plan, short enough for CI
CI_STEPS = [
    Step(1, "ref_gf64_n384", 16, 10, ES, 3.0, 6401, frames=2),
    Step(1, "ref_gf64_n384", 16, 10, ES, 1.0, 6402, need_fail=True),
    Step(2, "gf16_z16_n64", 16, 8, ES | SO, 2.5, 1601, frames=2, dma_err=(1,), sym_k=16),
    Step(6, "gf256_z16_n128", 32, 6, ES | SO, 3.0, 25601, sym_k=23),
    Step(3, "gf64_dv3_z16_n192", 32, 6, ES | SO, 3.0, 6403, sym_k=32),
    Step(4, "gf64_mixed_z32_n384", 16, 8, ES, 3.0, 6404),
    Step(5, "ref_gf64_n384", 16, 8, ES | FLAG_CRC_EN, 2.5, 6405,
         rate_match=channel.RateMatch(short_start=64, short_len=64)),
    Step(8, "rate_gf16_z32_n512", 4, 6, ES, 4.0, 1621, layers=HELD_LAYERS),
]

# The same tests with more frames, and the remaining codes
LONG_STEPS = [
    Step(1, "ref_gf64_n384", 16, 10, ES, 3.0, 6411, frames=6),
    Step(1, "ref_gf64_n384", 16, 10, ES, 1.5, 6412, frames=4),
    Step(1, "ref_gf64_n384", 16, 10, ES, 1.0, 6413, need_fail=True),
    Step(1, "ref_gf64_n384", 16, 4, 0, 3.0, 6414, frames=2),
    Step(2, "gf16_z16_n64", 16, 8, ES, 2.0, 1611, frames=4, dma_err=(2,)),
    Step(2, "gf16_z32_n384", 4, 10, ES, 3.5, 1612, frames=2),
    Step(6, "gf256_z16_n128", 32, 8, ES, 2.5, 25611, frames=2),
    Step(3, "ref_gf64_n384", 32, 6, ES, 2.5, 6415),
    Step(6, "gf256_z48_n576", 12, 6, ES, 4.5, 25612),
    Step(3, "gf64_mixed_z32_n384", 32, 6, ES, 3.0, 6416),
    Step(4, "gf16_dv3_z48_n384", 8, 10, ES, 3.0, 1613, frames=2),
    Step(4, "gf64_dv3_z16_n192", 16, 10, ES, 3.0, 6417, frames=2),
    Step(5, "ref_gf64_n384", 8, 6, ES | FLAG_CRC_EN, 2.5, 6418, frames=2,
         rate_match=channel.RateMatch(short_start=64, short_len=64)),
    Step(8, "rate_gf16_z32_n512", 4, 6, ES, 4.0, 1622, frames=2, layers=HELD_LAYERS),
    Step(8, "rate_gf64_z32_n512", 4, 6, ES, 5.0, 6419, layers=HELD_LAYERS),
    Step(8, "full_gf64_z16_n576", 4, 6, ES, 5.0, 6420, layers=HELD_FULL_LAYERS),
]

# CNP issue rate at dc = 8: every nm of the rate test in every field that
# allows it, without early stop, so every frame issues 96 checks per lane
RATE_NMS = (4, 12, 17, 20, 24, 32)
RATE_ITERATIONS = 12
RATE_STEPS = [
    Step(7, f"rate_gf{q}_z32_n512", nm, RATE_ITERATIONS, 0, 4.0, 7000 + q + nm)
    for q in (16, 64, 256) for nm in RATE_NMS if nm <= q
]

# Full CNP credits at the nm of five checks in flight: five consecutive
# checks of row weight 7, or six of row weight 6, on distinct nodes
FULL_NMS = (17, 32)
RATE_STEPS += [
    Step(7, f"full_gf{q}_z16_n{n}", nm, RATE_ITERATIONS, 0, 4.0, 7500 + q + nm + 100 * (n - 560) // 16)
    for n in (560, 576) for q in (64, 256) for nm in FULL_NMS
]

# The same frames decoded with min-max check nodes
RATE_MM_STEPS = [replace(s, flags=s.flags | FLAG_MIN_MAX) for s in RATE_STEPS]

SETS = {"ci": CI_STEPS, "long": LONG_STEPS, "rate": RATE_STEPS, "rate_mm": RATE_MM_STEPS,
        "full": [s for s in RATE_STEPS if s.code.startswith("full")]}


# ----------------------------------------------------------------------------
# Frames
# ----------------------------------------------------------------------------
def load_code(step):
    """The step's code, with its block rows in the step's layer order."""
    code = read_code(os.path.join(CASES, step.code + ".code"))
    if not step.layers:
        return code
    if sorted(step.layers) != list(range(code.mb)):
        raise ValueError(f"{step.code}: layer order {step.layers} is not a permutation")
    place = {row: layer for layer, row in enumerate(step.layers)}
    blocks = [Block(place[b.row], b.col, b.shift, b.h) for b in code.blocks]
    reordered = Code(code.q, code.z, code.mb, code.nb, blocks, name=code.name)
    reordered.check_limits()
    return reordered


class MonitoredTrace(Trace):
    """Trace of the kinds the testbench monitors, optionally of one iteration.

    cnp_in and cnp_out are dropped before formatting, which halves the run
    time of the generator.
    """

    def __init__(self, handle, frame_ids, iteration=None):
        super().__init__(handle, frame_ids=frame_ids)
        self.iteration = iteration

    def _line(self, *fields):
        if fields[0] in (KIND_CNP_IN, KIND_CNP_OUT):
            return
        super()._line(*fields)

    def port(self, frames_idx, it, *rest):
        if self.iteration is None or it == self.iteration:
            super().port(frames_idx, it, *rest)

    def iteration_end(self, frames_idx, it, zero):
        if self.iteration is None or it == self.iteration:
            super().iteration_end(frames_idx, it, zero)


def draw_frames(code, step, count):
    """Channel streams of the first count frames of the step's seed."""
    m = code.bits_per_symbol
    rng = np.random.default_rng(step.seed)
    crc = bool(step.flags & FLAG_CRC_EN)
    info = channel.random_info(rng, count, code.k, m, step.rate_match, crc)
    words = encoder.encoder_for(code)(info)
    if not encoder.check_codewords_galois(code, words).all():
        raise RuntimeError(f"{code.name}: encoder produced a non-codeword")
    rate = channel.code_rate(code, step.rate_match)
    _, quant = channel.awgn_llrs(rng, words, m, step.ebn0, rate)
    return channel.transmitted_stream(quant, code, step.rate_match)


def channel_records(code, job, stream):
    values, _, forced = channel.recover(code, stream, job.rate_match)
    return channel.channel_record(code, values[None], forced)


def front_end(code, job, stream):
    """Channel records and intrinsic lists, exactly as the model decodes them."""
    hard, mags, forced = channel_records(code, job, stream)
    decoder = Decoder(code, job.nm, job.offset, fixed=True, iter_max=job.iter_max,
                      early_stop=bool(job.flags & FLAG_EARLY_STOP), min_max=job.min_max)
    front = decoder.prepare(hard, mags, forced)
    return hard[0], mags[0], forced[0], front["i_sym"][0], front["i_ldr"][0]


def model_trace(code, job, stream, frame_id):
    text = io.StringIO()
    outcome = run_jobs(code, job, stream[None],
                       trace=MonitoredTrace(text, frame_ids=[frame_id]))[0]
    return outcome, text.getvalue()


def continuation_trace(code, job, stream, frame_id, iterations):
    """Messages of the iteration after an early stop.

    The decoder core keeps issuing the next iteration until the zero test
    answers, so its first groups reach the VNU. The model run one iteration
    longer without early stop gives their values.
    """
    hard, mags, forced = channel_records(code, job, stream)
    decoder = Decoder(code, job.nm, job.offset, fixed=True, iter_max=iterations + 1,
                      early_stop=False, min_max=job.min_max)
    text = io.StringIO()
    trace = MonitoredTrace(text, frame_ids=[frame_id], iteration=iterations + 1)
    decoder.decode(hard, mags, forced, trace=trace)
    trace.flush()
    return text.getvalue()


# ----------------------------------------------------------------------------
# Trace condensing
# ----------------------------------------------------------------------------
def condense(trace_text):
    """Per-message records out of TRACE_FORMAT lines.

    Output records: (0 | 3, iter, layer, group, lane, port, count, pairs),
    (4, iter, layer, group, lane, port, decision), (5, iter, ok). A wr_msg
    of count 0 has no trace line, so it is restored from its decision record.
    """
    tokens = trace_text.split()
    if len(tokens) % 11:
        raise ValueError("trace records must have 11 fields")
    rows = np.array(list(map(partial(int, base=16), tokens)), dtype=np.int64).reshape(-1, 11)
    records = []
    pairs = {KIND_VNU_OUT: None, KIND_WR_MSG: None}
    start = 0
    while start < len(rows):
        kind, _, it, layer, group, lane, port, count = (int(v) for v in rows[start, :8])
        where = (it, layer, group, lane, port)
        if kind in (KIND_VNU_OUT, KIND_WR_MSG):
            block = rows[start:start + count]
            if (block[:, 8] != np.arange(count)).any() or (block[:, 7] != count).any() \
                    or (block[:, 2:7] != where).any() or (block[:, 0] != kind).any():
                raise ValueError(f"trace entries out of order at {where}")
            pairs[kind] = (where, count, block[:, 9:11].reshape(-1).tolist())
            start += count
            continue
        if kind == KIND_DECISION:
            vnu, wr = pairs[KIND_VNU_OUT], pairs[KIND_WR_MSG]
            if vnu is None or vnu[0] != where:
                raise ValueError(f"decision without vnu_out at {where}")
            if wr is None or wr[0] != where:
                wr = (where, 0, [])
            records.append((KIND_VNU_OUT,) + where + (vnu[1],) + tuple(vnu[2]))
            records.append((KIND_WR_MSG,) + where + (wr[1],) + tuple(wr[2]))
            records.append((KIND_DECISION,) + where + (int(rows[start, 9]),))
            pairs = {KIND_VNU_OUT: None, KIND_WR_MSG: None}
        elif kind == KIND_ITERATION:
            records.append((KIND_ITERATION, it, int(rows[start, 9])))
        start += 1
    return records


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------
def hexline(values):
    return " ".join(f"{int(v):x}" for v in values) + "\n"


def write_code(out, index, code):
    out.write(hexline((index, code.q, code.z, code.mb, code.nb, len(code.blocks))))
    for b in code.blocks:
        out.write(hexline((b.row, b.col, b.shift, b.h)))


def write_frame(out, frame):
    code, job = frame["code"], frame["job"]
    rm = job.rate_match
    outcome = frame["outcome"]
    out.write(hexline((frame["id"], frame["code_index"], frame["test"], job.nm, job.iter_max,
                       job.flags, job.offset, rm.punct_start, rm.punct_len, rm.short_start,
                       rm.short_len, int(frame["dma_err"]), outcome.iterations,
                       outcome.status, outcome.cpl_flags, int(outcome.success),
                       job.sym_k if job.sym_out else 0)))
    hard, mags, forced, i_sym, i_ldr = frame["front"]
    m = code.bits_per_symbol
    for n in range(code.n):
        mag = [int(v) for v in mags[n]] + [LLR_MAX if forced[n] else 0] * (BITS_MAX - m)
        out.write(hexline([int(forced[n]), hard[n]] + mag))
    for n in range(code.n):
        pairs = []
        for i in range(job.nm):
            pairs += [i_sym[n, i], i_ldr[n, i]]
        out.write(hexline(pairs))
    for start in range(0, code.n, 16):
        out.write(hexline(outcome.decisions[start:start + 16]))
    if job.sym_out:
        sym, ldr, count, gamma = outcome.extrinsic
        for n in range(code.n):
            pairs = []
            for i in range(job.nm):
                pairs += [sym[n, i], ldr[n, i]]
            out.write(hexline([count[n], gamma[n]] + pairs))
    records = frame["records"]
    out.write(hexline((len(records),)))
    for record in records:
        out.write(hexline(record))


def build(steps, path, quiet=False):
    offsets = {False: reset_offsets(), True: reset_offsets(min_max=True)}
    codes, frames = [], []
    code_index = {}
    for step in steps:
        key = (step.code, step.layers)
        if key not in code_index:
            code_index[key] = len(codes)
            codes.append(load_code(step))
        code = codes[code_index[key]]
        offset = offsets[bool(step.flags & FLAG_MIN_MAX)][code.q][step.nm]
        job = Job(step.nm, step.iter_max, step.flags, offset, step.rate_match, step.sym_k)
        pool = 24 if step.need_fail else step.frames
        streams = draw_frames(code, step, pool)
        chosen = range(step.frames)
        if step.need_fail:
            outcomes = run_jobs(code, job, streams)
            chosen = [f for f, o in enumerate(outcomes) if not o.success][:step.frames]
            if len(chosen) < step.frames:
                raise RuntimeError(f"{step.code}: too few failing frames at {step.ebn0} dB")
        for kept, f in enumerate(chosen):
            stream = streams[f]
            frame_id = len(frames)
            outcome, text = model_trace(code, job, stream, frame_id)
            records = condense(text)
            stopped_early = (step.flags & FLAG_EARLY_STOP and outcome.success
                             and outcome.iterations < step.iter_max)
            if stopped_early:
                extra = continuation_trace(code, job, stream, frame_id, outcome.iterations)
                records += [r for r in condense(extra) if r[0] != KIND_ITERATION]
            frames.append({"id": frame_id, "code": code, "code_index": code_index[key],
                           "test": step.test, "job": job, "outcome": outcome,
                           "front": front_end(code, job, stream), "records": records,
                           "dma_err": kept in step.dma_err})
            if not quiet:
                print(f"frame {frame_id:2d} test {step.test} {step.code:20s} nm={step.nm:2d} "
                      f"offset={job.offset:2d} ebn0={step.ebn0} iterations={outcome.iterations} "
                      f"status={outcome.status} records={len(records)}")

    with open(path, "w") as out:
        out.write(hexline((FORMAT_VERSION, len(codes), len(frames))))
        for index, code in enumerate(codes):
            write_code(out, index, code)
        for frame in frames:
            write_frame(out, frame)
    return frames


def main():
    parser = argparse.ArgumentParser(description="decoder core vectors")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "dec", "vectors"))
    parser.add_argument("--set", choices=sorted(SETS), nargs="*", default=["ci"])
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.set:
        build(SETS[name], os.path.join(args.out, name + ".vec"), args.quiet)


if __name__ == "__main__":
    main()
