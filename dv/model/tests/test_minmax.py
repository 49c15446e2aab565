# ============================================================================
# test_minmax.py : min-max check nodes, gamma_mm and min-max jobs
# ============================================================================
import io
import os

import numpy as np
import pytest

import scalar_reference as ref
from bxbmodel import channel, ems, gf, sim
from bxbmodel.decoder import Decoder
from bxbmodel.job import FLAG_EARLY_STOP, FLAG_MIN_MAX, Job, run_jobs
from bxbmodel.trace import KIND_CNP_IN, KIND_CNP_OUT, Trace
from bxbmodel.vectors import read_vectors, write_vectors
from conftest import CASES
from test_decoder import noisy_frames
from test_units import pack, unpack


def min_max(q, offset=3):
    return ems.Arithmetic(True, q, offset, min_max=True)


def tied_message(rng, q, count):
    """Sorted message whose LDRs step by 0 or 1, with a saturated tail now and then."""
    syms = rng.choice(q, size=count, replace=False)
    ldrs = np.concatenate([[0], np.cumsum(rng.integers(0, 2, size=count - 1))])
    if count > 2 and rng.random() < 0.3:
        ldrs[-int(rng.integers(1, count)):] = 31
    return [(int(s), int(l)) for s, l in zip(syms, ldrs)]


# ----------------------------------------------------------------------------
# Elementary step
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("q,nm", [(16, 4), (16, 8), (16, 16), (64, 16), (64, 32),
                                  (256, 32)])
def test_minmax_ecn_matches_brute_force_on_ties(q, nm):
    rng = np.random.default_rng(7 * q + nm)
    a_msgs, b_msgs = [], []
    for k in range(400):
        a_cnt = nm if k % 3 else int(rng.integers(1, nm + 1))
        b_cnt = nm if k % 4 else int(rng.integers(1, nm + 1))
        a_msgs.append(tied_message(rng, q, a_cnt))
        b_msgs.append(tied_message(rng, q, b_cnt))
    got = unpack(*ems.ecn(*pack(a_msgs, nm), *pack(b_msgs, nm), nm, min_max(q)))
    for k in range(400):
        assert got[k] == ref.ecn(a_msgs[k], b_msgs[k], nm, min_max=True), k


def test_minmax_ecn_all_zero_inputs():
    # every pair ties at 0, so the order is (i, j) alone
    q, nm = 64, 8
    a = [(s, 0) for s in range(nm)]
    b = [(s << 3, 0) for s in range(nm)]
    got = unpack(*ems.ecn(*pack([a], nm), *pack([b], nm), nm, min_max(q)))[0]
    assert got == ref.ecn(a, b, nm, min_max=True)
    assert got == [(a[i][0] ^ b[j][0], 0) for i, j in
                   [(0, 0), (0, 1), (0, 2), (0, 3), (0, 4), (0, 5), (0, 6), (0, 7)]]


def test_minmax_emits_fewer_distinct_entries_than_ems():
    q, nm = 16, 8
    a = [(0, 0), (1, 1), (2, 2), (3, 3), (8, 4), (9, 5), (10, 6), (12, 7)]
    b = [(s, s) for s in range(8)]
    packed = pack([a], nm) + pack([b], nm)
    ems_out = unpack(*ems.ecn(*packed, nm, ems.Arithmetic(True, q, 0)))[0]
    mm_out = unpack(*ems.ecn(*packed, nm, min_max(q)))[0]
    assert ems_out == ref.ecn(a, b, nm)
    assert mm_out == ref.ecn(a, b, nm, min_max=True)
    assert ems_out == [(0, 0), (1, 1), (2, 2), (3, 3), (4, 4)]
    assert mm_out == [(0, 0), (1, 1), (2, 2), (3, 2)]


def test_minmax_check_node_matches_definition():
    q, nm, dc = 64, 16, 6
    rng = np.random.default_rng(61)
    rows = [[tied_message(rng, q, nm) for _ in range(dc)] for _ in range(100)]
    inputs = [pack([row[p] for row in rows], nm) for p in range(dc)]
    out = ems.check_node([x[0] for x in inputs], [x[1] for x in inputs],
                         [x[2] for x in inputs], nm, min_max(q))
    for k, row in enumerate(rows):
        want = ref.check_node(row, nm, min_max=True)
        for p in range(dc):
            assert unpack(*out[p])[k] == want[p], (k, p)


# ----------------------------------------------------------------------------
# gamma_mm
# ----------------------------------------------------------------------------
def test_gamma_mm_rules():
    q = 16
    ldr = np.tile(np.arange(16, dtype=np.int32), (6, 1))
    ldr[5, 3] = 29
    count = np.array([0, 16, 4, 15, 1, 4])
    got = min_max(q, offset=5).gamma(ldr, count).tolist()
    assert got == [0, 31, 3 + 5, 14 + 5, 0 + 5, 31]
    for row, c, want in zip(ldr, count, got):
        msg = [(s, int(row[s])) for s in range(c)]
        assert ref.gamma(msg, q, 5, min_max=True) == want


def test_gamma_mm_has_no_lq_term():
    q = 256
    ldr = np.zeros((1, 8), dtype=np.int32)
    ldr[0] = [0, 1, 1, 2, 3, 3, 4, 6]
    count = np.array([8])
    assert min_max(q, offset=0).gamma(ldr, count).tolist() == [6]
    assert min_max(q, offset=15).gamma(ldr, count).tolist() == [21]
    assert ems.Arithmetic(True, q, 0).gamma(ldr, count).tolist() == [6 + ref.lq(248)]


def test_float_gamma_mm_neither_rounds_nor_saturates():
    arith = ems.Arithmetic(False, 64, 2.75, min_max=True)
    ldr = np.array([[0.0, 12.5, 30.25]])
    assert arith.gamma(ldr, np.array([3])).tolist() == [33.0]
    assert arith.gamma(ldr, np.array([0])).tolist() == [0.0]


# ----------------------------------------------------------------------------
# Variable node and decision
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("q,nm,dv", [(16, 8, 2), (16, 16, 3), (64, 16, 3), (256, 12, 2)])
def test_minmax_vnu_matches_definition(q, nm, dv):
    field = gf.field(q)
    arith = min_max(q, offset=4)
    rng = np.random.default_rng(q + 3 * nm + dv)
    cases = []
    for k in range(150):
        d = int(rng.integers(0, q))
        g = [int(x) for x in rng.integers(0, 32, size=field.m)]
        others = [[] if (k % 4 == 0 and s == dv - 2) else
                  tied_message(rng, q, int(rng.integers(1, nm + 1)))
                  for s in range(dv - 1)]
        cases.append((d, g, ref.intrinsic(d, g, nm), others))
    hard = np.array([[c[0] for c in cases]])
    mags = np.array([[c[1] for c in cases]])
    lch = ems.channel_metric(field, hard, mags)[0].astype(np.int32)
    i_sym, _, _ = ems.intrinsic_lists(field, hard, mags, nm, arith)
    others = [pack([c[3][s] for c in cases], nm) for s in range(dv - 1)]
    u_sym, u_ldr = ems.variable_node(q, nm, arith, lch, i_sym[0], np.full(len(cases), nm),
                                     others)
    for k, (d, g, i_list, other) in enumerate(cases):
        want = ref.vnu(q, nm, 4, i_list, d, g, other, min_max=True)
        assert list(zip(u_sym[k].tolist(), u_ldr[k].tolist())) == want, k


@pytest.mark.parametrize("q,nm", [(16, 16), (64, 8), (256, 32)])
def test_minmax_decision_matches_definition(q, nm):
    rng = np.random.default_rng(5 * q + nm)
    us = [tied_message(rng, q, nm) for _ in range(200)]
    vs = [tied_message(rng, q, int(rng.integers(1, nm + 1))) for _ in range(200)]
    u_sym, u_ldr, _ = pack(us, nm)
    v_sym, v_ldr, v_cnt = pack(vs, nm)
    got = ems.decide(q, nm, min_max(q, offset=2), u_sym, u_ldr, v_sym, v_ldr, v_cnt)
    for k in range(200):
        assert got[k] == ref.decision(q, 2, us[k], vs[k], min_max=True), k


# ----------------------------------------------------------------------------
# Decoder and jobs
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("name,nm,offset,ebn0,iter_max,early", [
    ("gf16_z16_n64", 16, 2, 1.5, 4, True),
    ("gf64_dv3_z16_n192", 8, 5, 2.0, 3, True),
    ("ref_gf64_n384", 12, 3, 2.0, 2, False),
])
def test_minmax_decoder_matches_per_check_reference(codes, name, nm, offset, ebn0,
                                                    iter_max, early):
    code = codes[name]
    _, _, quant = noisy_frames(code, 2, ebn0, seed=nm * 11 + iter_max)
    hard, mags, forced = channel.channel_record(code, quant, np.zeros(code.n, dtype=bool))
    result = Decoder(code, nm, offset, iter_max=iter_max, early_stop=early,
                     min_max=True).decode(hard, mags, forced)
    for f in range(2):
        dec, its, ok = ref.decode(code, nm, offset, iter_max, hard[f], mags[f], forced[f],
                                  early_stop=early, min_max=True)
        assert list(result.decisions[f]) == dec
        assert result.iterations[f] == its
        assert result.success[f] == ok


def test_minmax_job_trace_and_vectors(codes, tmp_path):
    code = codes["gf16_z16_n64"]
    nm, offset = 8, 3
    _, _, quant = noisy_frames(code, 3, 1.5, seed=41)
    job = Job(nm, 3, FLAG_EARLY_STOP | FLAG_MIN_MAX, offset)
    assert job.min_max
    handle = io.StringIO()
    outcomes = run_jobs(code, job, quant, trace=Trace(handle))
    hard, mags, forced = channel.channel_record(code, quant, np.zeros(code.n, dtype=bool))
    direct = Decoder(code, nm, offset, iter_max=3, min_max=True).decode(hard, mags, forced)
    for f, outcome in enumerate(outcomes):
        assert np.array_equal(outcome.decisions, direct.decisions[f])
        assert outcome.iterations == direct.iterations[f]

    # a min-max output LDR is always one of the row's input LDRs
    lines = [[int(x, 16) for x in line.split()] for line in handle.getvalue().splitlines()]
    inputs, outputs = {}, {}
    for line in lines:
        row = (line[1], line[2], line[3], line[4], line[5])
        if line[0] == KIND_CNP_IN:
            inputs.setdefault(row, set()).add(line[10])
        elif line[0] == KIND_CNP_OUT:
            outputs.setdefault(row, set()).add(line[10])
    assert outputs and outputs.keys() == inputs.keys()
    assert all(outputs[row] <= inputs[row] for row in outputs)

    path = tmp_path / "mm.vec"
    write_vectors(str(path), code, job, np.arange(3), quant, None, outcomes)
    frames = read_vectors(str(path))
    assert all(frame["flags"] & FLAG_MIN_MAX and frame["offset"] == offset
               for frame in frames)
    assert all(np.array_equal(frame["decisions"], outcome.decisions)
               for frame, outcome in zip(frames, outcomes))


# ----------------------------------------------------------------------------
# Floating-point min-max
# ----------------------------------------------------------------------------
def float_message(rng, q, nm):
    syms = rng.choice(q, size=nm, replace=False)
    values = np.concatenate([[0.0], np.sort(25.0 + rng.random(nm - 1) * 40.0)])
    return [(int(s), float(v)) for s, v in zip(syms, values)]


def test_float_minmax_ecn_keeps_unsaturated_values():
    q, nm = 64, 8
    rng = np.random.default_rng(88)
    arith = ems.Arithmetic(False, q, 1.5, min_max=True)
    full = np.array([nm])
    above = 0
    for _ in range(50):
        a, b = float_message(rng, q, nm), float_message(rng, q, nm)
        pairs = sorted((max(a[i][1], b[j][1]), i, j) for i in range(nm) for j in range(nm))
        want, seen = [], set()
        for value, i, j in pairs[:nm + 4]:
            sym = a[i][0] ^ b[j][0]
            if sym not in seen and len(want) < nm:
                seen.add(sym)
                want.append((sym, value))
        out_sym, out_ldr, count = ems.ecn(
            np.array([[s for s, _ in a]]), np.array([[v for _, v in a]]), full,
            np.array([[s for s, _ in b]]), np.array([[v for _, v in b]]), full, nm, arith)
        got = [(int(out_sym[0, i]), float(out_ldr[0, i])) for i in range(int(count[0]))]
        assert got == want
        above += sum(v > 31 for _, v in got)
    assert above > 0


def test_float_minmax_run_point_agrees_with_fixed():
    path = os.path.join(CASES, "gf16_z16_n64.code")
    fixed = sim.run_point(path, "fixed-minmax", 8, 3, 3.0, 60, 5, 8, workers=1)
    floating = sim.run_point(path, "float-minmax", 8, 3.0, 3.0, 60, 5, 8, workers=1)
    assert fixed.frames == floating.frames == 60
    assert floating.frame_errors <= 6 and fixed.frame_errors <= 6
