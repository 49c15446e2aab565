# ============================================================================
# test_codes.py : code files, limits, encoders and H c = 0
# ============================================================================
import numpy as np
import pytest

from bxbmodel import channel, encoder
from bxbmodel.code import parse_code


def test_every_code_within_limits(codes):
    for name, code in codes.items():
        assert code.limit_errors() == [], name
        assert code.to_text() == parse_code(code.to_text()).to_text()


def test_code_family_coverage(codes):
    fields = {c.q for c in codes.values()}
    sizes = {c.z for c in codes.values()}
    weights = [{len(col) for col in c.cols} for c in codes.values()]
    assert fields == {16, 64, 256}
    assert {16, 48, 64} <= sizes
    assert {3} in weights, "a code with every column of weight 3"
    assert {2, 3} in weights, "a mixed-weight code"


def test_reference_code(codes):
    code = codes["ref_gf64_n384"]
    assert (code.q, code.n, code.z, code.mb, code.nb) == (64, 384, 64, 3, 6)
    assert code.k * 2 == code.n
    assert all(len(col) == 2 for col in code.cols)
    assert all(len(row) == 4 for row in code.rows)
    assert code.encodable()
    assert code.girth() >= 8
    assert max(code.layer_stalls(20, 56)) == 0


@pytest.mark.parametrize("name", ["ref_gf64_n384", "gf16_z32_n384", "gf256_z48_n576",
                                  "gf64_mixed_z32_n384", "gf16_dv3_z48_n384",
                                  "gf64_dv3_z16_n192", "gf256_z16_n128", "gf16_z16_n64"])
def test_encoded_frames_satisfy_parity_in_galois(codes, name):
    code = codes[name]
    rng = np.random.default_rng(11)
    info = rng.integers(0, code.q, size=(6, code.k))
    words = encoder.encoder_for(code)(info)
    assert np.array_equal(words[:, :code.k], info)
    assert encoder.check_codewords_galois(code, words).all()
    assert not code.syndrome(words).any()


def test_dual_diagonal_and_general_encoders_agree(codes):
    code = codes["ref_gf64_n384"]
    rng = np.random.default_rng(12)
    info = rng.integers(0, code.q, size=(4, code.k))
    assert np.array_equal(encoder.encode_dual_diagonal(code, info),
                          encoder.GeneralEncoder(code).encode(info))


def test_corrupted_word_fails_galois(codes):
    code = codes["gf16_z16_n64"]
    word = encoder.encoder_for(code)(np.arange(code.k)[None, :] % 16)
    word[0, 5] ^= 1
    assert not encoder.check_codewords_galois(code, word).any()


def test_crc_frames(codes):
    code = codes["ref_gf64_n384"]
    rng = np.random.default_rng(13)
    info = channel.random_info(rng, 3, code.k, 6, with_crc=True)
    assert channel.crc_matches(info, code.k, 6).all()
    info[0, 0] ^= 1
    assert list(channel.crc_matches(info, code.k, 6)) == [False, True, True]
