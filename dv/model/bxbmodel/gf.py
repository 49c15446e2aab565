# ============================================================================
# gf.py : GF(2^m) tables for the three supported fields
# ============================================================================
import functools

import numpy as np

PRIMITIVE_POLY = {
    16:  0b10011,        # x^4 + x + 1
    64:  0b1000011,      # x^6 + x + 1
    256: 0b100011101,    # x^8 + x^4 + x^3 + x^2 + 1
}

FIELD_INDEX = {16: 0, 64: 1, 256: 2}

_cache = {}


class Field:
    """Log/antilog tables and full operation tables in vector representation.

    Log of zero is stored as q - 1 and never used by callers that check
    for zero first.
    """

    def __init__(self, q):
        if q not in PRIMITIVE_POLY:
            raise ValueError(f"unsupported field size {q}")
        self.q = q
        self.m = q.bit_length() - 1
        self.poly = PRIMITIVE_POLY[q]

        exp = np.zeros(2 * q, dtype=np.int64)
        log = np.zeros(q, dtype=np.int64)
        value = 1
        for k in range(q - 1):
            exp[k] = value
            log[value] = k
            value <<= 1
            if value & q:
                value ^= self.poly
        if value != 1:
            raise ValueError("polynomial is not primitive")
        exp[q - 1:2 * (q - 1)] = exp[:q - 1]
        log[0] = q - 1
        self.exp = exp
        self.log = log

        symbols = np.arange(q)
        la = log[symbols][:, None]
        lb = log[symbols][None, :]
        mul = exp[(la + lb) % (q - 1)]
        mul[0, :] = 0
        mul[:, 0] = 0
        self.mul = mul.astype(np.int64)
        inv = np.zeros(q, dtype=np.int64)
        inv[1:] = exp[(q - 1 - log[1:]) % (q - 1)]
        self.inv = inv
        div = mul[:, inv]
        div[:, 0] = 0
        self.div = div
        self.popcount = np.array([bin(x).count("1") for x in range(q)],
                                 dtype=np.int64)
        self.bits = ((symbols[:, None] >> np.arange(self.m)[None, :]) & 1)

    def multiply(self, a, b):
        return self.mul[a, b]

    def divide(self, a, b):
        return self.div[a, b]


def field(q):
    if q not in _cache:
        _cache[q] = Field(q)
    return _cache[q]


@functools.lru_cache(maxsize=None)
def galois_field(q):
    """The galois class of the field; primitivity is checked by the tests."""
    import galois
    return galois.GF(2 ** (q.bit_length() - 1),
                     irreducible_poly=galois.Poly.Int(PRIMITIVE_POLY[q]),
                     primitive_element=2, verify=False)
