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
FLAG_SYM_OUT = 0x20

STATUS_OK = 0
STATUS_DECODE_FAIL = 1
STATUS_CRC_FAIL = 2
STATUS_INVALID_DESC = 3
STATUS_DATA_BUS_ERR = 6
STATUS_ABORTED = 7

CPL_CRC_CHECKED = 0x1
CPL_CRC_OK = 0x2

# Symbol output fields
SYM_K_MAX = 32
SYM_ADDR_ALIGN = 16
SYM_BEAT = 16

# Events that end a decode job other than by its own result
EVENT_NONE = "none"
EVENT_ABORT_LOAD = "abort_load"            # abort while loading
EVENT_READ_ERROR = "read_error"            # LLR or soft input read error
EVENT_ABORT_DECODE = "abort_decode"        # abort while decoding or in the soft pass
EVENT_ABORT_LATE = "abort_late"            # abort after the soft pass, ignored
EVENT_DEC_WRITE_ERROR = "dec_write_error"  # decision write error
EVENT_SYM_WRITE_ERROR = "sym_write_error"  # symbol output write error


@dataclass
class Job:
    """One decode descriptor. offset is offset_mm when FLAG_MIN_MAX is set."""
    nm: int
    iter_max: int
    flags: int = FLAG_EARLY_STOP
    offset: int = 0
    rate_match: channel.RateMatch = dc_field(default_factory=channel.RateMatch)
    sym_k: int = 0
    sym_addr: int = 0

    @property
    def min_max(self):
        return bool(self.flags & FLAG_MIN_MAX)

    @property
    def sym_out(self):
        return bool(self.flags & FLAG_SYM_OUT)


@dataclass
class Outcome:
    decisions: np.ndarray
    iterations: int
    status: int
    cpl_flags: int
    success: bool
    soft_out: np.ndarray = None
    symbols: np.ndarray = None     # N*S symbol output bytes with SYM_OUT
    extrinsic: tuple = None        # sym, ldr (N x nm), count, gamma (N) with SYM_OUT


def symbol_stride(sym_k):
    """Bytes per symbol record: count, gamma and K entries, rounded up to beats."""
    return SYM_BEAT * -(-(2 + 2 * sym_k) // SYM_BEAT)


def symbol_records(sym, ldr, count, gamma, sym_k):
    """Symbol output of one frame: N records of symbol_stride(sym_k) bytes.

    Byte 0 count, byte 1 gamma, bytes 2 + 2i and 3 + 2i symbol and LDR of
    entry i for i < K. Entries at or past the count and padding are 0.
    """
    n, nm = sym.shape
    if not 1 <= sym_k <= nm:
        raise ValueError(f"sym_k {sym_k} outside 1..{nm}")
    stride = symbol_stride(sym_k)
    out = np.zeros((n, stride), dtype=np.uint8)
    live = np.arange(sym_k)[None, :] < count[:, None]
    out[:, 0] = count
    out[:, 1] = gamma
    out[:, 2:2 + 2 * sym_k:2] = np.where(live, sym[:, :sym_k], 0)
    out[:, 3:3 + 2 * sym_k:2] = np.where(live, ldr[:, :sym_k], 0)
    return out.reshape(n * stride)


def parse_symbol_records(data, n, sym_k):
    """Count, gamma (N) and entry symbols and LDRs (N x K) from output bytes."""
    stride = symbol_stride(sym_k)
    rows = np.asarray(data, dtype=np.int64).reshape(n, stride)
    return (rows[:, 0], rows[:, 1], rows[:, 2:2 + 2 * sym_k:2],
            rows[:, 3:3 + 2 * sym_k:2])


def symbol_output_step(job):
    """Validation step (1 or 3) whose symbol output rule the job breaks, else 0.

    Both steps give INVALID_DESC. Without SYM_OUT the fields are ignored.
    """
    if not job.sym_out:
        return 0
    if not 1 <= job.sym_k <= SYM_K_MAX or job.sym_addr % SYM_ADDR_ALIGN:
        return 1
    if job.sym_k > job.nm:
        return 3
    return 0


def completion(outcome, event=EVENT_NONE):
    """Status, completion flags and symbol output of a job that meets an event.

    Returns (status, cpl_flags, symbols), symbols None where the job writes
    no symbol output. A symbol output write error still issues every beat.
    """
    symbols = outcome.symbols
    if event in (EVENT_NONE, EVENT_ABORT_LATE):
        return outcome.status, outcome.cpl_flags, symbols
    if event in (EVENT_ABORT_LOAD, EVENT_ABORT_DECODE):
        return STATUS_ABORTED, 0, None
    if event == EVENT_READ_ERROR:
        return STATUS_DATA_BUS_ERR, 0, None
    if event in (EVENT_DEC_WRITE_ERROR, EVENT_SYM_WRITE_ERROR):
        return STATUS_DATA_BUS_ERR, 0, symbols
    raise ValueError(f"unknown event {event}")


def llr_length(code, rate_match):
    return int(rate_match.transmitted(code.n).sum()) * code.bits_per_symbol


def run_jobs(code, job, streams, soft_in=None, trace=None):
    """Decode a batch of frames that share one job description.

    streams: F x llr_len LLR values (already read from the 6-bit bytes),
    soft_in: F x N*m signed soft values or None.
    """
    streams = np.atleast_2d(streams)
    frames = streams.shape[0]
    if symbol_output_step(job):
        raise ValueError(f"symbol output fields sym_k {job.sym_k} sym_addr {job.sym_addr:#x}")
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
    lists = decoder.extrinsic(result.messages) if job.sym_out else None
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
        outcome = Outcome(result.decisions[f], int(result.iterations[f]), status, cpl,
                          bool(result.success[f]),
                          softs[f] if job.flags & FLAG_HARQ_OUT else None)
        if lists is not None:
            outcome.extrinsic = tuple(part[f] for part in lists)
            outcome.symbols = symbol_records(*outcome.extrinsic, job.sym_k)
        outcomes.append(outcome)
    return outcomes
