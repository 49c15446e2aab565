# ============================================================================
# sim.py : Monte Carlo frame error rate runs over worker processes
# ============================================================================
import multiprocessing
import os
import time
from dataclasses import dataclass

import numpy as np

from . import channel, encoder
from .code import read_code
from .decoder import Decoder

CHUNK = 100

# Layered decoder kinds: fixed point, min-max
DECODERS = {
    "fixed":        (True,  False),
    "float":        (False, False),
    "fixed-minmax": (True,  True),
    "float-minmax": (False, True),
}


@dataclass
class Point:
    ebn0: float
    frames: int
    frame_errors: int
    undetected: int
    iterations: float
    seconds: float

    @property
    def fer(self):
        return self.frame_errors / self.frames


def make_frames(code, ebn0, seed, chunk, count):
    """Codewords and channel LLRs of one chunk; chunk c of seed s is always the same."""
    rng = np.random.default_rng([seed, chunk])
    m = code.bits_per_symbol
    info = channel.random_info(rng, count, code.k, m)
    words = encoder.encoder_for(code)(info)
    real, quant = channel.awgn_llrs(rng, words, m, ebn0, channel.code_rate(code))
    return words, real, quant


def _run_chunk(args):
    code_path, decoder_kind, nm, offset, ebn0, seed, chunk, count, iter_max = args
    code = read_code(code_path)
    words, real, quant = make_frames(code, ebn0, seed, chunk, count)
    no_force = np.zeros(code.n, dtype=bool)
    if decoder_kind == "spa":
        from .ems import channel_metric
        from .spa import SumProduct
        hard, mags, _ = channel.channel_record(code, real, no_force, fixed=False)
        decisions, iterations, success = SumProduct(code, iter_max).decode(
            channel_metric(code.gf, hard, mags))
    else:
        fixed, min_max = DECODERS[decoder_kind]
        hard, mags, forced = channel.channel_record(code, quant if fixed else real,
                                                    no_force, fixed=fixed)
        result = Decoder(code, nm, offset, fixed=fixed, iter_max=iter_max,
                         min_max=min_max).decode(hard, mags, forced)
        decisions, iterations, success = result.decisions, result.iterations, result.success
    wrong = (decisions != words).any(axis=1)
    return int(wrong.sum()), int((wrong & success).sum()), int(iterations.sum())


def run_point(code_path, decoder_kind, nm, offset, ebn0, frames, seed, iter_max,
              workers=None, pool=None):
    chunks = [(code_path, decoder_kind, nm, offset, ebn0, seed, c,
               min(CHUNK, frames - c * CHUNK), iter_max)
              for c in range((frames + CHUNK - 1) // CHUNK)]
    start = time.time()
    own = pool is None
    if own:
        pool = multiprocessing.Pool(workers or os.cpu_count())
    try:
        results = pool.map(_run_chunk, chunks)
    finally:
        if own:
            pool.close()
    errors = sum(r[0] for r in results)
    undetected = sum(r[1] for r in results)
    iterations = sum(r[2] for r in results) / frames
    return Point(ebn0, frames, errors, undetected, iterations, time.time() - start)
