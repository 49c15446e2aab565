# ============================================================================
# spa.py : flooding sum-product decoder with Walsh-Hadamard check nodes
# ============================================================================
import numpy as np


def walsh_hadamard(values):
    """Unnormalized Walsh-Hadamard transform along the last axis."""
    out = values.copy()
    q = out.shape[-1]
    step = 1
    while step < q:
        shaped = out.reshape(out.shape[:-1] + (q // (2 * step), 2, step))
        a = shaped[..., 0, :].copy()
        b = shaped[..., 1, :].copy()
        shaped[..., 0, :] = a + b
        shaped[..., 1, :] = a - b
        out = shaped.reshape(out.shape)
        step *= 2
    return out


class SumProduct:
    """Flooding sum-product decoder in the probability domain.

    Channel metrics are in LDR units of 0.5 natural logarithm, so the
    probability of symbol x is proportional to exp(-Lch[x] / 2).
    """

    def __init__(self, code, iter_max=20, early_stop=True):
        self.code = code
        self.iter_max = iter_max
        self.early_stop = early_stop
        q, z = code.q, code.z
        checks, nodes, coefs = [], [], []
        for c, v, h in code.edge_arrays():
            checks.append(c)
            nodes.append(v)
            coefs.append(np.full(z, h))
        self.check = np.concatenate(checks)
        self.node = np.concatenate(nodes)
        self.coef = np.concatenate(coefs)
        field = code.gf
        symbols = np.arange(q)
        # permuted index: entry y of the check-domain vector is entry x = y / h
        self.to_check = field.div[symbols[None, :], self.coef[:, None]]
        self.from_check = field.mul[symbols[None, :], self.coef[:, None]]
        self.check_edges = [np.nonzero(self.check == c)[0] for c in range(code.m)]
        self.node_edges = [np.nonzero(self.node == n)[0] for n in range(code.n)]
        self.by_check = np.array(self.check_edges)
        self.by_node_degree = {}
        for n, edges in enumerate(self.node_edges):
            self.by_node_degree.setdefault(len(edges), []).append((n, edges))

    def decode(self, lch):
        """lch: F x N x q channel metric. Returns decisions, iterations, success."""
        code = self.code
        frames = lch.shape[0]
        prior = np.exp(-(lch - lch.min(axis=2, keepdims=True)) / 2.0)
        prior /= prior.sum(axis=2, keepdims=True)
        edges = len(self.node)
        r = np.ones((frames, edges, code.q)) / code.q
        decisions = np.zeros((frames, code.n), dtype=np.int64)
        iterations = np.zeros(frames, dtype=np.int64)
        success = np.zeros(frames, dtype=bool)
        active = np.arange(frames)
        rows = np.arange(edges)[:, None]
        for it in range(1, self.iter_max + 1):
            p = prior[active]
            rr = r[active]
            post = p.copy()
            for degree, group in self.by_node_degree.items():
                nodes = np.array([n for n, _ in group])
                idx = np.array([e for _, e in group])
                prod = rr[:, idx].prod(axis=2)
                post[:, nodes] = p[:, nodes] * prod
            qmsg = post[:, self.node] / np.maximum(rr, 1e-300)
            qmsg /= qmsg.sum(axis=2, keepdims=True)
            permuted = qmsg[:, rows, self.to_check]
            spectrum = walsh_hadamard(permuted)
            grouped = spectrum[:, self.by_check]
            total = grouped.prod(axis=2, keepdims=True)
            safe = np.where(np.abs(grouped) < 1e-300, 1e-300, grouped)
            others = total / safe
            out = walsh_hadamard(others) / code.q
            out = np.maximum(out, 1e-30)
            new = np.empty_like(rr)
            new[:, self.by_check.reshape(-1)] = out.reshape(len(active), -1, code.q)
            new = new[:, rows, self.from_check]
            new /= new.sum(axis=2, keepdims=True)
            r[active] = new
            post = p.copy()
            for degree, group in self.by_node_degree.items():
                nodes = np.array([n for n, _ in group])
                idx = np.array([e for _, e in group])
                post[:, nodes] = p[:, nodes] * new[:, idx].prod(axis=2)
            dec = post.argmax(axis=2)
            decisions[active] = dec
            zero = ~code.syndrome(dec).any(axis=1)
            iterations[active] = it
            success[active] = zero
            if self.early_stop:
                active = active[~zero]
            if len(active) == 0:
                break
        return decisions, iterations, success
