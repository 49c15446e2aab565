# ============================================================================
# ems.py : EMS and min-max node arithmetic, fixed and floating point
# ============================================================================

import numpy as np

LDR_MAX = 31
INF_FIXED = 1 << 20


# ----------------------------------------------------------------------------
# Number formats
# ----------------------------------------------------------------------------
class Arithmetic:
    """Saturation, Lq, pair value and gamma for one number format and mode.

    The fixed format is the decoder's: integers in units of 0.5, LDRs
    saturated at 31. The float format keeps the same unit with no rounding
    and no saturation, so the two decoders take the same channel values.
    In min-max mode the offset is offset_mm.
    """

    def __init__(self, fixed, q, offset, min_max=False):
        self.fixed = fixed
        self.q = q
        self.offset = offset
        self.min_max = min_max
        self.dtype = np.int32 if fixed else np.float64
        self.inf = INF_FIXED if fixed else np.inf
        k = np.arange(256)
        if fixed:
            lq = np.floor(2.0 * np.log(np.maximum(k, 1)) + 0.5).astype(np.int32)
        else:
            lq = 2.0 * np.log(np.maximum(k, 1))
        self.lq = lq

    def sat(self, value):
        if self.fixed:
            return np.minimum(value, LDR_MAX)
        return value

    def pair_value(self, a_ldr, b_ldr):
        if self.min_max:
            return np.maximum(a_ldr, b_ldr)
        return a_ldr + b_ldr

    def gamma(self, ldr, count):
        """gamma of messages (B x nm entries, B counts); absent messages give 0."""
        last = np.take_along_axis(ldr, np.maximum(count - 1, 0)[:, None], axis=1)[:, 0]
        if self.min_max:
            value = self.sat(last + self.offset)
        else:
            value = self.sat(last + np.maximum(self.lq[np.clip(self.q - count, 0, 255)]
                                               - self.offset, 0))
        value = np.where(count >= self.q, LDR_MAX, value)
        value = np.where(count == 0, 0, value)
        return value.astype(self.dtype)


# ----------------------------------------------------------------------------
# Dense helpers
# ----------------------------------------------------------------------------
def scatter_dense(q, sym, values, count, fill, dtype):
    """Dense B x q table holding `values` at `sym` for valid entries, `fill` elsewhere."""
    batch, width = sym.shape
    table = np.empty((batch, q + 1), dtype=dtype)
    table[:] = np.asarray(fill, dtype=dtype)[:, None] if np.ndim(fill) else fill
    valid = np.arange(width)[None, :] < count[:, None]
    index = np.where(valid, sym, q)
    np.put_along_axis(table, index, values.astype(dtype), axis=1)
    return table[:, :q]


def member_dense(q, sym, count):
    batch, width = sym.shape
    table = np.zeros((batch, q + 1), dtype=bool)
    valid = np.arange(width)[None, :] < count[:, None]
    index = np.where(valid, sym, q)
    np.put_along_axis(table, index, True, axis=1)
    return table[:, :q]


def smallest_dense(values, mask, keep, inf):
    """The `keep` smallest (value, symbol) pairs among masked symbols.

    Returns symbols, values and counts, ascending; unused slots hold
    symbol 0 and value inf.
    """
    batch, q = values.shape
    masked = np.where(mask, values, inf)
    order = np.argsort(masked, axis=1, kind="stable")[:, :keep]
    chosen = np.take_along_axis(masked, order, axis=1)
    count = np.minimum(mask.sum(axis=1), keep)
    valid = np.arange(keep)[None, :] < count[:, None]
    sym = np.where(valid, order, 0)
    chosen = np.where(valid, chosen, inf)
    return sym.astype(np.int64), chosen, count.astype(np.int64)


# ----------------------------------------------------------------------------
# Channel front end
# ----------------------------------------------------------------------------
def channel_metric(field, hard, mags):
    """Lch for every symbol: F x N x q from hard decisions and bit magnitudes."""
    flips = hard[..., None] ^ np.arange(field.q)
    bits = field.bits[flips]
    return (bits * mags[..., None, :]).sum(axis=-1)


def intrinsic_lists(field, hard, mags, nm, arith):
    """Intrinsic lists (F x N x nm) by the key (sum, flips, W) of section 3."""
    m = field.m
    order = np.lexsort((np.broadcast_to(np.arange(m), mags.shape), mags), axis=-1)
    rank = np.empty_like(order)
    np.put_along_axis(rank, order, np.broadcast_to(np.arange(m), mags.shape), axis=-1)
    weight_of_bit = (1 << rank)
    pattern = np.arange(field.q)
    bits = field.bits[pattern]
    sums = (bits * mags[..., None, :]).sum(axis=-1)
    popcount = np.broadcast_to(bits.sum(axis=-1), sums.shape)
    w = (bits * weight_of_bit[..., None, :]).sum(axis=-1)
    keys = np.lexsort((w, popcount, sums), axis=-1)[..., :nm]
    sym = hard[..., None] ^ keys
    ldr = arith.sat(np.take_along_axis(sums, keys, axis=-1))
    return sym.astype(np.int64), ldr.astype(arith.dtype), sums


# ----------------------------------------------------------------------------
# Elementary step
# ----------------------------------------------------------------------------
_pair_cache = {}


def _pairs(nm):
    """(i, j) pairs that can fall in the first nm + 4 of (value, i, j) order.

    Every pair (i', j') with i' <= i and j' <= j comes no later than (i, j),
    for the sum and the max alike, because both are monotone in i and j.
    """
    if nm not in _pair_cache:
        limit = nm + 4
        pairs = [(i, j) for i in range(nm) for j in range(nm)
                 if (i + 1) * (j + 1) <= limit]
        rows = np.array([p[0] for p in pairs], dtype=np.int64)
        cols = np.array([p[1] for p in pairs], dtype=np.int64)
        _pair_cache[nm] = (rows, cols)
    return _pair_cache[nm]


def ecn(a_sym, a_ldr, a_cnt, b_sym, b_ldr, b_cnt, nm, arith):
    """ECN(A, B) of section 7 over a batch; returns sym, ldr, count."""
    rows, cols = _pairs(nm)
    limit = nm + 4
    values = arith.pair_value(a_ldr[:, rows], b_ldr[:, cols])
    valid = (rows[None, :] < a_cnt[:, None]) & (cols[None, :] < b_cnt[:, None])
    values = np.where(valid, values, arith.inf)
    order = np.argsort(values, axis=1, kind="stable")[:, :limit]
    taken_value = np.take_along_axis(values, order, axis=1)
    taken_valid = np.take_along_axis(valid, order, axis=1)
    taken_sym = a_sym[np.arange(len(a_sym))[:, None], rows[order]] ^ \
        b_sym[np.arange(len(b_sym))[:, None], cols[order]]

    earlier = np.tril(np.ones((limit, limit), dtype=bool), k=-1)
    same = (taken_sym[:, :, None] == taken_sym[:, None, :]) & earlier[None] \
        & taken_valid[:, None, :]
    emitted = taken_valid & ~same.any(axis=2)
    keep = emitted & (np.cumsum(emitted, axis=1) <= nm)
    count = keep.sum(axis=1)
    pick = np.argsort(~keep, axis=1, kind="stable")[:, :nm]
    out_sym = np.take_along_axis(taken_sym, pick, axis=1)
    out_ldr = arith.sat(np.take_along_axis(taken_value, pick, axis=1))
    live = np.arange(nm)[None, :] < count[:, None]
    out_sym = np.where(live, out_sym, 0)
    out_ldr = np.where(live, out_ldr, LDR_MAX if arith.fixed else np.inf)
    return out_sym.astype(np.int64), out_ldr.astype(arith.dtype), count.astype(np.int64)


# ----------------------------------------------------------------------------
# Check node
# ----------------------------------------------------------------------------
def check_node(u_sym, u_ldr, u_cnt, nm, arith):
    """Forward-backward update; inputs are lists of dc batches, returns V list."""
    dc = len(u_sym)
    fwd = {1: (u_sym[0], u_ldr[0], u_cnt[0])}
    for k in range(2, dc):
        fwd[k] = ecn(*fwd[k - 1], u_sym[k - 1], u_ldr[k - 1], u_cnt[k - 1], nm, arith)
    bwd = {dc: (u_sym[dc - 1], u_ldr[dc - 1], u_cnt[dc - 1])}
    for k in range(dc - 1, 1, -1):
        bwd[k] = ecn(*bwd[k + 1], u_sym[k - 1], u_ldr[k - 1], u_cnt[k - 1], nm, arith)
    out = [bwd[2]]
    for k in range(2, dc):
        out.append(ecn(*fwd[k - 1], *bwd[k + 1], nm, arith))
    out.append(fwd[dc - 1])
    return out


# ----------------------------------------------------------------------------
# Variable node
# ----------------------------------------------------------------------------
def variable_node(q, nm, arith, lch, i_sym, i_cnt, others):
    """U of section 5 for a batch.

    lch: B x q exact channel metric, i_sym: B x nm intrinsic symbols,
    others: list of (sym, ldr, count) of the other slots (count 0 when absent).
    """
    if len(others) == 1:
        m_sym, m_val, m_cnt = others[0]
        g_m = arith.gamma(m_val, m_cnt)
    else:
        (s1, l1, c1), (s2, l2, c2) = others
        g1 = arith.gamma(l1, c1)
        g2 = arith.gamma(l2, c2)
        d1 = scatter_dense(q, s1, l1, c1, g1, arith.dtype)
        d2 = scatter_dense(q, s2, l2, c2, g2, arith.dtype)
        union = member_dense(q, s1, c1) | member_dense(q, s2, c2)
        m_sym, m_val, m_cnt = smallest_dense(d1 + d2, union, nm, arith.inf)
        g_m = (g1 + g2).astype(arith.dtype)

    dense = scatter_dense(q, m_sym, m_val, m_cnt, g_m, arith.dtype)
    mask = member_dense(q, m_sym, m_cnt) | member_dense(q, i_sym, i_cnt)
    u_sym, u_val, _ = smallest_dense(dense + lch, mask, nm, arith.inf)
    u_ldr = arith.sat(u_val - u_val[:, :1])
    return u_sym, u_ldr.astype(arith.dtype)


# ----------------------------------------------------------------------------
# Decision
# ----------------------------------------------------------------------------
def decide(q, nm, arith, u_sym, u_ldr, v_sym, v_ldr, v_cnt):
    batch = u_sym.shape[0]
    u_cnt = np.full(batch, nm, dtype=np.int64)
    gu = arith.gamma(u_ldr, u_cnt)
    gv = arith.gamma(v_ldr, v_cnt)
    total = scatter_dense(q, u_sym, u_ldr, u_cnt, gu, arith.dtype) + \
        scatter_dense(q, v_sym, v_ldr, v_cnt, gv, arith.dtype)
    mask = member_dense(q, u_sym, u_cnt) | member_dense(q, v_sym, v_cnt)
    total = np.where(mask, total, arith.inf)
    return np.argmin(total, axis=1).astype(np.int64)


# ----------------------------------------------------------------------------
# Extrinsic lists
# ----------------------------------------------------------------------------
def merge(q, nm, arith, first, second):
    """Merge step of the extrinsic list for a batch of message pairs.

    first, second: (sym, ldr, count). Returns sym, ldr, count and gamma of
    the renormalized, saturated result; unused slots hold symbol 0 and 31.
    """
    (s1, l1, c1), (s2, l2, c2) = first, second
    g1 = arith.gamma(l1, c1)
    g2 = arith.gamma(l2, c2)
    total = scatter_dense(q, s1, l1, c1, g1, arith.dtype) + \
        scatter_dense(q, s2, l2, c2, g2, arith.dtype)
    union = member_dense(q, s1, c1) | member_dense(q, s2, c2)
    sym, value, count = smallest_dense(total, union, nm, arith.inf)
    live = np.arange(nm)[None, :] < count[:, None]
    ldr = arith.sat(np.where(live, value - value[:, :1], 0))
    ldr = np.where(live, ldr, LDR_MAX if arith.fixed else np.inf).astype(arith.dtype)
    return sym, ldr, count, arith.gamma(ldr, count)


def extrinsic(q, nm, arith, slots):
    """E(n) from the stored messages of a node's dv edge slots, in slot order."""
    if len(slots) not in (2, 3):
        raise ValueError(f"extrinsic list of a column of weight {len(slots)}")
    sym, ldr, count, gamma = merge(q, nm, arith, slots[0], slots[1])
    if len(slots) == 3:
        sym, ldr, count, gamma = merge(q, nm, arith, (sym, ldr, count), slots[2])
    return sym, ldr, count, gamma
