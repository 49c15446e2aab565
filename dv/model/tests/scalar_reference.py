# ============================================================================
# scalar_reference.py : per-check decoder written directly from the text
# ============================================================================
import heapq
import math

LDR_MAX = 31


def lq(k):
    return math.floor(2.0 * math.log(k) + 0.5)


def gamma(msg, q, offset, min_max=False):
    if not msg:
        return 0
    if len(msg) == q:
        return LDR_MAX
    if min_max:
        return min(LDR_MAX, msg[-1][1] + offset)
    return min(LDR_MAX, msg[-1][1] + max(lq(q - len(msg)) - offset, 0))


def value(msg, x, g):
    for sym, ldr in msg:
        if sym == x:
            return ldr
    return g


def intrinsic(d, g, nm):
    """Bubble search over flip sets of section 3."""
    m = len(g)
    positions = sorted(range(m), key=lambda i: (g[i], i))

    def key(flips):
        total = sum(g[positions[t]] for t in flips)
        return (total, len(flips), sum(1 << t for t in flips))

    heap = [(key(()), ())]
    out = []
    while heap and len(out) < nm:
        k, flips = heapq.heappop(heap)
        sym = d
        for t in flips:
            sym ^= 1 << positions[t]
        out.append((sym, min(LDR_MAX, k[0])))
        last = flips[-1] if flips else -1
        if last + 1 < m:
            grow = flips + (last + 1,)
            heapq.heappush(heap, (key(grow), grow))
            if flips:
                moved = flips[:-1] + (last + 1,)
                heapq.heappush(heap, (key(moved), moved))
    return out


def lch(d, g, x):
    return sum(g[i] for i in range(len(g)) if ((x ^ d) >> i) & 1)


def vnu(q, nm, offset, i_list, d, g, others, min_max=False):
    if len(others) == 1:
        m_list = [(s, v) for s, v in others[0]]
        g_m = gamma(others[0], q, offset, min_max)
    else:
        v1, v2 = others
        g1, g2 = gamma(v1, q, offset, min_max), gamma(v2, q, offset, min_max)
        syms = {s for s, _ in v1} | {s for s, _ in v2}
        w = sorted((value(v1, x, g1) + value(v2, x, g2), x) for x in syms)[:nm]
        m_list = [(x, val) for val, x in w]
        g_m = g1 + g2
    syms = {s for s, _ in m_list} | {s for s, _ in i_list}
    cand = sorted((value(m_list, x, g_m) + lch(d, g, x), x) for x in syms)[:nm]
    u0 = cand[0][0]
    return [(x, min(LDR_MAX, u - u0)) for u, x in cand]


def ecn(a, b, nm, min_max=False):
    combine = max if min_max else (lambda x, y: x + y)
    pairs = sorted((combine(a[i][1], b[j][1]), i, j)
                   for i in range(len(a)) for j in range(len(b)))
    out, seen = [], set()
    for total, i, j in pairs[:nm + 4]:
        sym = a[i][0] ^ b[j][0]
        if sym in seen:
            continue
        seen.add(sym)
        out.append((sym, min(LDR_MAX, total)))
        if len(out) == nm:
            break
    return out


def check_node(u, nm, min_max=False):
    dc = len(u)
    f = {1: u[0]}
    for k in range(2, dc):
        f[k] = ecn(f[k - 1], u[k - 1], nm, min_max)
    b = {dc: u[dc - 1]}
    for k in range(dc - 1, 1, -1):
        b[k] = ecn(b[k + 1], u[k - 1], nm, min_max)
    v = [b[2]] + [ecn(f[k - 1], b[k + 1], nm, min_max) for k in range(2, dc)] + [f[dc - 1]]
    return v


def decision(q, offset, u, v, min_max=False):
    gu, gv = gamma(u, q, offset, min_max), gamma(v, q, offset, min_max)
    syms = {s for s, _ in u} | {s for s, _ in v}
    return min((value(u, y, gu) + value(v, y, gv), y) for y in syms)[1]


def decode(code, nm, offset, iter_max, hard, mags, forced, early_stop=True, min_max=False):
    """One frame, check by check in group order. Returns decisions, iterations, success."""
    field = code.gf
    q, z = code.q, code.z
    msgs = {}
    dec = [0] * code.n
    lists = {n: intrinsic(int(hard[n]), [int(x) for x in mags[n]], nm) for n in range(code.n)}
    slot = {}
    for col in code.cols:
        for s, blk in enumerate(col):
            slot[(blk.row, blk.col)] = s
    success = False
    it = 0
    for it in range(1, iter_max + 1):
        for layer in range(code.mb):
            for t in range(z):
                u_perm, nodes = [], []
                for blk in code.rows[layer]:
                    n = blk.col * z + (t + blk.shift) % z
                    others = []
                    for other in code.cols[blk.col]:
                        if other is blk:
                            continue
                        absent = it == 1 and slot[(other.row, other.col)] > slot[(blk.row, blk.col)]
                        others.append([] if absent else msgs.get((other.row, n), []))
                    if forced[n]:
                        u = lists[n]
                    else:
                        u = vnu(q, nm, offset, lists[n], int(hard[n]),
                                [int(x) for x in mags[n]], others, min_max)
                    u_perm.append([(int(field.mul[blk.h, s]), l) for s, l in u])
                    nodes.append((n, blk))
                v = check_node(u_perm, nm, min_max)
                for p, (n, blk) in enumerate(nodes):
                    y = decision(q, offset, u_perm[p], v[p], min_max)
                    dec[n] = int(field.div[y, blk.h])
                    msgs[(blk.row, n)] = [(int(field.div[s, blk.h]), l) for s, l in v[p]]
        success = not code.syndrome([dec]).any()
        if success and early_stop:
            break
    return dec, it, success
