# ============================================================================
# test_units.py : intrinsic list, elementary step, VNU and decision
# ============================================================================
import heapq

import numpy as np
import pytest

import scalar_reference as ref
from bxbmodel import ems, gf


def fixed(q, offset=2):
    return ems.Arithmetic(True, q, offset)


def random_message(rng, q, count, step_max=6):
    syms = rng.choice(q, size=count, replace=False)
    ldrs = np.concatenate([[0], np.cumsum(rng.integers(0, step_max, size=count - 1))])
    return [(int(s), int(min(31, l))) for s, l in zip(syms, ldrs)]


def pack(messages, nm):
    batch = len(messages)
    sym = np.zeros((batch, nm), dtype=np.int64)
    ldr = np.full((batch, nm), 31, dtype=np.int32)
    cnt = np.zeros(batch, dtype=np.int64)
    for b, msg in enumerate(messages):
        cnt[b] = len(msg)
        for i, (s, l) in enumerate(msg):
            sym[b, i], ldr[b, i] = s, l
    return sym, ldr, cnt


def unpack(sym, ldr, cnt):
    return [[(int(sym[b, i]), int(ldr[b, i])) for i in range(int(cnt[b]))]
            for b in range(len(cnt))]


# ----------------------------------------------------------------------------
# Intrinsic list
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("q,nm", [(16, 16), (64, 16), (256, 32), (64, 4)])
def test_intrinsic_list_matches_bubble_search(q, nm):
    field = gf.field(q)
    rng = np.random.default_rng(q + nm)
    hard = rng.integers(0, q, size=(1, 40))
    mags = rng.integers(0, 32, size=(1, 40, field.m))
    mags[0, :5] = 7             # ties between bits
    mags[0, 5] = 31
    sym, ldr, _ = ems.intrinsic_lists(field, hard, mags, nm, fixed(q))
    for n in range(40):
        want = ref.intrinsic(int(hard[0, n]), [int(x) for x in mags[0, n]], nm)
        got = list(zip(sym[0, n].tolist(), ldr[0, n].tolist()))
        assert got == want, n
        assert got[0] == (int(hard[0, n]), 0)


# ----------------------------------------------------------------------------
# Elementary step
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("q,nm", [(16, 4), (16, 16), (64, 16), (256, 32), (64, 32)])
def test_ecn_matches_definition(q, nm):
    rng = np.random.default_rng(nm * q)
    a_msgs, b_msgs = [], []
    for k in range(300):
        a_cnt = nm if k % 3 else int(rng.integers(1, nm + 1))
        b_cnt = nm if k % 5 else int(rng.integers(1, nm + 1))
        a_msgs.append(random_message(rng, q, a_cnt, 3 if k % 2 else 12))
        b_msgs.append(random_message(rng, q, b_cnt, 3))
    out = ems.ecn(*pack(a_msgs, nm), *pack(b_msgs, nm), nm, fixed(q))
    got = unpack(*out)
    for k in range(300):
        assert got[k] == ref.ecn(a_msgs[k], b_msgs[k], nm), k


def test_ecn_duplicates_leave_short_message():
    # the first nm + 4 pairs only reach the four symbols of a subspace
    q, nm = 16, 8
    a = [(s, 0) for s in range(4)] + [(s, 31) for s in range(4, 8)]
    b = [(s, 0) for s in range(4)] + [(s, 31) for s in range(8, 12)]
    got = unpack(*ems.ecn(*pack([a], nm), *pack([b], nm), nm, fixed(q)))[0]
    assert got == ref.ecn(a, b, nm)
    assert got == [(0, 0), (1, 0), (2, 0), (3, 0)]


def test_ecn_saturates_sum():
    q, nm = 64, 4
    a = [(1, 0), (2, 30)]
    b = [(8, 0), (16, 30)]
    got = unpack(*ems.ecn(*pack([a], nm), *pack([b], nm), nm, fixed(q)))[0]
    assert got == [(9, 0), (17, 30), (10, 30), (18, 31)]
    assert got == ref.ecn(a, b, nm)


def frontier_order(a_ldr, b_ldr, limit, combine=lambda x, y: x + y):
    """Bubble frontier of the minimal unextracted pairs; returns order and peak size."""
    a, b = len(a_ldr), len(b_ldr)
    extracted = set()
    heap = [(combine(a_ldr[0], b_ldr[0]), 0, 0)]
    queued = {(0, 0)}
    order, peak = [], 1
    while heap and len(order) < limit:
        peak = max(peak, len(heap))
        s, i, j = heapq.heappop(heap)
        order.append((s, i, j))
        extracted.add((i, j))
        for ni, nj in ((i + 1, j), (i, j + 1)):
            if ni >= a or nj >= b or (ni, nj) in queued:
                continue
            if (ni == 0 or (ni - 1, nj) in extracted) and (nj == 0 or (ni, nj - 1) in extracted):
                heapq.heappush(heap, (combine(a_ldr[ni], b_ldr[nj]), ni, nj))
                queued.add((ni, nj))
    return order, peak


@pytest.mark.parametrize("combine", [lambda x, y: x + y, max], ids=["sum", "max"])
def test_bubble_frontier_bound_at_nm_32(combine):
    rng = np.random.default_rng(32)
    worst = 0
    for k in range(400):
        a = np.sort(rng.integers(0, 4 if k % 2 else 32, size=32)); a -= a[0]
        b = np.sort(rng.integers(0, 4, size=32)); b -= b[0]
        order, peak = frontier_order(a.tolist(), b.tolist(), 36, combine)
        direct = sorted((int(combine(a[i], b[j])), i, j)
                        for i in range(32) for j in range(32))[:36]
        assert [(int(s), i, j) for s, i, j in order] == direct
        worst = max(worst, peak)
    assert worst <= 9


# ----------------------------------------------------------------------------
# Variable node and decision
# ----------------------------------------------------------------------------
def vnu_case(rng, q, nm, dv, absent):
    field = gf.field(q)
    d = int(rng.integers(0, q))
    g = [int(x) for x in rng.integers(0, 32, size=field.m)]
    i_list = ref.intrinsic(d, g, nm)
    others = []
    for s in range(dv - 1):
        if absent and s == dv - 2:
            others.append([])
        else:
            count = nm if rng.random() < 0.5 else int(rng.integers(1, nm + 1))
            others.append(random_message(rng, q, count, int(rng.integers(1, 12))))
    return d, g, i_list, others


@pytest.mark.parametrize("q,nm,dv", [(16, 16, 2), (16, 16, 3), (64, 16, 2), (64, 16, 3),
                                     (256, 8, 3), (256, 32, 2), (16, 4, 3)])
def test_vnu_matches_definition(q, nm, dv):
    field = gf.field(q)
    arith = fixed(q, offset=3)
    rng = np.random.default_rng(q * nm + dv)
    cases = [vnu_case(rng, q, nm, dv, absent=(k % 4 == 0)) for k in range(200)]
    hard = np.array([[c[0] for c in cases]])
    mags = np.array([[c[1] for c in cases]])
    lch = ems.channel_metric(field, hard, mags)[0].astype(np.int32)
    i_sym, _, _ = ems.intrinsic_lists(field, hard, mags, nm, arith)
    others = [pack([c[3][s] for c in cases], nm) for s in range(dv - 1)]
    u_sym, u_ldr = ems.variable_node(q, nm, arith, lch, i_sym[0],
                                     np.full(len(cases), nm), others)
    for k, (d, g, i_list, other) in enumerate(cases):
        want = ref.vnu(q, nm, 3, i_list, d, g, other)
        got = list(zip(u_sym[k].tolist(), u_ldr[k].tolist()))
        assert got == want, k
        assert got[0][1] == 0 and len({s for s, _ in got}) == nm


def test_vnu_saturation_and_ties_after_renormalization():
    q, nm = 16, 4
    arith = fixed(q, offset=0)
    field = gf.field(q)
    d, g = 0, [31, 31, 31, 31]
    # V1 favours symbols far from the hard decision, so sums exceed 31 after renormalization
    v1 = [(15, 0), (7, 0), (11, 0), (13, 0)]
    i_list = ref.intrinsic(d, g, nm)
    hard = np.array([[d]])
    mags = np.array([[g]])
    lch = ems.channel_metric(field, hard, mags)[0].astype(np.int32)
    i_sym, _, _ = ems.intrinsic_lists(field, hard, mags, nm, arith)
    u_sym, u_ldr = ems.variable_node(q, nm, arith, lch, i_sym[0], np.array([nm]),
                                     [pack([v1], nm)])
    got = list(zip(u_sym[0].tolist(), u_ldr[0].tolist()))
    assert got == ref.vnu(q, nm, 0, i_list, d, g, [v1])
    values = [l for _, l in got]
    assert values[-1] == 31 and values == sorted(values)
    tied = [s for s, l in got if l == values[1]]
    assert tied == sorted(tied)


def test_gamma_rules():
    arith = fixed(16, offset=5)
    ldr = np.zeros((4, 16), dtype=np.int32)
    ldr[:, :] = np.arange(16)
    count = np.array([0, 16, 4, 15])
    got = arith.gamma(ldr, count).tolist()
    assert got == [0, 31, min(31, 3 + max(ref.lq(12) - 5, 0)), 14]


@pytest.mark.parametrize("q,nm", [(16, 16), (64, 8), (256, 32)])
def test_decision_matches_definition(q, nm):
    arith = fixed(q, offset=1)
    rng = np.random.default_rng(q + 2 * nm)
    us = [random_message(rng, q, nm, 4) for _ in range(200)]
    vs = [random_message(rng, q, int(rng.integers(1, nm + 1)), 4) for _ in range(200)]
    u_sym, u_ldr, _ = pack(us, nm)
    v_sym, v_ldr, v_cnt = pack(vs, nm)
    got = ems.decide(q, nm, arith, u_sym, u_ldr, v_sym, v_ldr, v_cnt)
    for k in range(200):
        assert got[k] == ref.decision(q, 1, us[k], vs[k]), k
