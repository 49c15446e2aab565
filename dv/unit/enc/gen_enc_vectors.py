#!/usr/bin/env python3
# ============================================================================
# gen_enc_vectors.py : encoder unit frames and codewords from the model
# ============================================================================
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, CASES)

from bxbmodel import encoder  # noqa: E402
from bxbmodel.code import read_code  # noqa: E402
from gen_codes import generic_code  # noqa: E402

FORMAT_VERSION = 1

# Frame kinds
NORMAL = 0
READ_ERROR = 1      # argument: information beat that carries the error
WRITE_ERROR = 2     # the codeword's write response has err set
ABORT = 3           # information held until the abort, argument: cycles after the command
RATE = 4            # back to back without back-pressure, interval measured
ABORT_ENCODING = 5  # code-table rows held, abort after the information has arrived

# One code of each field at each circulant size, drawn with fixed seeds. The
# shapes keep N within 576 and every row weight between 4 and 8.
SHAPES = {16: (6, 12, 3), 32: (4, 12, 2), 48: (3, 8, 3), 64: (2, 6, 2)}

# Code files that add a case: the reference code, one-term C, weight-3 first
# columns of two terms, and the dense inverse
CASE_FILES = ["ref_gf64_n384", "gf16_z32_n384", "gf64_mixed_z32_n384",
              "gf64_dv3_z16_n192", "gf256_dense_z64_n512", "gf16_z16_n64"]


def drawn_codes():
    codes = []
    for q in (16, 64, 256):
        for z, (mb, nb, first_weight) in SHAPES.items():
            codes.append(generic_code(f"unit_gf{q}_z{z}", q, z, mb, nb, [2] * (nb - mb),
                                      first_weight, seed=q * 1000 + z, tries=4, max_length=4,
                                      paired_first=first_weight == 3))
    return codes


def random_codes(count, seed):
    """Encodable codes of random shape for the long run."""
    import random
    rng = random.Random(seed)
    codes = []
    while len(codes) < count:
        q = rng.choice((16, 64, 256))
        z = rng.choice((16, 32, 48, 64))
        mb = rng.randint(2, 12)
        nb_max = min(576 // z, 4 * mb, 36)
        if nb_max <= mb + 1:
            continue
        nb = rng.randint(mb + 1, nb_max)
        info = [rng.choice((2, 2, 3)) for _ in range(nb - mb)]
        first = rng.choice((2, 3))
        edges = (sum(info) + first + 2 * (mb - 1)) * z
        if edges > 1152:
            continue
        try:
            code = generic_code(f"long_{len(codes)}", q, z, mb, nb, info, first,
                                seed=rng.randrange(1 << 30), tries=6, max_length=4,
                                paired_first=first == 3)
        except TypeError:
            continue
        codes.append(code)
    return codes


def code_lines(index, code):
    solve = code.dual_diagonal()["solve"]
    lines = [f"{index:x} {code.q:x} {code.z:x} {code.mb:x} {code.nb:x} {len(code.blocks):x}"]
    lines += [f"{b.row:x} {b.col:x} {b.shift:x} {b.h:x}" for b in code.blocks]
    lines.append(" ".join(f"{solve[key]:x}" for key in
                          ("c", "kappa", "beta", "tau", "delta", "length")))
    return lines


def hex_words(values):
    values = [int(v) for v in values]
    return [" ".join(f"{v:02x}" for v in values[i:i + 32]) for i in range(0, len(values), 32)]


def main():
    parser = argparse.ArgumentParser(description="encoder unit vectors")
    parser.add_argument("--out", required=True)
    parser.add_argument("--set", choices=("ci", "long"), default="ci")
    args = parser.parse_args()

    codes = drawn_codes() + [read_code(os.path.join(CASES, name + ".code"))
                             for name in CASE_FILES]
    if args.set == "long":
        codes = random_codes(32, 777) + codes[-len(CASE_FILES):]
    for code in codes:
        if not code.encodable():
            sys.exit(f"gen_enc_vectors: {code.name} is not encodable")
    reference = len(codes) - len(CASE_FILES)
    smallest = len(codes) - 1

    # Every code gets two plain frames and one with an error or an abort.
    # The rate frames close: the reference code, then Z = 16 and mb = 2,
    # whose bound of 32 cycles is the tightest
    frames = []
    for index, code in enumerate(codes):
        frames += [(index, NORMAL, 0), (index, NORMAL, 0)]
        kind = (READ_ERROR, WRITE_ERROR, ABORT, ABORT_ENCODING)[index % 4]
        frames.append((index, kind, (index * 7) % (code.k // 16) if kind == READ_ERROR else 40))
        frames.append((index, NORMAL, 0))
    frames += [(reference, RATE, 0)] * 8 + [(smallest, RATE, 0)] * 8

    rng = np.random.default_rng(4242)
    lines = [f"{FORMAT_VERSION:x} {len(codes):x} {len(frames):x}"]
    for index, code in enumerate(codes):
        lines += code_lines(index, code)
    for index, kind, argument in frames:
        code = codes[index]
        info = rng.integers(0, code.q, size=code.k)
        outcome = encoder.encode_job(code, info)
        if outcome.status != encoder.STATUS_OK:
            sys.exit(f"gen_enc_vectors: {code.name} did not encode")
        lines.append(f"{index:x} {kind:x} {argument:x}")
        lines += hex_words(info)
        lines += hex_words(outcome.codeword)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "enc.vec" if args.set == "ci" else "enc_long.vec"),
              "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for index, code in enumerate(codes):
        print(f"code {index:2d}: {code.name:22s} q {code.q:3d} Z {code.z:2d} "
              f"{code.mb}x{code.nb} terms {code.dual_diagonal()['solve']['terms']} "
              f"L {code.dual_diagonal()['solve']['length']}")
    print(f"{len(frames)} frames")


if __name__ == "__main__":
    main()
