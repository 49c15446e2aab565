# ============================================================================
# vectors.py : frame vector files for the testbench
# ============================================================================
import numpy as np

from . import channel
from .job import FLAG_HARQ_IN, FLAG_HARQ_OUT, FLAG_SYM_OUT, symbol_stride


def _bytes(handle, values, per_line=16):
    values = [int(v) & 0xFF for v in values]
    for start in range(0, len(values), per_line):
        handle.write(" ".join(f"{v:02x}" for v in values[start:start + per_line]) + "\n")


def write_vectors(path, code, job, frame_ids, streams, soft_in, outcomes):
    """Write one vector file for frames that share a code and a job."""
    rm = job.rate_match
    with open(path, "w") as handle:
        handle.write(f"{len(outcomes):x} {code.q:x} {code.n:x}\n")
        for f, outcome in enumerate(outcomes):
            handle.write(" ".join(f"{int(v):x}" for v in (
                frame_ids[f], job.nm, job.iter_max, job.flags, job.offset,
                rm.punct_start, rm.punct_len, rm.short_start, rm.short_len,
                streams.shape[1])) + "\n")
            _bytes(handle, [channel.llr_byte(v) for v in streams[f]])
            if job.flags & FLAG_HARQ_IN:
                _bytes(handle, soft_in[f])
            handle.write(f"{outcome.iterations:x} {outcome.status:x} {outcome.cpl_flags:x}\n")
            if job.flags & FLAG_HARQ_OUT:
                _bytes(handle, outcome.soft_out)
            _bytes(handle, outcome.decisions)
            if job.flags & FLAG_SYM_OUT:
                handle.write(f"{job.sym_k:x}\n")
                _bytes(handle, outcome.symbols)
    return path


def read_vectors(path):
    """Parse a vector file back into dictionaries (used by the self-tests)."""
    tokens = iter(int(tok, 16) for tok in open(path).read().split())
    frames, q, n = next(tokens), next(tokens), next(tokens)
    m = q.bit_length() - 1
    out = []
    for _ in range(frames):
        head = [next(tokens) for _ in range(10)]
        frame = dict(zip(("frame", "nm", "iter_max", "flags", "offset", "punct_start",
                          "punct_len", "short_start", "short_len", "llr_len"), head))
        frame["llr"] = np.array([channel.read_llr_byte(next(tokens))
                                 for _ in range(frame["llr_len"])])
        if frame["flags"] & FLAG_HARQ_IN:
            frame["soft_in"] = np.array([_signed(next(tokens)) for _ in range(n * m)])
        frame["iterations"], frame["status"], frame["cpl_flags"] = (
            next(tokens), next(tokens), next(tokens))
        if frame["flags"] & FLAG_HARQ_OUT:
            frame["soft_out"] = np.array([_signed(next(tokens)) for _ in range(n * m)])
        frame["decisions"] = np.array([next(tokens) for _ in range(n)])
        if frame["flags"] & FLAG_SYM_OUT:
            frame["sym_k"] = next(tokens)
            size = n * symbol_stride(frame["sym_k"])
            frame["symbols"] = np.array([next(tokens) for _ in range(size)])
        out.append(frame)
    return out


def _signed(byte):
    return byte - 256 if byte & 0x80 else byte
