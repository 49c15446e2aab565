# ============================================================================
# test_encoder.py : encodable rule, first-parity solve and encode jobs
# ============================================================================
import math

import numpy as np
import pytest

from bxbmodel import encoder, gf
from bxbmodel.code import Block, Code, circulant_matrix, gf_inverse, solve_constants

ENCODABLE = ["ref_gf64_n384", "gf16_z16_n64", "gf16_z32_n384", "gf256_z16_n128",
             "gf256_z48_n576", "gf64_mixed_z32_n384", "gf64_dv3_z16_n192",
             "gf256_dense_z64_n512"]
NOT_ENCODABLE = ["gf16_dv3_z48_n384", "gf64_w3_z48_n480", "gf64_singular_z16_n64",
                 "rate_gf16_z32_n512", "rate_gf64_z32_n512", "rate_gf256_z32_n512",
                 "full_gf64_z16_n560", "full_gf256_z16_n560", "full_gf64_z16_n576",
                 "full_gf256_z16_n576", "gf16_dv3_z16_n64"]


def circulant_times(field, first_row, vector):
    """C·x for C = sum first_row[s]·P^s and (P^s x)[i] = x[(i + s) mod Z]."""
    matrix = circulant_matrix(field, first_row)
    return np.bitwise_xor.reduce(field.mul[matrix, vector[None, :]], axis=1)


def replace_blocks(code, changes):
    """Copy of a code with the blocks at (row, col) given new shift and h."""
    blocks = []
    for b in code.blocks:
        shift, h = changes.get((b.row, b.col), (b.shift, b.h))
        blocks.append(Block(b.row, b.col, shift, h))
    return Code(code.q, code.z, code.mb, code.nb, blocks, name=code.name)


# ============================================================================
# Encodable rule
# ============================================================================
def test_code_files_follow_the_rule(codes):
    for name in ENCODABLE:
        assert codes[name].encodable(), name
    for name in NOT_ENCODABLE:
        assert not codes[name].encodable(), name
    assert set(ENCODABLE) | set(NOT_ENCODABLE) == set(codes)


def test_three_distinct_terms_are_outside_the_rule(codes):
    code = codes["gf64_w3_z48_n480"]
    first = code.cols[code.kb]
    assert len({b.shift for b in first}) == 3
    # C itself is invertible, so only the rule keeps the code out
    assert encoder.GeneralEncoder(code) is not None


def test_singular_two_term_circulant(codes):
    code = codes["gf64_singular_z16_n64"]
    with pytest.raises(ValueError):
        encoder.GeneralEncoder(code)


@pytest.mark.parametrize("q", [16, 64, 256])
@pytest.mark.parametrize("z", [16, 32, 48, 64])
def test_two_term_rule_is_invertibility(q, z):
    """(a/b)^L != 1 exactly when b·P^sb + a·P^sa is invertible."""
    field = gf.field(q)
    rng = np.random.default_rng(q * 100 + z)
    seen = {True: 0, False: 0}
    for trial in range(40):
        sb, sa = sorted(rng.choice(z, size=2, replace=False).tolist())
        b = int(rng.integers(1, q))
        # Half of the trials put a/b on an L-th root of unity of GF(q)
        roots = math.gcd(z // math.gcd(sa - sb, z), q - 1)
        if trial % 2:
            root = int(field.exp[(q - 1) // roots * int(rng.integers(0, roots))])
            a = int(field.mul[root, b])
        else:
            a = int(rng.integers(1, q))
        row = np.zeros(z, dtype=np.int64)
        row[sb], row[sa] = b, a
        solvable = solve_constants(field, row) is not None
        invertible = gf_inverse(field, circulant_matrix(field, row)) is not None
        assert solvable == invertible, (sb, sa, a, b)
        seen[solvable] += 1
    assert seen[True] > 0 and seen[False] > 0


def test_merged_terms(codes):
    """Equal shifts are merged: two cancelling terms leave T = 0 or T = 1."""
    code = codes["gf16_z16_n64"]
    structure = code.dual_diagonal()
    field = code.gf
    (first, second) = structure["first"]
    w = structure["weights"]

    # Same shift, equal weighted coefficients: C = 0
    h = int(field.div[field.mul[w[first.row], first.h], w[second.row]])
    zero = replace_blocks(code, {(second.row, second.col): (first.shift, h)})
    assert not zero.encodable()

    # Same shift, different coefficients: one term, c = 0 and L = 1
    h = int(field.div[field.mul[w[first.row], first.h] ^ 1, w[second.row]])
    one = replace_blocks(code, {(second.row, second.col): (first.shift, h)})
    solve = one.dual_diagonal()["solve"]
    assert (solve["terms"], solve["c"], solve["length"], solve["kappa"]) == (1, 0, 1, 1)
    assert solve["tau"] == first.shift


def test_parity_structure_rules(codes):
    code = codes["ref_gf64_n384"]
    kb = code.kb
    upper = code.cols[kb + 1][0]
    assert code.encodable()
    shifted = replace_blocks(code, {(upper.row, upper.col): (5, upper.h)})
    assert not shifted.encodable()
    # A dual-diagonal block moved to a row other than t - 1 or t
    blocks = [b for b in code.blocks if (b.row, b.col) != (upper.row, upper.col)]
    moved = Code(code.q, code.z, code.mb, code.nb,
                 blocks + [Block(2, upper.col, 0, upper.h)], name="moved")
    assert not moved.encodable()


# ============================================================================
# Solve constants and the first-parity recurrence
# ============================================================================
def test_solve_constants_of_the_reference_code(codes):
    code = codes["ref_gf64_n384"]
    structure = code.dual_diagonal()
    field = code.gf
    row = structure["circulant"]
    sb, sa = np.nonzero(row)[0]
    b, a = int(row[sb]), int(row[sa])
    solve = structure["solve"]
    assert solve["terms"] == 2
    assert (solve["tau"], solve["delta"]) == (sb, sa - sb)
    assert solve["c"] == field.div[a, b]
    assert solve["beta"] == field.inv[b]
    assert solve["length"] == code.z // math.gcd(int(sa - sb), code.z)
    power = 1
    for _ in range(solve["length"]):
        power = int(field.mul[power, solve["c"]])
    assert field.mul[solve["kappa"], 1 ^ power] == 1


@pytest.mark.parametrize("q", [16, 64, 256])
@pytest.mark.parametrize("z", [16, 32, 48, 64])
def test_recurrence_solves_the_circulant(q, z):
    field = gf.field(q)
    rng = np.random.default_rng(7 * q + z)
    solved = 0
    for terms in (1, 2, 2, 2):
        row = np.zeros(z, dtype=np.int64)
        for s in rng.choice(z, size=terms, replace=False):
            row[s] = int(rng.integers(1, q))
        solve = solve_constants(field, row)
        if solve is None:
            continue
        total = rng.integers(0, q, size=(3, z))
        first = encoder.solve_first_parity(field, solve, total)
        for f in range(3):
            assert np.array_equal(circulant_times(field, row, first[f]), total[f])
        solved += 1
    assert solved >= 2


def test_dense_inverse_code(codes):
    code = codes["gf256_dense_z64_n512"]
    structure = code.dual_diagonal()
    inverse = gf_inverse(code.gf, circulant_matrix(code.gf, structure["circulant"]))
    assert np.count_nonzero(inverse[0]) == code.z
    assert structure["solve"]["length"] == code.z


# ============================================================================
# Encoding
# ============================================================================
@pytest.mark.parametrize("name", ENCODABLE)
def test_recurrence_encoder_matches_inversion(codes, name):
    code = codes[name]
    rng = np.random.default_rng(21)
    info = rng.integers(0, code.q, size=(3, code.k))
    words = encoder.encode_dual_diagonal(code, info)
    assert np.array_equal(words, encoder.GeneralEncoder(code).encode(info))
    assert not code.syndrome(words).any()
    assert encoder.check_codewords_galois(code, words).all()


def test_encode_job_outcomes(codes):
    for name in ENCODABLE:
        code = codes[name]
        info = np.arange(code.k) % code.q
        outcome = encoder.encode_job(code, info)
        assert outcome.status == encoder.STATUS_OK
        assert np.array_equal(outcome.codeword[:code.k], info)
        assert not code.syndrome(outcome.codeword).any()
    for name in NOT_ENCODABLE:
        code = codes[name]
        outcome = encoder.encode_job(code, np.ones(code.k, dtype=np.int64))
        assert outcome.status == encoder.STATUS_NOT_ENCODABLE
        assert outcome.codeword is None
