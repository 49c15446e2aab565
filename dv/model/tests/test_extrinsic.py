# ============================================================================
# test_extrinsic.py : extrinsic symbol lists and symbol output records
# ============================================================================
import io
import math

import numpy as np
import pytest

from bxbmodel import channel, ems
from bxbmodel.job import (EVENT_ABORT_DECODE, EVENT_ABORT_LATE, EVENT_ABORT_LOAD,
                          EVENT_DEC_WRITE_ERROR, EVENT_NONE, EVENT_READ_ERROR,
                          EVENT_SYM_WRITE_ERROR, FLAG_CRC_EN, FLAG_EARLY_STOP, FLAG_MIN_MAX,
                          FLAG_SYM_OUT, STATUS_ABORTED, STATUS_DATA_BUS_ERR, STATUS_DECODE_FAIL,
                          Job, Outcome, completion, parse_symbol_records, run_jobs,
                          symbol_output_step, symbol_records, symbol_stride)
from bxbmodel.trace import KIND_WR_MSG, Trace
from bxbmodel.vectors import read_vectors, write_vectors
from test_decoder import noisy_frames
from test_units import pack, unpack


# ----------------------------------------------------------------------------
# Reference written from the algorithm text
# ----------------------------------------------------------------------------
def text_gamma(msg, q, offset, min_max):
    c = len(msg)
    if c == q:
        return 31
    last = msg[-1][1]
    if min_max:
        return min(31, last + offset)
    lq = math.floor(2.0 * math.log(q - c) + 0.5)
    return min(31, last + max(0, lq - offset))


def text_merge(q, nm, offset, min_max, a, b):
    """Brute force over every symbol of the field."""
    ga, gb = text_gamma(a, q, offset, min_max), text_gamma(b, q, offset, min_max)
    in_a, in_b = dict(a), dict(b)
    candidates = []
    for x in range(q):
        if x in in_a or x in in_b:
            candidates.append((in_a.get(x, ga) + in_b.get(x, gb), x))
    kept = sorted(candidates)[:nm]
    best = kept[0][0]
    return [(x, min(31, w - best)) for w, x in kept]


def text_extrinsic(q, nm, offset, min_max, slots):
    out = text_merge(q, nm, offset, min_max, slots[0], slots[1])
    if len(slots) == 3:
        out = text_merge(q, nm, offset, min_max, out, slots[2])
    return out, text_gamma(out, q, offset, min_max)


def model_extrinsic(q, nm, offset, min_max, slots_list):
    """Model E(n) of a batch of slot lists, as (entries, gamma) pairs."""
    arith = ems.Arithmetic(True, q, offset, min_max)
    dv = len(slots_list[0])
    packed = [pack([slots[s] for slots in slots_list], nm) for s in range(dv)]
    sym, ldr, count, gamma = ems.extrinsic(q, nm, arith, packed)
    return list(zip(unpack(sym, ldr, count), gamma.tolist()))


# ----------------------------------------------------------------------------
# Hand-worked cases
# ----------------------------------------------------------------------------
# q 16, offset 2: Lq(12) = 5, so a count of 4 adds 3 to the last LDR
S0 = [(3, 0), (5, 2), (9, 4), (12, 6)]      # gamma 9
S1 = [(5, 0), (3, 1), (7, 3), (1, 8)]       # gamma 11
S2 = [(9, 0), (7, 2), (0, 5), (3, 20)]      # gamma 23


def test_dv2_missing_symbols_take_gamma():
    # w: 3 -> 0+1, 5 -> 2+0, 7 -> 9+3, 9 -> 4+11, 1 -> 9+8, 12 -> 6+11
    got = model_extrinsic(16, 4, 2, False, [[S0, S1]])[0]
    assert got == ([(3, 0), (5, 1), (7, 11), (9, 14)], 14 + 3)


def test_dv2_short_union_and_symbol_ties():
    # six candidates for nm 8; 1 and 12 tie at 17 and take symbol order,
    # and Lq(10) = 5 gives gamma 16 + 3
    got = model_extrinsic(16, 8, 2, False, [[S0, S1]])[0]
    assert got == ([(3, 0), (5, 1), (7, 11), (9, 14), (1, 16), (12, 16)], 19)


def test_dv3_inner_list_has_its_own_gamma():
    # E1 = merge(S0, S1) holds 3 0, 5 1, 7 11, 9 14 with gamma 17, and
    # w: 7 -> 11+2, 9 -> 14+0, 3 -> 0+20, 0 -> 17+5, 5 -> 1+23
    got = model_extrinsic(16, 4, 2, False, [[S0, S1, S2]])[0]
    assert got == ([(7, 0), (9, 1), (3, 7), (0, 9)], 9 + 3)
    # The VNU's merge adds the two gammas (20), which puts symbol 5 (24)
    # ahead of symbol 0 (25)
    assert 5 not in [s for s, _ in got[0]]


def test_nm_equal_to_q_gives_every_symbol():
    # S1 has two entries, Lq(14) = 5 and offset 0 give gamma 6, so
    # w[x] = x + 6 except w[14] = w[15] = 15, which tie with w[9]
    full = [(x, x) for x in range(16)]
    short = [(15, 0), (14, 1)]
    entries, gamma = model_extrinsic(16, 16, 0, False, [[full, short]])[0]
    assert [s for s, _ in entries] == list(range(10)) + [14, 15, 10, 11, 12, 13]
    assert [l for _, l in entries] == list(range(10)) + [9, 9, 10, 11, 12, 13]
    assert gamma == 31


def test_saturation_keeps_unsaturated_order():
    # w: 0 -> 0, 9 -> 35, 6 -> 41, 5 -> 62; both gammas are 31
    a = [(0, 0), (9, 20), (6, 31), (5, 31)]
    b = [(0, 0), (6, 10), (9, 15), (5, 31)]
    assert model_extrinsic(16, 4, 0, False, [[a, b]])[0] == \
        ([(0, 0), (9, 31), (6, 31), (5, 31)], 31)
    # w: 1 -> 25, 2 -> 31, 4 -> 62, 8 -> 62, renormalized to 25
    a = [(1, 0), (2, 31), (4, 31), (8, 31)]
    b = [(2, 0), (1, 25), (4, 31), (8, 31)]
    assert model_extrinsic(16, 4, 0, False, [[a, b]])[0] == \
        ([(1, 0), (2, 6), (4, 31), (8, 31)], 31)


def test_min_max_gamma():
    # q 64, offset 5. Min-max gammas 6+5 and 9+5; EMS gammas add
    # Lq(60) - 5 = 3 instead
    a = [(10, 0), (20, 3), (30, 4), (40, 6)]
    b = [(20, 0), (50, 2), (10, 7), (60, 9)]
    assert model_extrinsic(64, 4, 5, True, [[a, b]])[0] == \
        ([(20, 0), (10, 4), (50, 10), (30, 15)], 20)
    assert model_extrinsic(64, 4, 5, False, [[a, b]])[0] == \
        ([(20, 0), (10, 4), (50, 8), (30, 13)], 16)


# ----------------------------------------------------------------------------
# Property test against the text
# ----------------------------------------------------------------------------
def random_slot(rng, q, nm, pool):
    count = nm if rng.random() < 0.4 else int(rng.integers(1, nm + 1))
    count = min(count, len(pool))
    syms = rng.choice(pool, size=count, replace=False)
    steps = rng.integers(0, rng.choice([2, 6, 14]), size=count)
    steps[0] = 0
    ldrs = np.minimum(np.cumsum(steps), 31)
    return [(int(s), int(l)) for s, l in zip(syms, ldrs)]


@pytest.mark.parametrize("q,nm,min_max", [(16, 4, False), (16, 16, False), (16, 16, True),
                                          (64, 16, False), (64, 32, True), (256, 8, True),
                                          (256, 32, False)])
def test_extrinsic_matches_text(q, nm, min_max):
    rng = np.random.default_rng(q * 100 + nm + min_max)
    offset = int(rng.integers(0, 16))
    for dv in (2, 3):
        cases = []
        for _ in range(200):
            # a narrow pool gives short unions and many shared symbols
            width = q if rng.random() < 0.6 else int(rng.integers(1, nm + 2))
            pool = rng.choice(q, size=min(width, q), replace=False)
            cases.append([random_slot(rng, q, nm, pool) for _ in range(dv)])
        got = model_extrinsic(q, nm, offset, min_max, cases)
        for k, slots in enumerate(cases):
            assert got[k] == text_extrinsic(q, nm, offset, min_max, slots), (dv, k)


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------
def test_record_stride():
    # K 1..7 -> 16, 8..15 -> 32, 16..23 -> 48, 24..31 -> 64, 32 -> 80
    want = [16] * 7 + [32] * 8 + [48] * 8 + [64] * 8 + [80]
    assert [symbol_stride(k) for k in range(1, 33)] == want


def test_record_packing():
    sym = np.array([[7, 3, 12, 1], [5, 0, 0, 0]])
    ldr = np.array([[0, 4, 9, 31], [0, 31, 31, 31]])
    count = np.array([4, 1])
    gamma = np.array([22, 31])
    data = symbol_records(sym, ldr, count, gamma, 3)
    assert data.dtype == np.uint8 and len(data) == 32
    assert data.tolist() == [4, 22, 7, 0, 3, 4, 12, 9] + [0] * 8 + \
        [1, 31, 5, 0] + [0] * 12
    c, g, s, l = parse_symbol_records(data, 2, 3)
    assert c.tolist() == [4, 1] and g.tolist() == [22, 31]
    assert s.tolist() == [[7, 3, 12], [5, 0, 0]] and l.tolist() == [[0, 4, 9], [0, 0, 0]]
    with pytest.raises(ValueError):
        symbol_records(sym, ldr, count, gamma, 5)


def test_descriptor_rules():
    def step(**fields):
        job = Job(16, 10, fields.pop("flags", FLAG_SYM_OUT), **fields)
        return symbol_output_step(job)
    assert step(sym_k=16, sym_addr=0x1000) == 0
    assert step(sym_k=1, sym_addr=0x10) == 0
    assert step(sym_k=0) == 1
    assert step(sym_k=33) == 1
    assert step(sym_k=4, sym_addr=0x1008) == 1
    assert step(sym_k=17) == 3
    assert step(sym_k=0, sym_addr=3, flags=FLAG_EARLY_STOP) == 0


def test_completion_events():
    data = np.arange(32, dtype=np.uint8)
    outcome = Outcome(np.zeros(4, dtype=np.int64), 10, STATUS_DECODE_FAIL, 1, False,
                      symbols=data)
    assert completion(outcome) == (STATUS_DECODE_FAIL, 1, data)
    assert completion(outcome, EVENT_NONE)[2] is data
    assert completion(outcome, EVENT_ABORT_LATE) == (STATUS_DECODE_FAIL, 1, data)
    for event in (EVENT_ABORT_LOAD, EVENT_ABORT_DECODE):
        assert completion(outcome, event) == (STATUS_ABORTED, 0, None)
    assert completion(outcome, EVENT_READ_ERROR) == (STATUS_DATA_BUS_ERR, 0, None)
    for event in (EVENT_DEC_WRITE_ERROR, EVENT_SYM_WRITE_ERROR):
        assert completion(outcome, event) == (STATUS_DATA_BUS_ERR, 0, data)
    with pytest.raises(ValueError):
        completion(outcome, "other")


# ----------------------------------------------------------------------------
# Decode jobs
# ----------------------------------------------------------------------------
def stored_slots(code, trace_text, frame):
    """Each node's last written message per edge slot, read from the trace."""
    last = {}
    for line in trace_text.splitlines():
        kind, f, it, layer, group, lane, port, count, index, sym, ldr = (
            int(tok, 16) for tok in line.split())
        if kind != KIND_WR_MSG or f != frame:
            continue
        key = (layer, port, 16 * group + lane)
        if index == 0:
            last[key] = []
        last[key].append((sym, ldr))
        assert len(last[key]) == index + 1 <= count
    slots = [[None] * len(code.cols[n // code.z]) for n in range(code.n)]
    for (layer, port, t), msg in last.items():
        blk = code.rows[layer][port]
        n = blk.col * code.z + (t + blk.shift) % code.z
        slots[n][[id(b) for b in code.cols[blk.col]].index(id(blk))] = msg
    return slots


@pytest.mark.parametrize("name,nm,flags,rate_match", [
    ("gf64_dv3_z16_n192", 8, FLAG_EARLY_STOP, channel.RateMatch(144, 16, 16, 16)),
    ("gf64_dv3_z16_n192", 12, FLAG_MIN_MAX, None),
    ("gf16_z16_n64", 16, FLAG_EARLY_STOP | FLAG_CRC_EN, channel.RateMatch(48, 8, 0, 4)),
])
def test_decode_job_symbol_output(codes, name, nm, flags, rate_match):
    """E(n) of a job against the text applied to the trace's last messages."""
    code = codes[name]
    rate_match = rate_match or channel.RateMatch()
    _, _, quant = noisy_frames(code, 2, 1.5, nm + code.q, rate_match)
    streams = channel.transmitted_stream(quant, code, rate_match)
    offset = 4
    sym_k = nm - 3
    plain = Job(nm, 3, flags, offset, rate_match)
    job = Job(nm, 3, flags | FLAG_SYM_OUT, offset, rate_match, sym_k=sym_k, sym_addr=0x40)
    handle = io.StringIO()
    outcomes = run_jobs(code, job, streams, trace=Trace(handle))
    for f, (outcome, base) in enumerate(zip(outcomes, run_jobs(code, plain, streams))):
        assert base.symbols is None and base.extrinsic is None
        assert (outcome.decisions == base.decisions).all()
        assert (outcome.iterations, outcome.status) == (base.iterations, base.status)

        slots = stored_slots(code, handle.getvalue(), f)
        stride = symbol_stride(sym_k)
        assert len(outcome.symbols) == code.n * stride
        records = outcome.symbols.reshape(code.n, stride)
        sym, ldr, count, gamma = outcome.extrinsic
        for n in range(code.n):
            entries, want_gamma = text_extrinsic(code.q, nm, offset, job.min_max, slots[n])
            got = [(int(sym[n, i]), int(ldr[n, i])) for i in range(count[n])]
            assert (got, int(gamma[n])) == (entries, want_gamma), n
            want = [len(entries), want_gamma]
            for i in range(sym_k):
                want += list(entries[i]) if i < len(entries) else [0, 0]
            assert records[n].tolist() == want + [0] * (stride - len(want)), n


def test_symbol_output_vectors_round_trip(codes, tmp_path):
    code = codes["gf16_z16_n64"]
    _, _, quant = noisy_frames(code, 2, 2.0, 77)
    job = Job(8, 4, FLAG_EARLY_STOP | FLAG_SYM_OUT, 3, sym_k=8, sym_addr=0x100)
    outcomes = run_jobs(code, job, quant)
    path = write_vectors(str(tmp_path / "s.vec"), code, job, np.arange(2), quant, None,
                         outcomes)
    frames = read_vectors(path)
    for frame, outcome in zip(frames, outcomes):
        assert frame["sym_k"] == 8
        assert frame["symbols"].tolist() == outcome.symbols.tolist()
        assert (frame["decisions"] == outcome.decisions).all()


def test_invalid_symbol_fields_refused(codes):
    code = codes["gf16_z16_n64"]
    _, _, quant = noisy_frames(code, 1, 2.0, 78)
    with pytest.raises(ValueError):
        run_jobs(code, Job(8, 4, FLAG_SYM_OUT, 3, sym_k=9), quant)
