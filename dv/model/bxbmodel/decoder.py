# ============================================================================
# decoder.py : layered schedule, decisions, syndrome and stopping
# ============================================================================
from dataclasses import dataclass

import numpy as np

from . import ems


@dataclass
class Result:
    decisions: np.ndarray      # F x N stored decisions at the stop
    iterations: np.ndarray     # F iterations reported
    success: np.ndarray        # F all syndromes zero
    messages: tuple = None     # stored sym, ldr, count at the stop, F x blocks x Z


class Decoder:
    """Layered decoder of one code for one nm, offset, number format and mode.

    With min_max set the check nodes are min-max and offset is offset_mm.
    """

    def __init__(self, code, nm, offset, fixed=True, iter_max=10, early_stop=True,
                 min_max=False):
        if not 4 <= nm <= 32 or nm > code.q:
            raise ValueError(f"nm {nm} outside 4..min(32, q)")
        if not 1 <= iter_max <= 32:
            raise ValueError(f"iteration limit {iter_max}")
        self.code = code
        self.nm = nm
        self.iter_max = iter_max
        self.early_stop = early_stop
        self.arith = ems.Arithmetic(fixed, code.q, offset, min_max)
        self.block_index = {id(b): i for i, b in enumerate(code.blocks)}
        self.slot = {}
        for col in code.cols:
            for s, b in enumerate(col):
                self.slot[id(b)] = s

    # ------------------------------------------------------------------------
    # Front end
    # ------------------------------------------------------------------------
    def prepare(self, hard, mags, forced):
        field = self.code.gf
        lch = ems.channel_metric(field, hard, mags).astype(self.arith.dtype)
        i_sym, i_ldr, _ = ems.intrinsic_lists(field, hard, mags, self.nm, self.arith)
        return {"lch": lch, "i_sym": i_sym, "i_ldr": i_ldr, "forced": forced}

    # ------------------------------------------------------------------------
    # Decoding
    # ------------------------------------------------------------------------
    def decode(self, hard, mags, forced=None, trace=None):
        """Decode a batch of channel records.

        hard: F x N hard decisions, mags: F x N x m bit magnitudes,
        forced: F x N flags. trace, when given, receives every message.
        """
        code, nm, arith = self.code, self.nm, self.arith
        hard = np.atleast_2d(hard)
        frames = hard.shape[0]
        if forced is None:
            forced = np.zeros(hard.shape, dtype=bool)
        front = self.prepare(hard, mags, forced)

        nblk, z = len(code.blocks), code.z
        e_sym = np.zeros((frames, nblk, z, nm), dtype=np.int64)
        e_ldr = np.zeros((frames, nblk, z, nm), dtype=arith.dtype)
        e_cnt = np.zeros((frames, nblk, z), dtype=np.int64)
        decisions = np.zeros((frames, code.n), dtype=np.int64)
        iterations = np.zeros(frames, dtype=np.int64)
        success = np.zeros(frames, dtype=bool)
        active = np.arange(frames)

        for it in range(1, self.iter_max + 1):
            state = {
                "e_sym": e_sym[active], "e_ldr": e_ldr[active], "e_cnt": e_cnt[active],
                "dec": decisions[active],
                "lch": front["lch"][active], "i_sym": front["i_sym"][active],
                "i_ldr": front["i_ldr"][active], "forced": front["forced"][active],
            }
            for layer in range(code.mb):
                self._layer(state, it, layer, active, trace)
            e_sym[active] = state["e_sym"]
            e_ldr[active] = state["e_ldr"]
            e_cnt[active] = state["e_cnt"]
            decisions[active] = state["dec"]

            zero = ~code.syndrome(state["dec"]).any(axis=1)
            iterations[active] = it
            success[active] = zero
            if trace is not None:
                trace.iteration_end(active, it, zero)
            if self.early_stop:
                active = active[~zero]
            if len(active) == 0:
                break
        return Result(decisions, iterations, success, (e_sym, e_ldr, e_cnt))

    def extrinsic(self, messages):
        """E(n) of every node from the stored messages of a Result.

        Returns sym and ldr (F x N x nm), count and gamma (F x N).
        """
        code, nm, arith = self.code, self.nm, self.arith
        e_sym, e_ldr, e_cnt = messages
        frames, z = e_sym.shape[0], code.z
        sym = np.zeros((frames, code.n, nm), dtype=np.int64)
        ldr = np.zeros((frames, code.n, nm), dtype=arith.dtype)
        count = np.zeros((frames, code.n), dtype=np.int64)
        gamma = np.zeros((frames, code.n), dtype=arith.dtype)
        for j, col in enumerate(code.cols):
            slots = []
            for blk in col:
                bi = self.block_index[id(blk)]
                slots.append((e_sym[:, bi].reshape(frames * z, nm),
                              e_ldr[:, bi].reshape(frames * z, nm),
                              e_cnt[:, bi].reshape(frames * z)))
            s, l, c, g = ems.extrinsic(code.q, nm, arith, slots)
            nodes = slice(j * z, (j + 1) * z)
            sym[:, nodes] = s.reshape(frames, z, nm)
            ldr[:, nodes] = l.reshape(frames, z, nm)
            count[:, nodes] = c.reshape(frames, z)
            gamma[:, nodes] = g.reshape(frames, z)
        return sym, ldr, count, gamma

    def _layer(self, state, it, layer, frames_idx, trace):
        code, nm, arith = self.code, self.nm, self.arith
        field = code.gf
        q, z = code.q, code.z
        a = state["dec"].shape[0]
        t = np.arange(z)
        u_list, ports = [], []
        for p, blk in enumerate(code.rows[layer]):
            v = (t + blk.shift) % z
            nodes = blk.col * z + v
            others = []
            for other in code.cols[blk.col]:
                if other is blk:
                    continue
                bi = self.block_index[id(other)]
                o_sym = state["e_sym"][:, bi, v].reshape(a * z, nm)
                o_ldr = state["e_ldr"][:, bi, v].reshape(a * z, nm)
                o_cnt = state["e_cnt"][:, bi, v].reshape(a * z)
                if it == 1 and self.slot[id(other)] > self.slot[id(blk)]:
                    o_cnt = np.zeros_like(o_cnt)
                others.append((o_sym, o_ldr, o_cnt))
            lch = state["lch"][:, nodes].reshape(a * z, q)
            i_sym = state["i_sym"][:, nodes].reshape(a * z, nm)
            i_ldr = state["i_ldr"][:, nodes].reshape(a * z, nm)
            i_cnt = np.full(a * z, nm, dtype=np.int64)
            u_sym, u_ldr = ems.variable_node(q, nm, arith, lch, i_sym, i_cnt, others)
            forced = state["forced"][:, nodes].reshape(a * z)
            u_sym = np.where(forced[:, None], i_sym, u_sym)
            u_ldr = np.where(forced[:, None], i_ldr, u_ldr)
            u_list.append((u_sym, u_ldr))
            ports.append((blk, v, nodes))

        perm_sym = [field.mul[blk.h, u_sym] for (u_sym, _), (blk, _, _) in zip(u_list, ports)]
        perm_ldr = [u_ldr for _, u_ldr in u_list]
        full = [np.full(a * z, nm, dtype=np.int64)] * len(ports)
        out = ems.check_node(perm_sym, perm_ldr, full, nm, arith)

        for p, ((blk, v, nodes), (v_sym, v_ldr, v_cnt)) in enumerate(zip(ports, out)):
            y = ems.decide(q, nm, arith, perm_sym[p], perm_ldr[p], v_sym, v_ldr, v_cnt)
            x = field.div[y, blk.h]
            back = field.div[v_sym, blk.h]
            live = np.arange(nm)[None, :] < v_cnt[:, None]
            back = np.where(live, back, 0)
            bi = self.block_index[id(blk)]
            state["e_sym"][:, bi, v] = back.reshape(a, z, nm)
            state["e_ldr"][:, bi, v] = v_ldr.reshape(a, z, nm)
            state["e_cnt"][:, bi, v] = v_cnt.reshape(a, z)
            state["dec"][:, nodes] = x.reshape(a, z)
            if trace is not None:
                trace.port(frames_idx, it, layer, p, z, nm,
                           u_list[p], (perm_sym[p], perm_ldr[p]),
                           (v_sym, v_ldr, v_cnt), (back, v_ldr, v_cnt), x)
