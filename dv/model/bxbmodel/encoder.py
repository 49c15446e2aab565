# ============================================================================
# encoder.py : systematic encoders for dual-diagonal and general codes
# ============================================================================
from dataclasses import dataclass

import numpy as np

from .code import gf_inverse

STATUS_OK = 0
STATUS_NOT_ENCODABLE = 8


def _shifted(word_block, shift):
    z = word_block.shape[-1]
    return word_block[..., (np.arange(z) + shift) % z]


def _info_parts(code, info):
    """Per block row, the check values contributed by the information part."""
    mul = code.gf.mul
    frames = info.shape[0]
    parts = np.zeros((frames, code.mb, code.z), dtype=np.int64)
    for b in code.blocks:
        if b.col < code.kb:
            segment = info[:, b.col * code.z:(b.col + 1) * code.z]
            parts[:, b.row] ^= mul[b.h, _shifted(segment, b.shift)]
    return parts


def _circulant_apply(field, first_row_matrix, vector):
    """Apply a dense Z x Z matrix over GF(q) to a batch of vectors (F x Z)."""
    products = field.mul[first_row_matrix[None, :, :], vector[:, None, :]]
    return np.bitwise_xor.reduce(products, axis=2)


def solve_first_parity(field, solve, total):
    """p0 from C·p0 = S by the coset recurrence, for a batch S (F x Z).

    Coset k is j_i = (k - i·delta) mod Z for i = 0 to L - 1. Its Horner sum
    H_k over e[j_1] ... e[j_L] gives p0[k] = kappa·H_k, and the walk gives
    p0[j_i] = c·p0[j_(i-1)] + e[j_i]."""
    mul = field.mul
    z = total.shape[1]
    c, delta, length = solve["c"], solve["delta"], solve["length"]
    e = mul[solve["beta"], total[:, (np.arange(z) - solve["tau"]) % z]]
    first = np.zeros_like(total)
    for k in range(z // length):
        cycle = [(k - i * delta) % z for i in range(length)]
        horner = np.zeros(total.shape[0], dtype=np.int64)
        for i in range(1, length + 1):
            horner = mul[c, horner] ^ e[:, cycle[i % length]]
        first[:, k] = mul[solve["kappa"], horner]
        for i in range(1, length):
            first[:, cycle[i]] = mul[c, first[:, cycle[i - 1]]] ^ e[:, cycle[i]]
    return first


def encode_dual_diagonal(code, info, structure=None):
    """Encode a batch of information words (F x K) of an encodable code."""
    info = np.atleast_2d(np.asarray(info, dtype=np.int64))
    structure = structure or code.dual_diagonal()
    if structure is None:
        raise ValueError(f"code {code.name} is not encodable")
    mul, div = code.gf.mul, code.gf.div
    z, mb, kb = code.z, code.mb, code.kb
    parts = _info_parts(code, info)
    weights = structure["weights"]

    total = np.zeros((info.shape[0], z), dtype=np.int64)
    for r in range(mb):
        total ^= mul[weights[r], parts[:, r]]
    first = solve_first_parity(code.gf, structure["solve"], total)

    # Pass 2 down the dual diagonal, one block row at a time
    first_blocks = {b.row: b for b in structure["first"]}
    parity = [first]
    for r in range(mb - 1):
        upper = structure["upper"][r + 1]
        acc = parts[:, r].copy()
        if r in first_blocks:
            b = first_blocks[r]
            acc ^= mul[b.h, _shifted(first, b.shift)]
        if r >= 1:
            acc ^= mul[structure["lower"][r], parity[r]]
        parity.append(div[acc, upper])
    assert len(parity) == mb and kb + mb == code.nb
    return np.concatenate([info] + parity, axis=1)


class GeneralEncoder:
    """Systematic encoder by inversion of the parity part of H."""

    def __init__(self, code):
        self.code = code
        h = code.parity_matrix()
        self.h_info = h[:, :code.k]
        inverse = gf_inverse(code.gf, h[:, code.k:])
        if inverse is None:
            raise ValueError(f"code {code.name}: parity part is singular")
        self.h_parity_inv = inverse

    def encode(self, info):
        info = np.atleast_2d(np.asarray(info, dtype=np.int64))
        out = []
        for start in range(0, info.shape[0], 64):
            chunk = info[start:start + 64]
            rhs = _circulant_apply(self.code.gf, self.h_info, chunk)
            out.append(_circulant_apply(self.code.gf, self.h_parity_inv, rhs))
        parity = np.concatenate(out, axis=0)
        return np.concatenate([info, parity], axis=1)


@dataclass
class EncodeOutcome:
    status: int
    codeword: np.ndarray = None


def encode_job(code, info):
    """One encode job: the codeword, or the not-encodable status and none."""
    structure = code.dual_diagonal()
    if structure is None:
        return EncodeOutcome(STATUS_NOT_ENCODABLE)
    return EncodeOutcome(STATUS_OK, encode_dual_diagonal(code, info, structure)[0])


def encoder_for(code):
    structure = code.dual_diagonal()
    if structure is not None:
        return lambda info: encode_dual_diagonal(code, info, structure)
    return GeneralEncoder(code).encode


def check_codewords_galois(code, words):
    """H c = 0 for every word, computed independently with galois."""
    from .gf import galois_field
    field = galois_field(code.q)
    h = field(code.parity_matrix())
    c = field(np.asarray(words, dtype=np.int64).T)
    syndromes = np.add.reduce(h[:, :, None] * c[None, :, :], axis=1)
    return np.all(np.asarray(syndromes) == 0, axis=0)
