# ============================================================================
# code.py : quasi-cyclic code description, parity matrix, code file format
# ============================================================================
import math
from collections import deque
from dataclasses import dataclass, field as dc_field

import numpy as np

from . import gf

LANES = 16
Z_ALLOWED = (16, 32, 48, 64)
MB_MAX = 12
NB_MAX = 36
N_MAX = 576
EDGE_MAX = 1152
ROW_WEIGHT_MIN = 4
ROW_WEIGHT_MAX = 8


@dataclass(frozen=True)
class Block:
    row: int
    col: int
    shift: int
    h: int


@dataclass
class Code:
    q: int
    z: int
    mb: int
    nb: int
    blocks: list
    name: str = ""
    rows: list = dc_field(init=False)
    cols: list = dc_field(init=False)

    def __post_init__(self):
        self.blocks = sorted(self.blocks, key=lambda b: (b.row, b.col))
        self.rows = [[b for b in self.blocks if b.row == r] for r in range(self.mb)]
        self.cols = [[b for b in self.blocks if b.col == c] for c in range(self.nb)]
        self.gf = gf.field(self.q)

    # ------------------------------------------------------------------------
    # Sizes
    # ------------------------------------------------------------------------
    @property
    def n(self):
        return self.nb * self.z

    @property
    def m(self):
        return self.mb * self.z

    @property
    def k(self):
        return self.n - self.m

    @property
    def kb(self):
        return self.nb - self.mb

    @property
    def bits_per_symbol(self):
        return self.gf.m

    @property
    def edges(self):
        return len(self.blocks) * self.z

    def row_weight(self, r):
        return len(self.rows[r])

    def col_weight(self, c):
        return len(self.cols[c])

    # ------------------------------------------------------------------------
    # Limits
    # ------------------------------------------------------------------------
    def limit_errors(self):
        errors = []
        if self.q not in gf.PRIMITIVE_POLY:
            errors.append(f"field {self.q}")
        if self.z not in Z_ALLOWED:
            errors.append(f"Z {self.z}")
        if not 1 <= self.mb <= MB_MAX or self.mb >= self.nb:
            errors.append(f"mb {self.mb}")
        if not 1 <= self.nb <= NB_MAX:
            errors.append(f"nb {self.nb}")
        if self.n > N_MAX:
            errors.append(f"N {self.n}")
        if self.edges > EDGE_MAX:
            errors.append(f"edges {self.edges}")
        seen = set()
        for b in self.blocks:
            if (b.row, b.col) in seen:
                errors.append(f"duplicate block {b.row},{b.col}")
            seen.add((b.row, b.col))
            if not (0 <= b.row < self.mb and 0 <= b.col < self.nb):
                errors.append(f"block position {b.row},{b.col}")
            if not 0 <= b.shift < self.z:
                errors.append(f"shift {b.shift}")
            if not 1 <= b.h < self.q:
                errors.append(f"coefficient {b.h}")
        for r in range(self.mb):
            if not ROW_WEIGHT_MIN <= self.row_weight(r) <= ROW_WEIGHT_MAX:
                errors.append(f"row {r} weight {self.row_weight(r)}")
        for c in range(self.nb):
            if self.col_weight(c) not in (2, 3):
                errors.append(f"column {c} weight {self.col_weight(c)}")
        return errors

    def check_limits(self):
        errors = self.limit_errors()
        if errors:
            raise ValueError(f"code {self.name} outside limits: " + ", ".join(errors))

    # ------------------------------------------------------------------------
    # Graph
    # ------------------------------------------------------------------------
    def check_index(self, layer, row):
        return layer * self.z + row

    def node_index(self, block, row):
        """Variable node reached by check row `row` of the block's layer."""
        return block.col * self.z + (row + block.shift) % self.z

    def edge_arrays(self):
        """Per block: check indices, variable indices and coefficient, all length Z."""
        rows = np.arange(self.z)
        out = []
        for b in self.blocks:
            out.append((b.row * self.z + rows,
                        b.col * self.z + (rows + b.shift) % self.z,
                        b.h))
        return out

    def parity_matrix(self):
        h = np.zeros((self.m, self.n), dtype=np.int64)
        for checks, nodes, coef in self.edge_arrays():
            h[checks, nodes] = coef
        return h

    def syndrome(self, words):
        """Syndromes of a batch of words (F x N) as an F x M array."""
        words = np.atleast_2d(words)
        synd = np.zeros((words.shape[0], self.m), dtype=np.int64)
        for checks, nodes, coef in self.edge_arrays():
            synd[:, checks] ^= self.gf.mul[coef, words[:, nodes]]
        return synd

    def girth(self):
        """Shortest cycle of the lifted Tanner graph (0 when acyclic)."""
        adj_var = [[] for _ in range(self.n)]
        adj_chk = [[] for _ in range(self.m)]
        for checks, nodes, _ in self.edge_arrays():
            for c, v in zip(checks.tolist(), nodes.tolist()):
                adj_var[v].append(c)
                adj_chk[c].append(v)
        best = None
        for col in range(self.nb):
            start = col * self.z
            dist = {("v", start): 0}
            parent = {("v", start): None}
            queue = deque([("v", start)])
            while queue:
                node = queue.popleft()
                d = dist[node]
                if best is not None and 2 * d >= best:
                    break
                kind, idx = node
                nbrs = adj_var[idx] if kind == "v" else adj_chk[idx]
                other = "c" if kind == "v" else "v"
                for nb_idx in nbrs:
                    nxt = (other, nb_idx)
                    if nxt == parent[node]:
                        continue
                    if nxt in dist:
                        cycle = d + dist[nxt] + 1
                        if best is None or cycle < best:
                            best = cycle
                    else:
                        dist[nxt] = d + 1
                        parent[nxt] = node
                        queue.append(nxt)
        return best or 0

    # ------------------------------------------------------------------------
    # Schedule estimate
    # ------------------------------------------------------------------------
    def layer_stalls(self, interval, latency, iterations=3):
        """Stall cycles at each layer boundary of the last iteration.

        Groups issue in order every `interval` cycles at best, and a group
        waits until every earlier group that touched one of its nodes has
        landed `latency` cycles after its own issue.
        """
        groups = self.z // LANES
        last_touch = np.full(self.n, -10 ** 9, dtype=np.int64)
        time = -interval
        stalls = []
        for _ in range(iterations):
            stalls = []
            for layer in range(self.mb):
                stall = 0
                for g in range(groups):
                    rows = LANES * g + np.arange(LANES)
                    nodes = np.concatenate([self.node_index_array(b, rows)
                                            for b in self.rows[layer]])
                    ready = int(last_touch[nodes].max()) + latency
                    issue = max(time + interval, ready)
                    stall += issue - (time + interval)
                    time = issue
                    last_touch[nodes] = issue
                stalls.append(stall)
        return stalls

    def node_index_array(self, block, rows):
        return block.col * self.z + (rows + block.shift) % self.z

    # ------------------------------------------------------------------------
    # Encodability
    # ------------------------------------------------------------------------
    def dual_diagonal(self):
        """Parity structure of an encodable code, or None.

        Column kb + t (t >= 1) must hold exactly the blocks u_t in row t - 1
        and l_t in row t, both of shift 0. Row r is weighted by w_r, with
        w_0 = 1 and w_t = w_(t-1)·u_t / l_t, so that the dual diagonal cancels
        in the sum of all rows and leaves C on the first parity column.
        Terms of C with equal shifts are merged and zero terms dropped. C of
        one term is always solved; C of two terms only when (a/b)^L is not 1.
        Any other first parity column is not encodable."""
        kb = self.kb
        first = self.cols[kb]
        if len(first) not in (2, 3):
            return None
        upper = {}
        lower = {}
        for t in range(1, self.mb):
            col = self.cols[kb + t]
            if len(col) != 2:
                return None
            a, b = col
            if (a.row, b.row) != (t - 1, t) or a.shift != 0 or b.shift != 0:
                return None
            upper[t] = a.h
            lower[t] = b.h
        mul, div = self.gf.mul, self.gf.div
        weights = [1]
        for t in range(1, self.mb):
            weights.append(int(div[mul[weights[-1], upper[t]], lower[t]]))
        circulant = np.zeros(self.z, dtype=np.int64)
        for b in first:
            circulant[b.shift] ^= mul[weights[b.row], b.h]
        solve = solve_constants(self.gf, circulant)
        if solve is None:
            return None
        return {"weights": weights, "upper": upper, "lower": lower,
                "first": first, "circulant": circulant, "solve": solve}

    def encodable(self):
        return self.dual_diagonal() is not None

    # ------------------------------------------------------------------------
    # Text format
    # ------------------------------------------------------------------------
    def to_text(self):
        lines = [f"{self.q} {self.z} {self.mb} {self.nb} {len(self.blocks)}"]
        for b in self.blocks:
            lines.append(f"{b.row} {b.col} {b.shift} {b.h}")
        return "\n".join(lines) + "\n"

    def write(self, path):
        with open(path, "w") as handle:
            handle.write(self.to_text())


def solve_constants(field, first_row):
    """Constants of the first-parity recurrence for C given by its first row,
    or None when C is outside the solve rule.

    With C = b·P^sb + a·P^sa (sb < sa), p0[j] = c·p0[(j + delta) mod Z] + e[j]
    and e[j] = beta·S[(j - tau) mod Z]."""
    z = len(first_row)
    shifts = [int(s) for s in np.nonzero(first_row)[0]]
    if len(shifts) == 1:
        a = int(first_row[shifts[0]])
        return {"terms": 1, "c": 0, "beta": int(field.inv[a]), "tau": shifts[0],
                "delta": 0, "length": 1, "kappa": 1}
    if len(shifts) != 2:
        return None
    sb, sa = shifts
    b, a = int(first_row[sb]), int(first_row[sa])
    c = int(field.div[a, b])
    delta = sa - sb
    length = z // math.gcd(delta, z)
    power = 1
    for _ in range(length):
        power = int(field.mul[power, c])
    if power == 1:
        return None
    return {"terms": 2, "c": c, "beta": int(field.inv[b]), "tau": sb, "delta": delta,
            "length": length, "kappa": int(field.inv[1 ^ power])}


def circulant_matrix(field, first_row):
    """Z x Z matrix of sum_s c_s P^s, where (P^s x)[i] = x[(i + s) mod Z]."""
    z = len(first_row)
    i = np.arange(z)
    mat = np.zeros((z, z), dtype=np.int64)
    for s in np.nonzero(first_row)[0]:
        mat[i, (i + s) % z] ^= first_row[s]
    return mat


def circulant_inverse(field, first_row):
    mat = circulant_matrix(field, first_row)
    return gf_inverse(field, mat)


def gf_inverse(field, mat):
    """Inverse of a square matrix over GF(q), or None when singular."""
    n = mat.shape[0]
    aug = np.concatenate([mat.copy(), np.eye(n, dtype=np.int64)], axis=1)
    mul, inv = field.mul, field.inv
    for col in range(n):
        pivots = np.nonzero(aug[col:, col])[0]
        if len(pivots) == 0:
            return None
        p = col + pivots[0]
        if p != col:
            aug[[col, p]] = aug[[p, col]]
        aug[col] = mul[inv[aug[col, col]], aug[col]]
        factors = aug[:, col].copy()
        factors[col] = 0
        rows = np.nonzero(factors)[0]
        if len(rows):
            aug[rows] ^= mul[factors[rows][:, None], aug[col][None, :]]
    return aug[:, n:]


def parse_code(text, name=""):
    values = [int(tok) for tok in text.split()]
    q, z, mb, nb, count = values[:5]
    body = values[5:]
    if len(body) != 4 * count:
        raise ValueError(f"code {name}: expected {count} blocks")
    blocks = [Block(*body[4 * i:4 * i + 4]) for i in range(count)]
    code = Code(q, z, mb, nb, blocks, name=name)
    code.check_limits()
    return code


def read_code(path):
    import os
    with open(path) as handle:
        return parse_code(handle.read(), name=os.path.splitext(os.path.basename(path))[0])


def base_cycles(code, max_length):
    """Closed non-backtracking walks of the base graph up to max_length edges.

    Yields (length, shift_sum, coefficient_ratio) for each walk that starts
    by leaving a column through its lowest-numbered block, so every cycle
    class is met at least once.
    """
    mul, div = code.gf.mul, code.gf.div
    blocks = code.blocks
    by_row = code.rows
    by_col = code.cols

    def extend(path, total, ratio):
        length = len(path)
        last = path[-1]
        if length % 2 == 1:
            # leave row of `last` by another block of the same row
            for nxt in by_row[last.row]:
                if nxt is last:
                    continue
                yield from extend(path + [nxt], total + nxt.shift,
                                  int(mul[ratio, nxt.h]))
        else:
            for nxt in by_col[last.col]:
                if nxt is last:
                    continue
                if nxt is path[0]:
                    yield length, total % code.z, ratio
                    continue
                if length + 2 <= max_length:
                    yield from extend(path + [nxt], total - nxt.shift,
                                      int(div[ratio, nxt.h]))

    for start in blocks:
        yield from extend([start], -start.shift, int(code.gf.inv[start.h]))


def girth_estimate(code, max_length=10):
    """Lifted girth from base walks; max_length + 2 when no shorter cycle."""
    best = max_length + 2
    for length, total, _ in base_cycles(code, max_length):
        if total == 0 and length < best:
            best = length
    return best
