# ============================================================================
# job.py : decode job from LLR bytes to decisions and completion status
# ============================================================================
from dataclasses import dataclass, field as dc_field

import numpy as np

from . import channel
from .decoder import Decoder

FLAG_EARLY_STOP = 0x1
FLAG_CRC_EN = 0x2
FLAG_HARQ_IN = 0x4
FLAG_HARQ_OUT = 0x8
FLAG_MIN_MAX = 0x10

STATUS_OK = 0
STATUS_DECODE_FAIL = 1
STATUS_CRC_FAIL = 2

CPL_CRC_CHECKED = 0x1
CPL_CRC_OK = 0x2


@dataclass
class Job:
    """One decode descriptor. offset is offset_mm when FLAG_MIN_MAX is set."""
    nm: int
    iter_max: int
    flags: int = FLAG_EARLY_STOP
    offset: int = 0
    rate_match: channel.RateMatch = dc_field(default_factory=channel.RateMatch)

    @property
    def min_max(self):
        return bool(self.flags & FLAG_MIN_MAX)


@dataclass
class Outcome:
    decisions: np.ndarray
    iterations: int
    status: int
    cpl_flags: int
    success: bool
    soft_out: np.ndarray = None


def llr_length(code, rate_match):
    return int(rate_match.transmitted(code.n).sum()) * code.bits_per_symbol


def run_jobs(code, job, streams, soft_in=None, trace=None):
    """Decode a batch of frames that share one job description.

    streams: F x llr_len LLR values (already read from the 6-bit bytes),
    soft_in: F x N*m signed soft values or None.
    """
    streams = np.atleast_2d(streams)
    frames = streams.shape[0]
    combine = bool(job.flags & FLAG_HARQ_IN)
    values, softs, forced = [], [], None
    for f in range(frames):
        s_in = soft_in[f] if (combine and soft_in is not None) else None
        b, s, forced = channel.recover(code, streams[f], job.rate_match, s_in, combine)
        values.append(b)
        softs.append(s)
    hard, mags, forced_all = channel.channel_record(code, np.array(values), forced)
    decoder = Decoder(code, job.nm, job.offset, fixed=True, iter_max=job.iter_max,
                      early_stop=bool(job.flags & FLAG_EARLY_STOP), min_max=job.min_max)
    result = decoder.decode(hard, mags, forced_all, trace=trace)

    crc_ok = channel.crc_matches(result.decisions, code.k, code.bits_per_symbol)
    outcomes = []
    for f in range(frames):
        cpl = 0
        if job.flags & FLAG_CRC_EN:
            cpl |= CPL_CRC_CHECKED
            if crc_ok[f]:
                cpl |= CPL_CRC_OK
        if not result.success[f]:
            status = STATUS_DECODE_FAIL
        elif job.flags & FLAG_CRC_EN and not crc_ok[f]:
            status = STATUS_CRC_FAIL
        else:
            status = STATUS_OK
        if trace is not None:
            trace.frame_end(f, result.iterations[f], status, result.success[f])
        outcomes.append(Outcome(result.decisions[f], int(result.iterations[f]), status, cpl,
                                bool(result.success[f]),
                                softs[f] if job.flags & FLAG_HARQ_OUT else None))
    return outcomes
