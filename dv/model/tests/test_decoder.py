# ============================================================================
# test_decoder.py : layered decoder, jobs, corner cases and file formats
# ============================================================================
import io

import numpy as np
import pytest

import scalar_reference as ref
from bxbmodel import channel, encoder, ems, spa
from bxbmodel.decoder import Decoder
from bxbmodel.job import (FLAG_CRC_EN, FLAG_EARLY_STOP, FLAG_HARQ_IN, FLAG_HARQ_OUT, Job,
                          STATUS_CRC_FAIL, STATUS_DECODE_FAIL, STATUS_OK, run_jobs)
from bxbmodel.trace import Trace
from bxbmodel.vectors import read_vectors, write_vectors


def noisy_frames(code, frames, ebn0, seed, rate_match=None):
    rng = np.random.default_rng(seed)
    m = code.bits_per_symbol
    info = channel.random_info(rng, frames, code.k, m, rate_match)
    words = encoder.encoder_for(code)(info)
    real, quant = channel.awgn_llrs(rng, words, m, ebn0,
                                    channel.code_rate(code, rate_match))
    return words, real, quant


# ----------------------------------------------------------------------------
# Layered decoder against the per-check reference
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("name,nm,offset,ebn0,iter_max,early", [
    ("gf16_z16_n64", 16, 1, 1.5, 4, True),        # nm = q
    ("gf16_z16_n64", 5, 2, 2.0, 3, False),
    ("gf64_dv3_z16_n192", 8, 0, 2.0, 3, True),    # weight 3 and mixed columns
    ("gf256_z16_n128", 6, 3, 2.0, 2, True),
    ("ref_gf64_n384", 12, 0, 2.0, 2, True),       # consecutive layers share nodes
])
def test_layered_decoder_matches_per_check_reference(codes, name, nm, offset, ebn0,
                                                     iter_max, early):
    code = codes[name]
    words, _, quant = noisy_frames(code, 2, ebn0, seed=nm * 7 + iter_max)
    hard, mags, forced = channel.channel_record(code, quant, np.zeros(code.n, dtype=bool))
    result = Decoder(code, nm, offset, iter_max=iter_max, early_stop=early).decode(
        hard, mags, forced)
    for f in range(2):
        dec, its, ok = ref.decode(code, nm, offset, iter_max, hard[f], mags[f], forced[f],
                                  early_stop=early)
        assert list(result.decisions[f]) == dec
        assert result.iterations[f] == its
        assert result.success[f] == ok


def test_consecutive_layers_share_nodes(codes):
    code = codes["ref_gf64_n384"]
    for layer in range(code.mb):
        nxt = (layer + 1) % code.mb
        shared = {b.col for b in code.rows[layer]} & {b.col for b in code.rows[nxt]}
        assert shared


@pytest.mark.parametrize("name,nm", [("ref_gf64_n384", 16), ("gf16_z16_n64", 16),
                                     ("gf256_z48_n576", 32), ("gf64_mixed_z32_n384", 4),
                                     ("gf16_dv3_z48_n384", 8)])
def test_noiseless_frames_decode_in_one_iteration(codes, name, nm):
    code = codes[name]
    rng = np.random.default_rng(5)
    m = code.bits_per_symbol
    words = encoder.encoder_for(code)(rng.integers(0, code.q, size=(3, code.k)))
    llrs = np.where(channel.symbols_to_bits(words, m) == 0, 31, -31)
    hard, mags, forced = channel.channel_record(code, llrs, np.zeros(code.n, dtype=bool))
    result = Decoder(code, nm, 0, iter_max=5).decode(hard, mags, forced)
    assert np.array_equal(result.decisions, words)
    assert list(result.iterations) == [1, 1, 1]
    assert result.success.all()


# ----------------------------------------------------------------------------
# Jobs: rate recovery, HARQ, CRC and status
# ----------------------------------------------------------------------------
def test_rate_recovery_and_harq_saturation(codes):
    code = codes["gf16_z16_n64"]
    rm = channel.RateMatch(punct_start=48, punct_len=2, short_start=4, short_len=3)
    m = code.bits_per_symbol
    sent = channel.RateMatch.transmitted(rm, code.n)
    stream = np.arange(int(sent.sum()) * m) % 63 - 31
    soft_in = np.full(code.n * m, 120)
    values, soft, forced = channel.recover(code, stream, rm, soft_in, combine=True)
    keep = np.repeat(sent, m)
    assert np.array_equal(soft[keep], np.clip(120 + stream, -127, 127))
    assert (soft[~keep] == 120).all()
    assert np.array_equal(values, soft)
    assert list(np.nonzero(forced)[0]) == [4, 5, 6]
    plain, _, _ = channel.recover(code, stream, rm, soft_in, combine=False)
    assert (plain[~keep] == 0).all() and np.array_equal(plain[keep], stream)
    hard, mags, frc = channel.channel_record(code, plain[None, :], forced)
    assert (hard[0, 4:7] == 0).all() and (mags[0, 4:7] == 31).all()
    assert (mags[0, 48:50] == 0).all()


def test_fully_shortened_block_column(codes):
    code = codes["ref_gf64_n384"]
    rm = channel.RateMatch(short_start=64, short_len=64, punct_start=300, punct_len=10)
    words, _, quant = noisy_frames(code, 4, 3.5, seed=21, rate_match=rm)
    assert (words[:, 64:128] == 0).all()
    streams = channel.transmitted_stream(quant, code, rm)
    job = Job(16, 10, FLAG_EARLY_STOP, 0, rm)
    outcomes = run_jobs(code, job, streams)
    for f, outcome in enumerate(outcomes):
        assert (outcome.decisions[64:128] == 0).all()
        assert outcome.status == STATUS_OK
        assert np.array_equal(outcome.decisions, words[f])


def test_crc_status_and_flags(codes):
    code = codes["ref_gf64_n384"]
    rng = np.random.default_rng(22)
    m = code.bits_per_symbol
    info = channel.random_info(rng, 2, code.k, m, with_crc=True)
    info[1, 0] ^= 1           # still a codeword, but its CRC fails
    words = encoder.encoder_for(code)(info)
    llrs = np.where(channel.symbols_to_bits(words, m) == 0, 20, -20)
    job = Job(8, 3, FLAG_EARLY_STOP | FLAG_CRC_EN, 0)
    good, bad = run_jobs(code, job, llrs)
    assert (good.status, good.cpl_flags) == (STATUS_OK, 3)
    assert (bad.status, bad.cpl_flags) == (STATUS_CRC_FAIL, 1)
    noise = np.where(rng.random(llrs.shape) < 0.45, -llrs, llrs)
    failed = run_jobs(code, Job(8, 2, FLAG_EARLY_STOP | FLAG_CRC_EN, 0), noise[:1])[0]
    assert failed.status == STATUS_DECODE_FAIL and failed.iterations == 2
    assert failed.cpl_flags & 1


def test_decisions_pass_syndrome_exactly_on_success(codes):
    code = codes["ref_gf64_n384"]
    words, _, quant = noisy_frames(code, 16, 2.3, seed=23)
    hard, mags, forced = channel.channel_record(code, quant, np.zeros(code.n, dtype=bool))
    for early in (True, False):
        result = Decoder(code, 8, 0, iter_max=4, early_stop=early).decode(hard, mags, forced)
        zero = ~code.syndrome(result.decisions).any(axis=1)
        assert np.array_equal(zero, result.success)
        if not early:
            assert (result.iterations == 4).all()
    assert not result.success.all() and result.success.any()


# ----------------------------------------------------------------------------
# File formats
# ----------------------------------------------------------------------------
def test_vector_file_round_trip(codes, tmp_path):
    code = codes["gf16_z16_n64"]
    rm = channel.RateMatch(punct_start=60, punct_len=4, short_start=0, short_len=2)
    words, _, quant = noisy_frames(code, 3, 2.5, seed=24, rate_match=rm)
    streams = channel.transmitted_stream(quant, code, rm)
    soft_in = np.random.default_rng(1).integers(-127, 128, size=(3, code.n * 4))
    job = Job(6, 5, FLAG_EARLY_STOP | FLAG_HARQ_IN | FLAG_HARQ_OUT, 2, rm)
    outcomes = run_jobs(code, job, streams, soft_in)
    path = write_vectors(str(tmp_path / "v.vec"), code, job, np.arange(3), streams,
                         soft_in, outcomes)
    frames = read_vectors(path)
    assert len(frames) == 3
    for f, frame in enumerate(frames):
        assert np.array_equal(frame["llr"], streams[f])
        assert np.array_equal(frame["soft_in"], soft_in[f])
        assert np.array_equal(frame["soft_out"], outcomes[f].soft_out)
        assert np.array_equal(frame["decisions"], outcomes[f].decisions)
        assert frame["iterations"] == outcomes[f].iterations
        again = run_jobs(code, job, frame["llr"][None, :], frame["soft_in"][None, :])[0]
        assert np.array_equal(again.decisions, outcomes[f].decisions)


def test_trace_records(codes):
    code = codes["gf16_z16_n64"]
    _, _, quant = noisy_frames(code, 1, 1.5, seed=25)
    handle = io.StringIO()
    nm = 16
    outcome = run_jobs(code, Job(nm, 2, FLAG_EARLY_STOP, 1), quant, trace=Trace(handle))[0]
    lines = [[int(x, 16) for x in line.split()] for line in handle.getvalue().splitlines()]
    assert all(len(line) == 11 for line in lines)
    kinds = {line[0] for line in lines}
    assert kinds == {0, 1, 2, 3, 4, 5, 6}
    u_lines = [l for l in lines if l[0] == 0]
    assert all(l[7] == nm for l in u_lines)
    per_iter = code.mb * code.z * sum(len(r) for r in code.rows) // code.mb
    decisions = [l for l in lines if l[0] == 4]
    assert len(decisions) == outcome.iterations * per_iter
    # every message is sorted, starts at LDR 0 and holds distinct symbols
    messages = {}
    for l in lines:
        if l[0] <= 3:
            messages.setdefault(tuple(l[:7]), []).append((l[8], l[9], l[10], l[7]))
    for entries in messages.values():
        assert [e[0] for e in entries] == list(range(entries[0][3]))
        ldrs = [e[2] for e in entries]
        assert ldrs[0] == 0 and ldrs == sorted(ldrs)
        assert len({e[1] for e in entries}) == len(entries)
    assert lines[-1][0] == 6 and lines[-1][2] == outcome.iterations


# ----------------------------------------------------------------------------
# Floating-point EMS against sum-product on GF(16)
# ----------------------------------------------------------------------------
def test_float_ems_close_to_sum_product_on_gf16(codes):
    code = codes["gf16_z32_n384"]
    words, real, _ = noisy_frames(code, 30, 2.6, seed=26)
    hard, mags, forced = channel.channel_record(code, real, np.zeros(code.n, dtype=bool),
                                                fixed=False)
    lch = ems.channel_metric(code.gf, hard, mags)
    dec_spa, _, ok_spa = spa.SumProduct(code, iter_max=10).decode(lch)
    result = Decoder(code, 16, 0.0, fixed=False, iter_max=10).decode(hard, mags, forced)
    fer_spa = (dec_spa != words).any(axis=1).mean()
    fer_ems = (result.decisions != words).any(axis=1).mean()
    channel_errors = (hard != words).any(axis=1).mean()
    assert channel_errors > 0.9
    assert fer_spa < 0.3
    assert fer_ems <= fer_spa + 0.1
    agree = (dec_spa == result.decisions).all(axis=1).mean()
    assert agree >= 0.8
