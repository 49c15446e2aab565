#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : frame vectors and message traces for top-level tests
# ============================================================================
"""Writes build/tb/vectors/<test>/vectors.txt and job_<id>.trace.

Every expected value comes from the fixed-point model. The testbench reads
the files with the formats given in doc/verification.rst, section 3.
"""
import argparse
import dataclasses
import io
import multiprocessing
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.normpath(os.path.join(HERE, "..", ".."))
CASES = os.path.join(REPO, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

from bxbmodel import channel, encoder  # noqa: E402
from bxbmodel.code import read_code  # noqa: E402
from bxbmodel.job import CPL_CRC_CHECKED, CPL_CRC_OK, Job, run_jobs  # noqa: E402
from bxbmodel.rtl_tables import reset_offsets  # noqa: E402
from bxbmodel.trace import KIND_DECISION, KIND_VNU_OUT, KIND_WR_MSG, Trace  # noqa: E402

FLAG_EARLY_STOP = 1
FLAG_CRC_EN = 2
FLAG_HARQ_IN = 4
FLAG_HARQ_OUT = 8
FLAG_MIN_MAX = 16
FLAG_SYM_OUT = 32

STATUS_OK = 0
STATUS_DECODE_FAIL = 1
STATUS_CRC_FAIL = 2

REFERENCE = "ref_gf64_n384"
# A written offset one above the reset value, or one below it at 15
OFFSET_NEIGHBOUR = -2
FIELDS = [16, 64, 256]
ATTEMPTS = 12

# Make runs the other generators beside this one, so two workers by default
JOBS_DEFAULT = 2


# ----------------------------------------------------------------------------
# Frame plan
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Frame:
    code: str
    nm: int
    iter_max: int
    flags: int
    ebn0: float
    seed: int
    punct: tuple = (0, 0)
    short: tuple = (0, 0)
    bad_crc: bool = False
    chain: int = -1          # vector whose soft output is this one's soft input
    chain_word: int = -1     # vector whose codeword this one retransmits
    want: str = ""           # outcome the search must reach
    encode: bool = False     # an encode job of random information
    from_encode: int = -1    # encode vector whose codeword the testbench sends
    offset: int = -1         # table value the test writes, -1 for the reset value
    sym_k: int = 0           # entries per symbol record, 0 without SYM_OUT

    @property
    def min_max(self):
        return not self.encode and bool(self.flags & FLAG_MIN_MAX)


def plan_ref_ebn0():
    frames = []
    seed = 100
    for ebn0 in (1.5, 2.0, 2.5, 3.0, 3.5, 4.0):
        for k in range(3):
            flags = FLAG_EARLY_STOP | (FLAG_CRC_EN if k != 2 else 0)
            frames.append(Frame(REFERENCE, 16, 10 if k != 1 else 4, flags, ebn0, seed))
            seed += 1
    frames.append(Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_CRC_EN, 4.0, seed,
                        bad_crc=True, want="crc_fail"))
    frames.append(Frame(REFERENCE, 16, 3, FLAG_EARLY_STOP | FLAG_CRC_EN, 0.5, seed + 1,
                        want="limit"))
    frames.append(Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP, 3.0, seed + 2, want="early"))
    return [REFERENCE], frames


def plan_gls_ref():
    """The last three frames of ref_ebn0: a CRC failure, the iteration limit
    and an early stop, which every check of that test needs."""
    codes, frames = plan_ref_ebn0()
    return codes, frames[-3:]


def plan_fields():
    codes = ["gf16_z32_n384", "gf256_z16_n128", "gf64_mixed_z32_n384",
             "gf16_dv3_z48_n384", "gf64_dv3_z16_n192", "gf256_z48_n576"]
    nms = [16, 32, 12, 8, 20, 24]
    frames = []
    for index, (code, nm) in enumerate(zip(codes, nms)):
        for k in range(2):
            frames.append(Frame(code, nm, 8, FLAG_EARLY_STOP | FLAG_CRC_EN * k, 4.0 - k,
                                300 + 10 * index + k, want="ok" if k == 0 else ""))
    return codes, frames


def plan_throughput():
    return [REFERENCE], [Frame(REFERENCE, 16, 10, 0, 4.0, 400 + k) for k in range(8)]


def plan_bus_errors():
    frames = [Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_CRC_EN, 3.0, 500 + k)
              for k in range(10)]
    for k in range(2):
        frames.append(Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_HARQ_IN | FLAG_HARQ_OUT,
                            2.0, 510 + k))
    return [REFERENCE], frames


def plan_reset():
    return [REFERENCE], [Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP, 2.5, 600 + k)
                         for k in range(6)]


def plan_dr1_early_stop():
    frames = [Frame(REFERENCE, 16, 12, FLAG_EARLY_STOP, 3.0, 700 + k, want="early")
              for k in range(4)]
    frames += [Frame(REFERENCE, 16, 10, 0, 3.0, 710 + k) for k in range(2)]
    return [REFERENCE], frames


def plan_dr3_short():
    frames = [Frame(REFERENCE, 16, 6, FLAG_EARLY_STOP, 2.0, 800),
              Frame("gf64_mixed_z32_n384", 32, 4, FLAG_EARLY_STOP, 1.5, 801, want="short"),
              Frame("gf64_mixed_z32_n384", 32, 4, 0, 2.5, 802, want="short")]
    return [REFERENCE, "gf64_mixed_z32_n384"], frames


def plan_abort():
    frames = [Frame(REFERENCE, 16, 10, FLAG_HARQ_IN | FLAG_HARQ_OUT, 2.5, 900 + k)
              for k in range(2)]
    frames += [Frame(REFERENCE, 16, 10, 0, 3.0, 902 + k) for k in range(4)]
    return [REFERENCE], frames


def plan_code_swap():
    codes = [REFERENCE, "gf64_mixed_z32_n384", "gf16_z32_n384", "gf256_z16_n128"]
    nms = [16, 12, 8, 16]
    frames = []
    for index, (code, nm) in enumerate(zip(codes, nms)):
        for k in range(4):
            frames.append(Frame(code, nm, 8, FLAG_EARLY_STOP, 3.0, 1000 + 10 * index + k))
    return codes, frames


def plan_harq_chain():
    frames = []
    for pair in range(2):
        first = 2 * pair
        frames.append(Frame(REFERENCE, 16, 6, FLAG_EARLY_STOP | FLAG_HARQ_OUT, 0.5,
                            1100 + first))
        frames.append(Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_HARQ_IN | FLAG_HARQ_OUT,
                            0.5, 1101 + first, chain=first, chain_word=first))
    return [REFERENCE], frames


def plan_abort_wrap():
    return ["gf16_z16_n64"], [Frame("gf16_z16_n64", 8, 6, FLAG_EARLY_STOP, 4.0, 1200 + k)
                              for k in range(6)]


def plan_abort_late():
    code = "gf16_z16_n64"
    frames = [Frame(code, 8, 6, 0, 4.0, 1700 + k) for k in range(4)]
    frames.append(Frame(code, 8, 24, 0, 3.0, 1704))
    frames += [Frame(code, 0, 0, 0, 0.0, 1705 + k, encode=True) for k in range(2)]
    return [code], frames


def plan_abort_enc():
    code = "gf16_z16_n64"
    return [code], [Frame(code, 0, 0, 0, 0.0, 2200 + k, encode=True) for k in range(6)]


def plan_abort_bus_error():
    """Decodes of gf16_z16_n64 for the decision write, HARQ decodes of
    gf16_z32_n384 for the reads of several bursts, encodes of gf16_z16_n64
    and of gf256_dense_z64_n512, whose information takes two bursts."""
    small, large, dense = "gf16_z16_n64", "gf16_z32_n384", "gf256_dense_z64_n512"
    frames = [Frame(small, 8, 6, 0, 4.0, 2300 + k) for k in range(2)]
    frames += [Frame(large, 8, 6, FLAG_HARQ_IN | FLAG_HARQ_OUT, 3.0, 2302 + k) for k in range(2)]
    frames += [Frame(small, 0, 0, 0, 0.0, 2304 + k, encode=True) for k in range(2)]
    frames += [Frame(dense, 0, 0, 0, 0.0, 2306, encode=True)]
    return [small, large, dense], frames


def plan_short_column():
    frames = [Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_CRC_EN, 2.5, 1300,
                    short=(0, 64)),
              Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_CRC_EN, 3.0, 1301,
                    short=(0, 64), punct=(320, 64)),
              Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_HARQ_OUT, 2.5, 1302,
                    short=(64, 64))]
    return [REFERENCE], frames


# Every test code, in the order the load_rate test prints them
LOAD_RATE_CODES = ["gf16_z16_n64", "gf16_z32_n384", "gf16_dv3_z48_n384", "gf64_dv3_z16_n192",
                   REFERENCE, "gf64_mixed_z32_n384", "gf256_z16_n128", "gf256_z48_n576"]
LOAD_RATE_NM = (4, 16, 32)


def plan_load_rate():
    """Two frames per code and nm at 10 fixed iterations, the second loading behind the first."""
    frames = []
    seed = 1400
    for code in LOAD_RATE_CODES:
        q = read_code(os.path.join(CASES, code + ".code")).q
        for nm in LOAD_RATE_NM:
            if nm > q:
                continue
            for k in range(2):
                frames.append(Frame(code, nm, 10, 0, 4.0, seed))
                seed += 1
    return LOAD_RATE_CODES, frames


RANDOM_CODES = [REFERENCE, "gf16_z16_n64", "gf16_z32_n384", "gf16_dv3_z48_n384",
                "gf64_dv3_z16_n192", "gf64_mixed_z32_n384", "gf256_z16_n128", "gf256_z48_n576"]
# Codes of the random test that only encode jobs use, neither encodable: a
# weight-3 first parity column of three shifts and a singular circulant
RANDOM_ENCODE_ONLY = ["gf64_w3_z48_n480", "gf64_singular_z16_n64"]
RANDOM_LIMITS = [1, 2, 3, 4, 5, 6, 8, 10, 12, 16, 20, 24, 32]

# Model and simulation time grow with edges * nm * iterations; frames above
# this budget get a lower iteration limit.
RANDOM_COST_MAX = 130_000


def random_frame(rng, code_name, code, seed):
    """One frame of the random pool with its rate matching and flags."""
    q, z, n, k = code.q, code.z, code.n, code.k
    nm = rng.randint(4, min(32, q))
    edges = len(code.blocks) * z
    limits = [it for it in RANDOM_LIMITS if edges * nm * it <= RANDOM_COST_MAX] or [1]
    iter_max = rng.choice(limits)
    flags = 0
    if rng.random() < 0.7:
        flags |= FLAG_EARLY_STOP
    if rng.random() < 0.4:
        flags |= FLAG_CRC_EN
    if rng.random() < 0.25:
        flags |= FLAG_HARQ_IN
    if rng.random() < 0.3:
        flags |= FLAG_HARQ_OUT

    # Shortening stays clear of the CRC bytes at the end of the information part
    short, punct = (0, 0), (0, 0)
    if rng.random() < 0.35:
        if rng.random() < 0.5 and k // z >= 2:
            column = rng.randrange(0, k // z - 1)
            short = (column * z, z)
        else:
            start = rng.randrange(0, k // 2)
            short = (start, rng.randint(1, min(2 * z, k - 12 - start)))
    if rng.random() < 0.35:
        start = rng.randrange(k, n - 1)
        punct = (start, rng.randint(1, min(z, n - start)))
    bad_crc = bool(flags & FLAG_CRC_EN) and rng.random() < 0.2
    return Frame(code_name, nm, iter_max, flags, round(rng.uniform(1.0, 4.5), 1), seed,
                 punct=punct, short=short, bad_crc=bad_crc)


def plan_random():
    """Directed frames for every corner the random test needs, then a drawn pool."""
    es, crc, h_in, h_out, mm = (FLAG_EARLY_STOP, FLAG_CRC_EN, FLAG_HARQ_IN, FLAG_HARQ_OUT,
                                FLAG_MIN_MAX)
    frames = [
        Frame("gf16_z16_n64", 16, 32, crc, 3.0, 1400, want="ok"),
        Frame("gf16_z16_n64", 4, 1, 0, 2.0, 1401),
        Frame("gf16_z32_n384", 16, 20, es | crc, 3.0, 1402, want="ok"),
        Frame("gf16_dv3_z48_n384", 12, 12, es, 3.0, 1403),
        Frame("gf64_dv3_z16_n192", 20, 8, es | h_in | h_out, 2.5, 1404),
        Frame("gf64_mixed_z32_n384", 32, 4, es | crc, 4.0, 1405, bad_crc=True, want="crc_fail"),
        Frame("gf256_z48_n576", 24, 4, es, 3.5, 1406),
        Frame("gf256_z16_n128", 32, 32, es, 2.5, 1407, want="early"),
        Frame(REFERENCE, 16, 10, es | crc, 3.0, 1408, short=(64, 64), punct=(320, 64)),
        Frame("gf16_z32_n384", 8, 10, es | h_out, 3.0, 1409, short=(64, 32)),
        Frame("gf256_z16_n128", 12, 6, es | crc, 3.0, 1410, short=(5, 7), punct=(100, 20)),
        Frame(REFERENCE, 16, 3, es | crc, 0.5, 1411, want="limit"),
        Frame("gf64_dv3_z16_n192", 5, 24, es, 1.0, 1412, want="limit"),
        Frame("gf16_z16_n64", 16, 32, es | h_in, 1.0, 1413),
        Frame("gf64_mixed_z32_n384", 32, 6, mm | es | crc | h_in | h_out, 3.0, 1414),
        Frame("gf256_z48_n576", 16, 4, mm | es, 3.5, 1415, short=(48, 48), punct=(500, 40)),
    ]
    codes = {name: read_code(os.path.join(CASES, name + ".code")) for name in RANDOM_CODES}
    rng = random.Random(1450)
    # The mode has a generator of its own, so the pool draws as it did
    # before min-max mode
    modes = random.Random(1451)
    for index in range(22):
        name = rng.choice(RANDOM_CODES)
        frame = random_frame(rng, name, codes[name], 1450 + index)
        if modes.random() < 0.4:
            frame.flags |= mm
        frames.append(frame)

    # Two encode vectors of every code, the CRC on the second
    for index, name in enumerate(RANDOM_CODES + RANDOM_ENCODE_ONLY):
        for k in range(2):
            frames.append(Frame(name, 0, 0, crc * k, 0.0, 1480 + 2 * index + k, encode=True))
    return RANDOM_CODES + RANDOM_ENCODE_ONLY, frames


def plan_minmax():
    """Min-max frames of every field, the saturation corners and a written offset_mm.

    The frame of field 0 at nm 8 runs with offset_mm 15 written to the
    table, and the one of field 1 at nm 20 with a value next to the reset
    one. An EMS frame at field 0 and nm 8 shows that the EMS table is left
    alone, and two encode vectors serve descriptors with flag bit 4 set."""
    es, crc, mm = FLAG_EARLY_STOP, FLAG_CRC_EN, FLAG_MIN_MAX
    small16, small64, small256 = "gf16_z16_n64", "gf64_dv3_z16_n192", "gf256_z16_n128"
    frames = [
        Frame(small16, 16, 8, mm | es | crc, 3.0, 2200, want="ok"),
        Frame(small16, 8, 4, mm, 8.0, 2201, offset=15, want="saturate"),
        Frame(small16, 8, 6, es, 3.0, 2202, want="ok"),
        Frame(REFERENCE, 16, 10, mm | es | crc, 3.0, 2203, want="ok"),
        Frame(small64, 20, 6, mm | es, 3.5, 2204, offset=OFFSET_NEIGHBOUR, want="ok"),
        Frame(small256, 32, 8, mm | es, 3.0, 2205, want="ok"),
        Frame(small256, 12, 4, mm | es, 1.0, 2206, want="limit"),
        Frame(small16, 0, 0, crc, 0.0, 2207, encode=True),
        Frame(small16, 0, 0, 0, 0.0, 2208, encode=True),
    ]
    return [small16, REFERENCE, small64, small256], frames


def plan_mode_switch():
    """EMS and min-max frames in turn, on one code and then across codes."""
    mm = FLAG_MIN_MAX
    small16, small256 = "gf16_z16_n64", "gf256_z16_n128"
    plan = [(REFERENCE, 16, 0), (REFERENCE, 16, mm), (REFERENCE, 16, 0), (REFERENCE, 16, mm),
            (small256, 16, 0), (small16, 16, mm), (REFERENCE, 12, 0), (small256, 16, mm),
            (small16, 8, 0)]
    frames = [Frame(code, nm, 5, flags, 3.0, 2300 + k) for k, (code, nm, flags) in enumerate(plan)]
    return [REFERENCE, small16, small256], frames


def plan_irq():
    return ["gf16_z16_n64"], [Frame("gf16_z16_n64", 8, 4, FLAG_EARLY_STOP, 4.0, 1500 + k)
                              for k in range(6)]


def plan_priority():
    return [REFERENCE], [Frame(REFERENCE, 16, 2, 0, 3.0, 1600 + k) for k in range(4)]


def plan_encode():
    """Encode jobs, each successful one followed by a decode of its codeword.

    Four spare reference encodes serve the abort, the bus errors and the
    encode in place, and two reference decode jobs run among the encodes."""
    codes = [REFERENCE, "gf16_z16_n64", "gf256_z16_n128", "gf64_mixed_z32_n384",
             "gf256_dense_z64_n512", "gf16_z32_n384", "gf64_w3_z48_n480",
             "gf64_singular_z16_n64", "gf16_dv3_z48_n384"]
    counts = [4, 2, 2, 2, 2, 1, 1, 1, 1]
    frames = []
    seed = 1400
    for code, count in zip(codes, counts):
        for k in range(count):
            frames.append(Frame(code, 0, 0, FLAG_CRC_EN * (k % 2), 0.0, seed, encode=True))
            seed += 1
    mains = len(frames)
    for k in range(4):
        frames.append(Frame(REFERENCE, 0, 0, 0, 0.0, seed, encode=True))
        seed += 1
    for k in range(2):
        frames.append(Frame(REFERENCE, 16, 10, FLAG_EARLY_STOP | FLAG_CRC_EN, 3.0, seed))
        seed += 1
    for vid in range(mains):
        code = read_code(os.path.join(CASES, frames[vid].code + ".code"))
        if code.encodable():
            frames.append(Frame(frames[vid].code, min(16, code.q), 8,
                                FLAG_EARLY_STOP | frames[vid].flags, 5.0, seed,
                                from_encode=vid, want="ok"))
            seed += 1
    return codes, frames


def plan_enc_rate():
    return [REFERENCE], [Frame(REFERENCE, 0, 0, 0, 0.0, 1500 + k, encode=True)
                         for k in range(12)]


def plan_regs():
    code = "gf16_z16_n64"
    return [code], [Frame(code, 16, 10, FLAG_EARLY_STOP, 4.0, 2100 + k, want="ok")
                    for k in range(4)]


# ----------------------------------------------------------------------------
# Symbol soft output
# ----------------------------------------------------------------------------
SMALL16 = "gf16_z16_n64"
SMALL_DV3 = "gf16_dv3_z16_n64"
MIXED64 = "gf64_dv3_z16_n192"
SMALL256 = "gf256_z16_n128"
LARGE256 = "gf256_z48_n576"


def plan_sym_out():
    """Records of every field, both modes, both column weights and all five strides."""
    es, mm = FLAG_EARLY_STOP, FLAG_MIN_MAX
    frames = [
        Frame(SMALL16, 16, 8, es, 3.0, 3000, sym_k=16, want="ok"),
        Frame(SMALL16, 8, 6, mm | es, 3.0, 3001, sym_k=1),
        Frame(MIXED64, 20, 6, es, 3.0, 3002, sym_k=7, short=(16, 16), punct=(180, 12)),
        Frame(MIXED64, 12, 4, mm, 3.0, 3003, sym_k=12, short=(0, 16), punct=(176, 16)),
        Frame(SMALL256, 32, 6, es, 3.0, 3004, sym_k=32),
        Frame(SMALL256, 24, 6, mm | es, 3.0, 3005, sym_k=23),
        Frame(SMALL_DV3, 16, 6, es, 3.0, 3006, sym_k=15),
        Frame(SMALL_DV3, 6, 3, mm, 2.5, 3007, sym_k=6),
        Frame(MIXED64, 16, 8, es, 8.0, 3008, sym_k=16, want="early1"),
        Frame(SMALL256, 12, 1, 0, 3.0, 3009, sym_k=8),
        Frame(SMALL16, 4, 3, es, 0.5, 3010, sym_k=4, want="limit"),
    ]
    return [SMALL16, MIXED64, SMALL256, SMALL_DV3], frames


def plan_sym_small():
    """Short frames of GF(16) at N = 64 whose soft pass is shorter than the
    output stage's start, with dv = 2 and with dv = 3 in every column."""
    es, mm = FLAG_EARLY_STOP, FLAG_MIN_MAX
    frames = [Frame(SMALL16, 4, 4, es, 3.5, 3100 + k, sym_k=(4, 1, 3, 4)[k]) for k in range(4)]
    frames += [Frame(SMALL16, 4, 2, mm, 3.0, 3104, sym_k=4)]
    frames += [Frame(SMALL_DV3, 4, 4, es, 3.5, 3105 + k, sym_k=(4, 2, 4)[k]) for k in range(3)]
    frames += [Frame(SMALL_DV3, 4, 1, mm, 3.0, 3108, sym_k=4)]
    return [SMALL16, SMALL_DV3], frames


def plan_sym_abort():
    """Flagged and plain frames of GF(16) at N = 64 without early stop, so a
    decode lasts six iterations, and one flagged frame of N = 576 at nm 32,
    whose soft pass is the longest."""
    frames = [Frame(SMALL16, 8, 6, 0, 4.0, 3200 + k, sym_k=8) for k in range(4)]
    frames += [Frame(SMALL16, 8, 6, FLAG_EARLY_STOP, 4.0, 3204 + k) for k in range(4)]
    frames += [Frame(LARGE256, 32, 1, 0, 3.0, 3208, sym_k=32)]
    return [SMALL16, LARGE256], frames


def plan_sym_mix():
    """Reference frames with and without the flag, early stops at iteration
    2, then frames of N = 576 at K = nm = 32 and a reference frame with
    HARQ output."""
    es = FLAG_EARLY_STOP
    frames = [
        Frame(REFERENCE, 16, 10, es, 2.5, 3300, sym_k=16),
        Frame(REFERENCE, 16, 10, es, 4.0, 3301, want="stop2"),
        Frame(REFERENCE, 16, 10, es, 3.0, 3302),
        Frame(REFERENCE, 16, 10, 0, 3.0, 3303, sym_k=16),
        Frame(REFERENCE, 16, 10, es, 3.5, 3304, sym_k=5),
        Frame(REFERENCE, 16, 10, es, 4.0, 3305, want="stop2"),
    ]
    frames += [Frame(LARGE256, 32, 4, 0, 3.0, 3306 + k, sym_k=32) for k in range(4)]
    frames.append(Frame(REFERENCE, 16, 10, es | FLAG_HARQ_OUT, 3.0, 3310))
    return [REFERENCE, LARGE256], frames


def plan_sym_throughput():
    """The frames of the throughput test with symbol output at K = 16."""
    return [REFERENCE], [Frame(REFERENCE, 16, 10, 0, 4.0, 400 + k, sym_k=16) for k in range(8)]


def plan_sym_fields():
    es = FLAG_EARLY_STOP
    frames = [Frame(SMALL16, 8, 4, es, 4.0, 3400 + k, sym_k=8) for k in range(4)]
    frames += [Frame(SMALL16, 16, 4, es, 4.0, 3404, sym_k=16)]
    return [SMALL16], frames


# Tests whose decode vectors carry the lists E(n), so the testbench can draw
# K and the flag per job
SYM_LIST_PLANS = {"random", "sym_out", "sym_small", "sym_abort", "sym_mix", "sym_throughput",
                  "sym_fields"}


PLANS = {
    "ref_ebn0": plan_ref_ebn0,
    "fields": plan_fields,
    "throughput": plan_throughput,
    "bus_errors": plan_bus_errors,
    "reset": plan_reset,
    "dr1_early_stop": plan_dr1_early_stop,
    "dr3_short": plan_dr3_short,
    "abort": plan_abort,
    "code_swap": plan_code_swap,
    "harq_chain": plan_harq_chain,
    "abort_wrap": plan_abort_wrap,
    "abort_late": plan_abort_late,
    "abort_queued": plan_abort_late,
    "abort_enc": plan_abort_enc,
    "abort_bus_error": plan_abort_bus_error,
    "short_column": plan_short_column,
    "random": plan_random,
    "irq": plan_irq,
    "priority": plan_priority,
    "encode": plan_encode,
    "enc_rate": plan_enc_rate,
    "regs": plan_regs,
    "minmax": plan_minmax,
    "mode_switch": plan_mode_switch,
    "sym_out": plan_sym_out,
    "sym_small": plan_sym_small,
    "sym_abort": plan_sym_abort,
    "sym_mix": plan_sym_mix,
    "sym_throughput": plan_sym_throughput,
    "sym_fields": plan_sym_fields,
}

# Plans of tests outside CI, written only when named
EXTRA_PLANS = {
    "load_rate": plan_load_rate,
    "gls_ref": plan_gls_ref,
}


# ----------------------------------------------------------------------------
# Frames through the model
# ----------------------------------------------------------------------------
def offset_tables():
    """Reset values of the EMS and min-max offset tables, by mode (1 for min-max) and q."""
    return [reset_offsets(min_max=mode) for mode in (False, True)]


def frame_offset(frame, q, offsets):
    """Offset of the frame's mode, field and nm that the model decodes with."""
    reset = offsets[frame.min_max][q][frame.nm]
    if frame.offset == OFFSET_NEIGHBOUR:
        return reset + 1 if reset < 15 else reset - 1
    return reset if frame.offset < 0 else frame.offset


def llr_bytes(llr, rng):
    """Buffer bytes: bits [7:6] carry noise and an LLR of -31 is sometimes -32."""
    data = np.array([channel.llr_byte(v) for v in llr], dtype=np.int64)
    data[(llr == -31) & (rng.random(llr.size) < 0.5)] = 0x20
    data |= rng.integers(0, 4, size=llr.size) << 6
    return data


@dataclasses.dataclass
class Message:
    count: int = 0
    entries: list = dataclasses.field(default_factory=list)
    decision: int = 0


def parse_trace(text):
    """vnu_out and wr_msg messages of one frame, keyed by position."""
    u, v = {}, {}
    for line in text.splitlines():
        kind, _, it, layer, group, lane, port, count, index, sym, ldr = (
            int(tok, 16) for tok in line.split())
        key = (it, layer, group, port, lane)
        if kind == KIND_VNU_OUT:
            msg = u.setdefault(key, Message(count))
            msg.entries.append((sym, ldr))
        elif kind == KIND_WR_MSG:
            msg = v.setdefault(key, Message(count))
            msg.entries.append((sym, ldr))
        elif kind == KIND_DECISION:
            v.setdefault(key, Message()).decision = sym
    return u, v


def model_job(frame, offset, rate_match, lists):
    """The model's job. With lists the model also forms E(n) and packs the
    records, at the frame's K or at K = nm where the frame has no flag."""
    if not lists:
        return Job(frame.nm, frame.iter_max, frame.flags, offset, rate_match)
    return Job(frame.nm, frame.iter_max, frame.flags | FLAG_SYM_OUT, offset, rate_match,
               sym_k=frame.sym_k or frame.nm)


def symbol_lists(outcome, n, nm):
    """count, gamma and nm entries (symbol times 32 plus LDR) of E(n) for
    every symbol, as the model gives them."""
    sym, ldr, count, gamma = (np.asarray(part, dtype=np.int64) for part in outcome.extrinsic)
    if count.shape != (n,) or gamma.shape != (n,) or sym.shape != (n, nm) or ldr.shape != (n, nm):
        raise RuntimeError(f"model lists of shape {count.shape} {gamma.shape} {sym.shape} "
                           f"{ldr.shape}, expected N = {n} and nm = {nm}")
    live = np.arange(nm)[None, :] < count[:, None]
    return count, gamma, np.where(live, (sym << 5) | ldr, 0)


def run_frame(code, frame, offset, soft_in, rng, words, lists=False):
    m = code.bits_per_symbol
    rate_match = channel.RateMatch(frame.punct[0], frame.punct[1], frame.short[0],
                                   frame.short[1])
    if frame.from_encode >= 0:
        word = words[frame.from_encode]
    elif frame.chain_word >= 0:
        word = words[frame.chain_word]
    else:
        info = channel.random_info(rng, 1, code.k, m, rate_match,
                                   bool(frame.flags & FLAG_CRC_EN))
        if frame.bad_crc:
            info[0, code.k - 1] ^= 1
        word = encoder.encoder_for(code)(info)[0]
    _, quant = channel.awgn_llrs(rng, word[None, :], m, frame.ebn0,
                                 channel.code_rate(code, rate_match))
    llr = channel.transmitted_stream(quant, code, rate_match)[0]
    job = model_job(frame, offset, rate_match, lists)
    handle = io.StringIO()
    outcome = run_jobs(code, job, llr[None, :], None if soft_in is None else soft_in[None, :],
                       trace=Trace(handle))[0]
    u, v = parse_trace(handle.getvalue())
    return word, llr, outcome, u, v


def saturated(u, v, q, offset):
    """An LDR of 31 in a message, and a message whose gamma_mm reaches past 31."""
    messages = list(u.values()) + list(v.values())
    at_top = any(ldr == 31 for msg in messages for _, ldr in msg.entries)
    clipped = any(msg.count < q and msg.entries[-1][1] + offset > 31 for msg in messages)
    return at_top and clipped


def reached(frame, outcome, u, v, q, offset):
    if frame.want == "saturate":
        return saturated(u, v, q, offset)
    shorts = sum(1 for msg in v.values() if msg.count < frame.nm)
    return {
        "": True,
        "ok": outcome.status == STATUS_OK,
        "crc_fail": outcome.status == STATUS_CRC_FAIL,
        "limit": outcome.status == STATUS_DECODE_FAIL,
        "early": outcome.status == STATUS_OK and 1 < outcome.iterations < frame.iter_max,
        "early1": outcome.status == STATUS_OK and outcome.iterations == 1 < frame.iter_max,
        "stop2": outcome.status == STATUS_OK and outcome.iterations == 2,
        "short": shorts > 0,
    }[frame.want]


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def hex_bytes(values):
    values = [int(v) & 0xFF for v in values]
    lines = []
    for start in range(0, len(values), 32):
        lines.append(" ".join(f"{v:02x}" for v in values[start:start + 32]))
    return f"{len(values)}\n" + "\n".join(lines)


def trace_lines(kind, messages, nm):
    lines = []
    for key in sorted(messages):
        msg = messages[key]
        it, layer, group, port, lane = key
        entries = [(s << 5) | l for s, l in msg.entries] + [0] * (nm - len(msg.entries))
        lines.append(f"{kind} {it} {layer} {group} {port} {lane} {msg.count} {msg.decision} "
                     + " ".join(f"{e:04x}" for e in entries))
    return lines


def encode_vector(name, vid, code_def, code, frame, words):
    """Records of one encode job: information, expected status and codeword."""
    rng = np.random.default_rng(frame.seed)
    info = channel.random_info(rng, 1, code.k, code.bits_per_symbol, None,
                               bool(frame.flags & FLAG_CRC_EN))[0]
    outcome = encoder.encode_job(code, info)
    word = [] if outcome.codeword is None else outcome.codeword
    if outcome.codeword is not None:
        if not encoder.check_codewords_galois(code, outcome.codeword[None, :]).all():
            raise RuntimeError(f"{name} vector {vid} is not a codeword")
        words[vid] = outcome.codeword
    print(f"{name:15s} vector {vid:2d}: {frame.code:20s} encode status {outcome.status}")
    return [f"encode {vid} {code_def} {outcome.status}",
            "info " + hex_bytes(info),
            "word " + hex_bytes(word)]


def relative_llrs(code, frame, llr, word):
    """LLRs with the sign of each codeword bit taken out.

    The testbench multiplies them by the signs of the codeword that the
    design wrote, which gives back the model's LLRs when the two agree."""
    if frame.punct[1] or frame.short[1]:
        raise RuntimeError("a decode of an encoded word has no rate matching")
    bits = channel.symbols_to_bits(np.asarray(word)[None, :], code.bits_per_symbol)[0]
    return np.asarray(llr) * (1 - 2 * bits)


def symbol_records(code, frame, outcome):
    """K, the lists E(n) and, for a flagged frame, the model's record bytes."""
    count, gamma, entries = symbol_lists(outcome, code.n, frame.nm)
    lines = [f"symk {frame.sym_k}", f"symlist {code.n}"]
    for n in range(code.n):
        lines.append(f"{count[n]} {gamma[n]} " + " ".join(f"{e:04x}" for e in entries[n]))
    packed = [] if not frame.sym_k else np.asarray(outcome.symbols, dtype=np.int64)
    stride = 16 * ((2 + 2 * frame.sym_k + 15) // 16)
    if frame.sym_k and len(packed) != code.n * stride:
        raise RuntimeError(f"model wrote {len(packed)} record bytes, expected {code.n * stride}")
    lines.append("symout " + hex_bytes(packed))
    return lines


def make_test(name, out_dir, offsets):
    code_names, frames = {**PLANS, **EXTRA_PLANS}[name]()
    directory = os.path.join(out_dir, name)
    os.makedirs(directory, exist_ok=True)
    codes = [read_code(os.path.join(CASES, c + ".code")) for c in code_names]
    index = {c: i for i, c in enumerate(code_names)}
    out = []
    for d, code in enumerate(codes):
        out.append(f"code {d} {code.q} {code.z} {code.mb} {code.nb} {len(code.blocks)}")
        out += [f"{b.row} {b.col} {b.shift} {b.h}" for b in code.blocks]
        out.append(f"codename {d} {code_names[d]} {int(code.encodable())}")
    # Reset values of the tables; min-max ones only where a frame uses them.
    # The table holds one value per mode, field and nm, so the frames of one
    # test must agree on it.
    used = {}
    for frame in frames:
        if frame.encode:
            continue
        q = codes[index[frame.code]].q
        key = (int(frame.min_max), q, frame.nm)
        value = frame_offset(frame, q, offsets)
        if used.setdefault(key, value) != value:
            raise RuntimeError(f"{name}: two offsets for mode, q and nm {key}")
    for mode, q, nm in sorted(used):
        kind = ("offset", "offset_mm")[mode]
        out.append(f"{kind} {FIELDS.index(q)} {nm} {offsets[mode][q][nm]}")

    words, soft_out = {}, {}
    for vid, frame in enumerate(frames):
        code = codes[index[frame.code]]
        if frame.encode:
            out += encode_vector(name, vid, index[frame.code], code, frame, words)
            continue
        n_bits = code.n * code.bits_per_symbol
        offset = frame_offset(frame, code.q, offsets)
        for attempt in range(ATTEMPTS):
            rng = np.random.default_rng(frame.seed * 1000 + attempt)
            soft_in = None
            if frame.chain >= 0:
                soft_in = soft_out[frame.chain]
            elif frame.flags & FLAG_HARQ_IN:
                soft_in = rng.integers(-40, 41, size=n_bits)
            word, llr, outcome, u, v = run_frame(code, frame, offset, soft_in, rng, words,
                                                 lists=name in SYM_LIST_PLANS)
            if reached(frame, outcome, u, v, code.q, offset):
                break
        else:
            raise RuntimeError(f"{name} vector {vid} never reached '{frame.want}'")
        if not encoder.check_codewords_galois(code, word[None, :]).all():
            raise RuntimeError(f"{name} vector {vid} is not a codeword")
        words[vid] = word
        if frame.flags & FLAG_HARQ_OUT:
            soft_out[vid] = np.asarray(outcome.soft_out)

        v_short = sum(1 for msg in v.values() if msg.count < frame.nm)
        flags = frame.flags | (FLAG_SYM_OUT if frame.sym_k else 0)
        out.append(f"job {vid} {index[frame.code]} {frame.nm} {frame.iter_max} {flags} "
                   f"{frame.punct[0]} {frame.punct[1]} {frame.short[0]} {frame.short[1]} "
                   f"{offset}")
        out.append("llr " + hex_bytes(llr_bytes(llr, rng)))
        out.append("softin " + hex_bytes([] if soft_in is None else soft_in))
        out.append(f"expect {outcome.status} {outcome.iterations} "
                   f"{outcome.cpl_flags & CPL_CRC_CHECKED and 1} "
                   f"{outcome.cpl_flags & CPL_CRC_OK and 1} {len(u)} {len(v)} {v_short}")
        out.append("dec " + hex_bytes(outcome.decisions))
        out.append("softout " + hex_bytes(soft_out[vid] if vid in soft_out else []))
        if name in SYM_LIST_PLANS:
            out += symbol_records(code, frame, outcome)
        if frame.from_encode >= 0:
            out.append(f"llrrel {frame.from_encode} "
                       + hex_bytes(relative_llrs(code, frame, llr, words[frame.from_encode])))
        with open(os.path.join(directory, f"job_{vid}.trace"), "w") as handle:
            handle.write("\n".join(trace_lines("u", u, frame.nm) + trace_lines("v", v, frame.nm))
                         + "\n")
        print(f"{name:15s} vector {vid:2d}: {frame.code:20s} nm {frame.nm:2d} "
              f"{('EMS', 'min-max')[frame.min_max]:7s} offset {offset:2d} "
              f"Eb/N0 {frame.ebn0:3.1f} status {outcome.status} iterations {outcome.iterations} "
              f"short {v_short}" + (f" K {frame.sym_k}" if frame.sym_k else ""))
    with open(os.path.join(directory, "vectors.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(REPO, "build", "tb", "vectors"))
    parser.add_argument("--tests", default=",".join(PLANS))
    parser.add_argument("--jobs", type=int, default=JOBS_DEFAULT)
    args = parser.parse_args()
    offsets = offset_tables()
    names = args.tests.split(",")
    for name in names:
        if name not in PLANS and name not in EXTRA_PLANS:
            sys.exit(f"gen_vectors: no test named {name}")
    try:
        with multiprocessing.Pool(max(1, min(args.jobs, len(names)))) as pool:
            pool.starmap(make_test, [(name, args.out, offsets) for name in names])
    except RuntimeError as error:
        sys.exit(f"gen_vectors: {error}")


if __name__ == "__main__":
    main()
