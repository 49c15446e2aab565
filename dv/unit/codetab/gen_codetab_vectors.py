#!/usr/bin/env python3
# ============================================================================
# gen_codetab_vectors.py : encodable flags and solve constants from the model
# ============================================================================
import argparse
import glob
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from bxbmodel.code import Block, Code, read_code  # noqa: E402

FIELD_SELECT = {16: 0, 64: 1, 256: 2}
Z_SIZES = (16, 32, 48, 64)

# Kinds of drawn code
PLAIN = "plain"          # dual diagonal, first column of random shifts
PAIRED = "paired"        # weight-3 first column with two equal shifts
MERGED = "merged"        # weight-2 first column of equal shifts
CANCEL = "cancel"        # equal shifts whose weighted terms cancel, T = 0
SINGULAR = "singular"    # two terms with a/b = 1, so (a/b)^L = 1
BAD_SHIFT = "bad_shift"  # a dual-diagonal block with a nonzero shift
BAD_ROWS = "bad_rows"    # a dual-diagonal column on the wrong rows
KINDS = (PLAIN, PAIRED, MERGED, CANCEL, SINGULAR, BAD_SHIFT, BAD_ROWS)


def weights(code):
    """Row weights w_r of a dual-diagonal code in its field."""
    mul, div = code.gf.mul, code.gf.div
    kb = code.kb
    result = [1]
    for t in range(1, code.mb):
        upper, lower = code.cols[kb + t]
        result.append(int(div[mul[result[-1], upper.h], lower.h]))
    return result


def draw(rng, kind):
    """One valid code of the given kind, or None when the draw misses a limit."""
    q = rng.choice((16, 64, 256))
    z = rng.choice(Z_SIZES)
    mb = rng.randint(2, min(6, 576 // z - 1))
    nb_max = min(576 // z, 4 * mb, 36)
    if nb_max <= mb + 1:
        return None
    nb = rng.randint(mb + 2, nb_max)
    kb = nb - mb
    first_weight = 3 if kind == PAIRED else 2 if kind in (MERGED, CANCEL, SINGULAR) \
        else rng.choice((2, 3)) if mb >= 3 else 2
    if first_weight > mb:
        return None
    columns = []
    for _ in range(kb):
        columns.append(sorted(rng.sample(range(mb), rng.choice((2, 3)) if mb >= 3 else 2)))
    columns.append(sorted(rng.sample(range(mb), first_weight)))
    columns += [[t - 1, t] for t in range(1, mb)]
    blocks = []
    for col, rows in enumerate(columns):
        for r in rows:
            shift = 0 if col > kb else rng.randrange(z)
            blocks.append(Block(r, col, shift, rng.randrange(1, q)))

    first = [i for i, b in enumerate(blocks) if b.col == kb]
    if kind in (PAIRED, MERGED, CANCEL):
        b = blocks[first[-1]]
        blocks[first[-1]] = Block(b.row, b.col, blocks[first[0]].shift, b.h)
    if kind == SINGULAR and blocks[first[0]].shift == blocks[first[-1]].shift:
        b = blocks[first[-1]]
        blocks[first[-1]] = Block(b.row, b.col, (b.shift + rng.randrange(1, z)) % z, b.h)
    diagonal = [i for i, b in enumerate(blocks) if b.col > kb]
    if kind == BAD_SHIFT and diagonal:
        i = rng.choice(diagonal)
        b = blocks[i]
        blocks[i] = Block(b.row, b.col, rng.randrange(1, z), b.h)
    if kind == BAD_ROWS:
        if mb < 3:
            return None
        col = rng.randrange(kb + 1, nb)
        moved = [i for i in diagonal if blocks[i].col == col]
        taken = {blocks[i].row for i in moved}
        free = [r for r in range(mb) if r not in taken]
        i = rng.choice(moved)
        b = blocks[i]
        blocks[i] = Block(rng.choice(free), b.col, b.shift, b.h)

    code = Code(q, z, mb, nb, blocks)
    if code.limit_errors():
        return None
    if kind in (CANCEL, SINGULAR):
        # Set the last first-column coefficient so that w_r1·h1 = w_r0·h0
        mul, div = code.gf.mul, code.gf.div
        w = weights(code)
        b0, b1 = code.cols[kb][0], code.cols[kb][-1]
        h1 = int(div[mul[w[b0.row], b0.h], w[b1.row]])
        blocks = [Block(b.row, b.col, b.shift, h1) if b == b1 else b for b in code.blocks]
        code = Code(q, z, mb, nb, blocks)
    return code


def vector_lines(code, label):
    structure = code.dual_diagonal()
    flag = structure is not None
    solve = structure["solve"] if flag else {"c": 0, "kappa": 0, "beta": 0, "tau": 0,
                                             "delta": 0, "length": 0}
    zsel = Z_SIZES.index(code.z)
    lines = [f"code {label} {FIELD_SELECT[code.q]} {zsel} {code.mb} {code.nb} "
             f"{len(code.blocks)} {int(flag)} {solve['c']} {solve['kappa']} {solve['beta']} "
             f"{solve['tau']} {solve['delta']} {solve['length']}"]
    for b in code.blocks:
        lines.append(f"{b.row} {b.col} {b.shift} {b.h}")
    return lines, flag


def main():
    parser = argparse.ArgumentParser(description="Code-table solve vectors from the model.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--random", type=int, default=60, help="drawn codes")
    parser.add_argument("--seed", type=int, default=11, help="draw seed")
    args = parser.parse_args()

    lines = []
    counts = {"encodable": 0, "not": 0}
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.code"))):
        code = read_code(path)
        more, flag = vector_lines(code, os.path.basename(path)[:-5])
        lines += more
        counts["encodable" if flag else "not"] += 1

    rng = random.Random(args.seed)
    drawn = 0
    while drawn < args.random:
        kind = KINDS[drawn % len(KINDS)]
        code = draw(rng, kind)
        if code is None:
            continue
        more, flag = vector_lines(code, f"{kind}_{drawn}")
        lines += more
        counts["encodable" if flag else "not"] += 1
        drawn += 1

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "codetab.vec"), "w") as handle:
        handle.write("\n".join(lines) + "\nend\n")
    print(f"codetab vectors: {counts['encodable']} encodable, {counts['not']} not encodable")


if __name__ == "__main__":
    main()
