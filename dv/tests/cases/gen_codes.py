#!/usr/bin/env python3
# ============================================================================
# gen_codes.py : generates the project's code definitions
# ============================================================================
import argparse
import math
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from bxbmodel.code import Block, Code, base_cycles, circulant_inverse  # noqa: E402

STALL_INTERVAL = 20
STALL_LATENCY = 56

# Group intervals (nm + 4) and issue-to-write latencies of the rate codes
RATE_TIMING = [(8, 60), (8, 90), (16, 100), (21, 95), (21, 125), (36, 140), (36, 185)]


# ----------------------------------------------------------------------------
# Scoring
# ----------------------------------------------------------------------------
def score(code, max_length):
    """Girth, shortest harmful cycle and layer stalls, best first when largest.

    A base walk with shift sum d closes in the lifted graph after
    Z / gcd(Z, d) turns, and the cycle is harmful for a non-binary code when
    the coefficient ratio raised to that power is one.
    """
    girth = max_length + 2
    bad = 64
    order = code.q - 1
    log = code.gf.log
    for length, total, ratio in base_cycles(code, max_length):
        turns = code.z // math.gcd(code.z, total) if total else 1
        if turns == 1:
            girth = min(girth, length)
        if (int(log[ratio]) * turns) % order == 0:
            bad = min(bad, length * turns)
    stall = sum(code.layer_stalls(STALL_INTERVAL, STALL_LATENCY))
    return (girth, bad, -stall)


# ----------------------------------------------------------------------------
# Reference code
# ----------------------------------------------------------------------------
def reference_code(seed):
    """GF(64), Z 64, 3 x 6 base matrix, every column of weight 2.

    Column pairs per block row pair are (0, 4) on rows 0-1, (1, 5) on rows
    1-2 and (2, 3) on rows 2-0. Columns 4 and 5 are the identity dual
    diagonal and column 3 is the first parity column on rows 0 and 2. The
    shift of a shared column steps by 0 to 16 from one layer to the next so
    that a node is read by the same group or the one before it.
    """
    rng = random.Random(seed)
    z = 64
    base = {"a": rng.randrange(z), "b": rng.randrange(z),
            "c": rng.randrange(z), "x": rng.randrange(z)}
    best = None
    for _ in range(1500):
        e = [rng.randrange(0, 17) for _ in range(4)]
        h = [rng.randrange(1, 64) for _ in range(12)]
        blocks = [
            Block(0, 0, base["a"], h[0]),
            Block(1, 0, (base["a"] + e[0]) % z, h[1]),
            Block(1, 1, base["b"], h[2]),
            Block(2, 1, (base["b"] + e[1]) % z, h[3]),
            Block(2, 2, base["c"], h[4]),
            Block(0, 2, (base["c"] + e[2]) % z, h[5]),
            Block(2, 3, base["x"], h[6]),
            Block(0, 3, (base["x"] + e[3]) % z, h[7]),
            Block(0, 4, 0, h[8]),
            Block(1, 4, 0, h[9]),
            Block(1, 5, 0, h[10]),
            Block(2, 5, 0, h[11]),
        ]
        code = Code(64, z, 3, 6, blocks, name="ref_gf64_n384")
        if any(len({b.h for b in row}) < len(row) for row in code.rows):
            continue
        if not code.encodable():
            continue
        value = score(code, 10)
        if best is None or value > best[0]:
            best = (value, code)
    return best[1]


# ----------------------------------------------------------------------------
# Generic dual-diagonal and general codes
# ----------------------------------------------------------------------------
def place_columns(mb, weights, rng, fixed_rows):
    """Assign rows to each column, balancing row weights."""
    load = [0] * mb
    for rows in fixed_rows:
        for r in rows:
            load[r] += 1
    placement = []
    for w in weights:
        order = sorted(range(mb), key=lambda r: (load[r], rng.random()))
        rows = sorted(order[:w])
        for r in rows:
            load[r] += 1
        placement.append(rows)
    return placement, load


def first_column_terms(code):
    """Shifts and weighted coefficients of the first parity column.

    Row r of the base matrix is weighted so that the dual diagonal cancels in
    the sum of all rows, which leaves sum w_r·h·P^s on the first column."""
    mul, div = code.gf.mul, code.gf.div
    kb = code.kb
    weights = [1]
    for t in range(1, code.mb):
        upper, lower = code.cols[kb + t]
        weights.append(int(div[mul[weights[-1], upper.h], lower.h]))
    return [(b.shift, int(mul[weights[b.row], b.h]), b) for b in code.cols[kb]], weights


def make_first_singular(code):
    """Rewrite the last first-column coefficient so that C = (a + a)·P^s or
    a·P^s + a·P^t, which is singular when Z is a power of two."""
    terms, weights = first_column_terms(code)
    (_, a, _), (_, _, last) = terms[0], terms[-1]
    h = int(code.gf.div[a, weights[last.row]])
    blocks = [Block(b.row, b.col, b.shift, h) if b is last else b for b in code.blocks]
    return Code(code.q, code.z, code.mb, code.nb, blocks, name=code.name)


def first_inverse(code):
    """First row of the inverse of C, or None when C is singular."""
    row = np.zeros(code.z, dtype=np.int64)
    for shift, coefficient, _ in first_column_terms(code)[0]:
        row[shift] ^= coefficient
    inverse = circulant_inverse(code.gf, row)
    return None if inverse is None else inverse[0]


def dense_inverse(code):
    inverse = first_inverse(code)
    return inverse is not None and int(np.count_nonzero(inverse)) == code.z


def distinct_first_shifts(code):
    return len({b.shift for b in code.cols[code.kb]}) == len(code.cols[code.kb])


def generic_code(name, q, z, mb, nb, info_weights, first_weight, seed,
                 dual_diagonal=True, tries=150, max_length=6, first_rule=None,
                 singular=False, encodable=True, paired_first=False):
    rng = random.Random(seed)
    kb = nb - mb
    best = None
    for _ in range(tries):
        if dual_diagonal:
            fixed = [[t - 1, t] for t in range(1, mb)]
            first_rows = sorted([0, mb - 1] + ([mb // 2] if first_weight == 3 else []))
            fixed.append(first_rows)
            placement, load = place_columns(mb, info_weights, rng, fixed)
            columns = placement + [first_rows] + [[t - 1, t] for t in range(1, mb)]
        else:
            placement, load = place_columns(mb, info_weights, rng, [])
            columns = placement
        if not all(4 <= w <= 8 for w in load):
            continue
        blocks = []
        for col, rows in enumerate(columns):
            identity = dual_diagonal and col > kb
            for r in rows:
                shift = 0 if identity else rng.randrange(z)
                blocks.append(Block(r, col, shift, rng.randrange(1, q)))
        if paired_first and dual_diagonal:
            # The last block of the first parity column takes the shift of the
            # first, so that C keeps two terms
            first = [i for i, b in enumerate(blocks) if b.col == kb]
            b = blocks[first[-1]]
            blocks[first[-1]] = Block(b.row, b.col, blocks[first[0]].shift, b.h)
        code = Code(q, z, mb, nb, blocks, name=name)
        if singular:
            code = make_first_singular(code)
        if code.limit_errors():
            continue
        if dual_diagonal and code.encodable() != (encodable and not singular):
            continue
        if first_rule is not None and not first_rule(code):
            continue
        if not dual_diagonal:
            from bxbmodel.encoder import GeneralEncoder
            try:
                GeneralEncoder(code)
            except ValueError:
                continue
        value = score(code, max_length)
        if best is None or value > best[0]:
            best = (value, code)
    return best[1]


# ----------------------------------------------------------------------------
# Rate codes
# ----------------------------------------------------------------------------
def held_groups(code, interval, latency, iterations=4):
    """Groups per iteration that wait for a write, in the last iteration.

    Same issue rule as Code.layer_stalls, counted in groups held instead of
    cycles lost.
    """
    groups = code.z // 16
    last_touch = np.full(code.n, -10 ** 9, dtype=np.int64)
    time = -interval
    held = 0
    for _ in range(iterations):
        held = 0
        for layer in range(code.mb):
            for g in range(groups):
                rows = 16 * g + np.arange(16)
                nodes = np.concatenate([code.node_index_array(b, rows)
                                        for b in code.rows[layer]])
                ready = int(last_touch[nodes].max()) + latency
                held += ready > time + interval
                time = max(time + interval, ready)
                last_touch[nodes] = time
    return held


def rate_code(name, q, seed, tries=200):
    """Z 32, 4 x 16 base matrix, row weight 8, every column of weight 2.

    Every column joins one of rows 0 and 1 to one of rows 2 and 3, so each
    node is touched once in each half of an iteration. The shifts are drawn
    so that a layer hazard holds only the first group of each half at the
    timings of RATE_TIMING.
    """
    rng = random.Random(seed)
    pairs = [(0, 2), (0, 3), (1, 2), (1, 3)] * 4
    best = None
    for _ in range(tries):
        rng.shuffle(pairs)
        blocks = [Block(r, col, rng.randrange(32), rng.randrange(1, q))
                  for col, rows in enumerate(pairs) for r in rows]
        code = Code(q, 32, 4, 16, blocks, name=name)
        if code.limit_errors():
            continue
        held = max(held_groups(code, interval, latency) for interval, latency in RATE_TIMING)
        value = (-held,) + score(code, 8)
        if best is not None and value <= best[0]:
            continue
        from bxbmodel.encoder import GeneralEncoder
        try:
            GeneralEncoder(code)
        except ValueError:
            continue
        best = (value, code)
    return best[1]


def full_code(name, q, seed, dc=7, tries=40):
    """Z 16, row weight dc, every column of weight 2, in two halves of layers.

    Each half of L = 36 // dc layers splits the L·dc block columns into
    disjoint sets, so L consecutive checks inside a half read distinct
    nodes. Cell (a, j) of an L by dc grid is a column of layer a and of layer
    L + (a + j) mod L. Cells j = 0 and 1 are the parity columns, two in every
    layer, which form one cycle of 2L blocks that can be inverted.
    """
    rng = random.Random(seed)
    layers = 36 // dc
    nb, mb = layers * dc, 2 * layers
    cells = [(a, j) for j in range(dc) for a in range(layers)]
    rows = [(a, layers + (a + j) % layers) for a, j in cells]
    best = None
    for _ in range(tries):
        info = list(range(nb - mb))
        parity = list(range(nb - mb, nb))
        rng.shuffle(info)
        rng.shuffle(parity)
        cols = parity + info
        blocks = [Block(r, c, rng.randrange(16), rng.randrange(1, q))
                  for c, pair in zip(cols, rows) for r in pair]
        code = Code(q, 16, mb, nb, blocks, name=name)
        if code.limit_errors():
            continue
        value = score(code, 8)
        if best is not None and value <= best[0]:
            continue
        from bxbmodel.encoder import GeneralEncoder
        try:
            GeneralEncoder(code)
        except ValueError:
            continue
        best = (value, code)
    return best[1]


def all_codes():
    codes = [reference_code(seed=64384)]
    codes.append(generic_code("gf16_z32_n384", 16, 32, 4, 12, [2] * 8, 2, seed=1632))
    codes.append(generic_code("gf256_z16_n128", 256, 16, 4, 8, [2] * 4, 2, seed=25616))
    codes.append(generic_code("gf256_z48_n576", 256, 48, 3, 12, [2] * 9, 2, seed=25648))
    codes.append(generic_code("gf64_mixed_z32_n384", 64, 32, 4, 12,
                              [3, 3, 3, 3, 2, 2, 2, 2], 3, seed=6432))
    codes.append(generic_code("gf16_dv3_z48_n384", 16, 48, 4, 8, [3] * 8, 3,
                              seed=1648, dual_diagonal=False, tries=100))
    codes.append(generic_code("gf64_dv3_z16_n192", 64, 16, 6, 12, [3] * 6, 3,
                              seed=6416, tries=100))
    codes.append(generic_code("gf16_z16_n64", 16, 16, 2, 4, [2] * 2, 2, seed=1616))
    codes.append(generic_code("gf16_dv3_z16_n64", 16, 16, 3, 4, [3] * 4, 3,
                              seed=161664, dual_diagonal=False, tries=100))

    # Encoder cases: a dense inverse first-parity circulant, an invertible C
    # of three terms that the solve rule leaves out, and a singular C
    codes.append(generic_code("gf256_dense_z64_n512", 256, 64, 3, 8, [2] * 5, 2, seed=25664,
                              first_rule=dense_inverse, tries=60))
    codes.append(generic_code("gf64_w3_z48_n480", 64, 48, 4, 10, [2] * 6, 3, seed=6448,
                              first_rule=lambda c: distinct_first_shifts(c) and dense_inverse(c),
                              tries=60, encodable=False))
    codes.append(generic_code("gf64_singular_z16_n64", 64, 16, 2, 4, [2] * 2, 2, seed=6416,
                              singular=True, tries=40))

    # CNP issue rate at dc = 8, one code per field
    codes.append(rate_code("rate_gf16_z32_n512", 16, seed=1632512))
    codes.append(rate_code("rate_gf64_z32_n512", 64, seed=6432512))
    codes.append(rate_code("rate_gf256_z32_n512", 256, seed=25632512))

    # Full CNP credits at nm 17 to 32, five checks of row weight 7 or six of
    # row weight 6 on distinct nodes
    codes.append(full_code("full_gf64_z16_n560", 64, seed=6416560))
    codes.append(full_code("full_gf256_z16_n560", 256, seed=25616560))
    codes.append(full_code("full_gf64_z16_n576", 64, seed=6416576, dc=6))
    codes.append(full_code("full_gf256_z16_n576", 256, seed=25616576, dc=6))
    return codes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=HERE)
    args = parser.parse_args()
    for code in all_codes():
        code.check_limits()
        path = os.path.join(args.out, code.name + ".code")
        code.write(path)
        stalls = code.layer_stalls(STALL_INTERVAL, STALL_LATENCY)
        print(f"{code.name:22s} q={code.q:3d} Z={code.z:2d} {code.mb}x{code.nb} "
              f"N={code.n} K={code.k} edges={code.edges} girth={code.girth()} "
              f"encodable={code.encodable()} stalls={stalls}")


if __name__ == "__main__":
    main()
