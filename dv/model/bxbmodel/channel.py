# ============================================================================
# channel.py : BPSK over AWGN, LLR quantization, rate recovery, HARQ
# ============================================================================
import zlib
from dataclasses import dataclass

import numpy as np

LLR_MAX = 31
SOFT_MAX = 127


@dataclass
class RateMatch:
    punct_start: int = 0
    punct_len: int = 0
    short_start: int = 0
    short_len: int = 0

    def punctured(self, n):
        mask = np.zeros(n, dtype=bool)
        mask[self.punct_start:self.punct_start + self.punct_len] = True
        return mask

    def shortened(self, n):
        mask = np.zeros(n, dtype=bool)
        mask[self.short_start:self.short_start + self.short_len] = True
        return mask

    def transmitted(self, n):
        return ~(self.punctured(n) | self.shortened(n))


# ----------------------------------------------------------------------------
# Bits, bytes and CRC
# ----------------------------------------------------------------------------
def symbols_to_bits(symbols, m):
    """Codeword bit n*m + i is bit i of symbol n."""
    symbols = np.asarray(symbols)
    bits = (symbols[..., None] >> np.arange(m)) & 1
    return bits.reshape(symbols.shape[:-1] + (symbols.shape[-1] * m,))


def bits_to_symbols(bits, m):
    bits = np.asarray(bits)
    shaped = bits.reshape(bits.shape[:-1] + (bits.shape[-1] // m, m))
    return (shaped << np.arange(m)).sum(axis=-1)


def info_bytes(symbols, k, m):
    """Information bytes of section 11: bit b in bit b mod 8 of byte b div 8."""
    bits = symbols_to_bits(np.asarray(symbols)[..., :k], m)
    return np.packbits(bits.astype(np.uint8), axis=-1, bitorder="little")


def crc_matches(symbols, k, m):
    data = info_bytes(symbols, k, m)
    data = np.atleast_2d(data)
    out = np.zeros(data.shape[0], dtype=bool)
    for f, row in enumerate(data):
        payload = row[:-4].tobytes()
        stored = int.from_bytes(row[-4:].tobytes(), "little")
        out[f] = zlib.crc32(payload) & 0xFFFFFFFF == stored
    return out


def random_info(rng, frames, k, m, rate_match=None, with_crc=False):
    """Random information symbols, zero on shortened symbols, CRC in the last four bytes."""
    q = 1 << m
    info = rng.integers(0, q, size=(frames, k), dtype=np.int64)
    if rate_match is not None:
        info[:, rate_match.shortened(k)] = 0
    if with_crc:
        data = info_bytes(info, k, m)
        for f in range(frames):
            crc = zlib.crc32(data[f, :-4].tobytes()) & 0xFFFFFFFF
            data[f, -4:] = np.frombuffer(crc.to_bytes(4, "little"), dtype=np.uint8)
        bits = np.unpackbits(data, axis=-1, bitorder="little")[:, :k * m]
        info = bits_to_symbols(bits.astype(np.int64), m)
        if rate_match is not None and rate_match.shortened(k).any():
            if info[:, rate_match.shortened(k)].any():
                raise ValueError("shortened range overlaps the CRC bytes")
    return info


# ----------------------------------------------------------------------------
# AWGN channel
# ----------------------------------------------------------------------------
def noise_variance(ebn0_db, rate):
    return 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))


def code_rate(code, rate_match=None):
    rate_match = rate_match or RateMatch()
    sent = int(rate_match.transmitted(code.n).sum()) * code.bits_per_symbol
    return code.k * code.bits_per_symbol / sent


def round_half_away(value):
    return np.sign(value) * np.floor(np.abs(value) + 0.5)


def awgn_llrs(rng, codewords, m, ebn0_db, rate):
    """Real LLRs in units of 0.5 and their 6-bit quantized values, per codeword bit."""
    bits = symbols_to_bits(codewords, m)
    sigma2 = noise_variance(ebn0_db, rate)
    y = (1.0 - 2.0 * bits) + rng.normal(0.0, np.sqrt(sigma2), size=bits.shape)
    real = (2.0 * y / sigma2) / 0.5
    quant = np.clip(round_half_away(real), -LLR_MAX, LLR_MAX).astype(np.int64)
    return real, quant


def transmitted_stream(llrs, code, rate_match):
    """Keep the LLRs of transmitted bits, in codeword bit order."""
    m = code.bits_per_symbol
    keep = np.repeat(rate_match.transmitted(code.n), m)
    return llrs[..., keep]


def llr_byte(value):
    return int(value) & 0x3F


def read_llr_byte(byte):
    value = byte & 0x3F
    value = value - 64 if value & 0x20 else value
    return max(value, -LLR_MAX)


# ----------------------------------------------------------------------------
# Rate recovery and HARQ
# ----------------------------------------------------------------------------
def recover(code, stream, rate_match, soft_in=None, combine=False):
    """Bit values B and soft output S of sections 2.2 and 2.3 for one frame.

    Returns (B per codeword bit, S per codeword bit, forced flag per symbol).
    """
    m = code.bits_per_symbol
    keep = np.repeat(rate_match.transmitted(code.n), m)
    llr = np.zeros(code.n * m, dtype=np.int64)
    llr[keep] = stream
    soft_in = np.zeros(code.n * m, dtype=np.int64) if soft_in is None else np.asarray(soft_in)
    soft = np.clip(soft_in + llr, -SOFT_MAX, SOFT_MAX)
    values = soft if combine else llr
    return values, soft, rate_match.shortened(code.n)


def channel_record(code, values, forced, fixed=True):
    """Hard decisions and bit magnitudes of section 2.4 (F x N and F x N x m)."""
    m = code.bits_per_symbol
    values = np.asarray(values)
    shaped = values.reshape(values.shape[:-1] + (code.n, m))
    hard = ((shaped < 0).astype(np.int64) << np.arange(m)).sum(axis=-1)
    mags = np.abs(shaped)
    if fixed:
        mags = np.minimum(mags, LLR_MAX).astype(np.int64)
    forced = np.broadcast_to(forced, hard.shape)
    hard = np.where(forced, 0, hard)
    mags = np.where(forced[..., None], LLR_MAX, mags)
    return hard, mags, np.array(forced)
