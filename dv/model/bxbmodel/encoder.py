# ============================================================================
# encoder.py : systematic encoders for dual-diagonal and general codes
# ============================================================================
import numpy as np

from .code import gf_inverse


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


def encode_dual_diagonal(code, info, structure=None):
    """Encode a batch of information words (F x K) of a dual-diagonal code."""
    info = np.atleast_2d(np.asarray(info, dtype=np.int64))
    structure = structure or code.dual_diagonal()
    if structure is None:
        raise ValueError(f"code {code.name} is not dual-diagonal encodable")
    mul, div = code.gf.mul, code.gf.div
    z, mb = code.z, code.mb
    parts = _info_parts(code, info)
    weights = structure["weights"]

    total = np.zeros((info.shape[0], z), dtype=np.int64)
    for r in range(mb):
        total ^= mul[weights[r], parts[:, r]]
    first = _circulant_apply(code.gf, structure["inverse"], total)

    parity = [first]
    first_terms = np.zeros_like(parts)
    for b in structure["first"]:
        first_terms[:, b.row] ^= mul[b.h, _shifted(first, b.shift)]
    previous = None
    for t in range(1, mb):
        acc = parts[:, t - 1] ^ first_terms[:, t - 1]
        if previous is not None:
            acc ^= mul[structure["lower"][t - 1], previous]
        current = div[acc, structure["upper"][t]]
        parity.append(current)
        previous = current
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
