# ============================================================================
# trace.py : message trace writer for testbench comparison
# ============================================================================
import numpy as np

KIND_VNU_OUT = 0
KIND_CNP_IN = 1
KIND_CNP_OUT = 2
KIND_WR_MSG = 3
KIND_DECISION = 4
KIND_ITERATION = 5
KIND_FRAME = 6

LANES = 16


class Trace:
    """Collects records of section TRACE_FORMAT for the frames of one decode call."""

    def __init__(self, handle, frame_ids=None):
        self.handle = handle
        self.frame_ids = frame_ids

    def _frame(self, f):
        return int(self.frame_ids[f]) if self.frame_ids is not None else int(f)

    def _line(self, *fields):
        self.handle.write(" ".join(f"{int(x):x}" for x in fields) + "\n")

    def port(self, frames_idx, it, layer, port, z, nm, u_var, u_chk, v_chk, v_var, decision):
        """Records of one port of one block row, all frames and checks.

        Records of one layer are sorted later by group, lane and port, so
        they are buffered here and flushed at the end of each layer.
        """
        count_full = np.full(u_var[0].shape[0], nm)
        pending = getattr(self, "_pending", None)
        if pending is None or pending[0] != (it, layer):
            self.flush()
            self._pending = ((it, layer), [])
        self._pending[1].append((frames_idx, port, z,
                                 [(KIND_VNU_OUT, u_var[0], u_var[1], count_full),
                                  (KIND_CNP_IN, u_chk[0], u_chk[1], count_full),
                                  (KIND_CNP_OUT, v_chk[0], v_chk[1], v_chk[2]),
                                  (KIND_WR_MSG, v_var[0], v_var[1], v_var[2])],
                                 decision))

    def flush(self):
        pending = getattr(self, "_pending", None)
        if not pending:
            return
        (it, layer), ports = pending
        self._pending = None
        frames_idx, _, z, _, _ = ports[0]
        for a, f in enumerate(frames_idx):
            for t in range(z):
                group, lane = divmod(t, LANES)
                row = a * z + t
                for frames_idx_p, port, _, messages, decision in ports:
                    for kind, sym, ldr, count in messages:
                        c = int(count[row])
                        for i in range(c):
                            self._line(kind, self._frame(f), it, layer, group, lane, port,
                                       c, i, sym[row, i], ldr[row, i])
                    self._line(KIND_DECISION, self._frame(f), it, layer, group, lane, port,
                               0, 0, decision[row], 0)

    def iteration_end(self, frames_idx, it, zero):
        self.flush()
        for f, ok in zip(frames_idx, zero):
            self._line(KIND_ITERATION, self._frame(f), it, 0, 0, 0, 0, 0, 0, int(ok), 0)

    def frame_end(self, f, iterations, status, success):
        self.flush()
        self._line(KIND_FRAME, self._frame(f), iterations, 0, 0, 0, 0, 0, 0, status, int(success))
