# ============================================================================
# test_codeword_check.py : the galois codeword check on model codewords
# ============================================================================
import os
import subprocess
import sys

import numpy as np
import pytest

from conftest import CASES, ROOT
from bxbmodel import encoder

CHECKER = os.path.join(ROOT, "dv", "tb", "check_codewords.py")
sys.path.insert(0, os.path.dirname(CHECKER))
import check_codewords  # noqa: E402


def dump_text(entries):
    lines = []
    for name, tag, word in entries:
        lines.append(f"codeword {name} {tag} {len(word)}")
        for start in range(0, len(word), 16):
            lines.append(" ".join(f"{int(s):02x}" for s in word[start:start + 16]))
    return "\n".join(lines) + "\n"


def write_dump(tmp_path, entries, name="dump.txt"):
    path = tmp_path / name
    path.write_text(dump_text(entries))
    return str(path)


def model_words(code, frames, seed):
    rng = np.random.default_rng(seed)
    info = rng.integers(0, code.q, size=(frames, code.k))
    return encoder.encoder_for(code)(info)


def run_check(paths, **options):
    log = []

    class Sink:
        def write(self, text):
            log.append(text)

    failed = check_codewords.check(paths, cases=CASES, out=Sink(), **options)
    return failed, "".join(log)


# ============================================================================
# Model codewords pass
# ============================================================================
def test_every_code_passes(codes, tmp_path):
    entries = []
    singular = set()
    for seed, (name, code) in enumerate(sorted(codes.items())):
        try:
            words = model_words(code, 3, seed)
        except ValueError:
            singular.add(name)
            continue
        for frame, word in enumerate(words):
            entries.append((name, f"{seed}.{frame}", word))
    assert singular == {"gf64_singular_z16_n64"}
    failed, log = run_check([write_dump(tmp_path, entries)], expect=len(entries))
    assert failed == 0, log
    assert f"{len(entries)} codewords checked, 0 failures" in log


def test_command_line_exit_codes(codes, tmp_path):
    code = codes["ref_gf64_n384"]
    words = model_words(code, 2, 7)
    good = write_dump(tmp_path, [("ref_gf64_n384", i, w) for i, w in enumerate(words)], "good.txt")
    words[1, 5] ^= 1
    bad = write_dump(tmp_path, [("ref_gf64_n384", i, w) for i, w in enumerate(words)], "bad.txt")
    log = tmp_path / "run.log"
    log.write_text("codewords written: 1\nPASS top_encode\ncodewords written: 2\n")
    passed = subprocess.run([sys.executable, CHECKER, "--expect-log", str(log), good],
                            capture_output=True, text=True)
    assert passed.returncode == 0 and "codeword check passed" in passed.stdout, passed.stdout
    refused = subprocess.run([sys.executable, CHECKER, bad], capture_output=True, text=True)
    assert refused.returncode == 1 and "FAIL" in refused.stdout

    # A count that the log does not give, or gives wrong, fails the check
    log.write_text("PASS top_encode\n")
    refused = subprocess.run([sys.executable, CHECKER, "--expect-log", str(log), good],
                             capture_output=True, text=True)
    assert refused.returncode == 1, refused.stdout
    log.write_text("codewords written: 3\nPASS\n")
    assert check_codewords.written_count(str(log)) == 3


# ============================================================================
# Faults are caught
# ============================================================================
@pytest.mark.parametrize("name", ["ref_gf64_n384", "gf16_z16_n64", "gf256_z48_n576",
                                  "gf64_dv3_z16_n192"])
def test_one_corrupted_symbol_fails(codes, tmp_path, name):
    code = codes[name]
    words = model_words(code, 4, 11)
    rng = np.random.default_rng(3)
    position = int(rng.integers(code.n))
    words[2, position] ^= int(rng.integers(1, code.q))
    failed, log = run_check([write_dump(tmp_path, [(name, i, w) for i, w in enumerate(words)])])
    assert failed == 1, log
    assert f"{name} 2:" in log


def test_swapped_parity_symbols_fail(codes, tmp_path):
    code = codes["ref_gf64_n384"]
    word = model_words(code, 1, 5)[0]
    nonequal = np.flatnonzero(word[code.k:] != word[code.k])
    assert len(nonequal)
    other = code.k + int(nonequal[0])
    word[[code.k, other]] = word[[other, code.k]]
    failed, _ = run_check([write_dump(tmp_path, [("ref_gf64_n384", 0, word)])])
    assert failed == 1


def test_word_of_another_code_fails(codes, tmp_path):
    word = model_words(codes["gf16_z32_n384"], 1, 9)[0]
    failed, log = run_check([write_dump(tmp_path, [("gf16_dv3_z48_n384", 0, word)])])
    assert failed == 1, log


@pytest.mark.parametrize("text", [
    "",
    "codeword ref_gf64_n384 0 384 01 02\n",
    "codeword no_such_code 0 2 01 02\n",
    "word ref_gf64_n384 0 1 01\n",
    "codeword ref_gf64_n384 0 2 01 zz\n",
])
def test_malformed_dumps_fail(tmp_path, text):
    path = tmp_path / "dump.txt"
    path.write_text(text)
    failed, _ = run_check([str(path)])
    assert failed >= 1


def test_zero_word_and_missing_words_fail(codes, tmp_path):
    zero = np.zeros(codes["ref_gf64_n384"].n, dtype=np.int64)
    failed, log = run_check([write_dump(tmp_path, [("ref_gf64_n384", 0, zero)])])
    assert failed == 1 and "all symbols are zero" in log

    words = model_words(codes["ref_gf64_n384"], 2, 1)
    path = write_dump(tmp_path, [("ref_gf64_n384", i, w) for i, w in enumerate(words)])
    failed, log = run_check([path], expect=3)
    assert failed == 1 and "3 expected" in log

    failed, _ = run_check([str(tmp_path / "absent.txt")])
    assert failed >= 1


def test_symbol_outside_field_fails(codes, tmp_path):
    word = model_words(codes["gf16_z16_n64"], 1, 2)[0]
    word[0] = 16
    failed, log = run_check([write_dump(tmp_path, [("gf16_z16_n64", 0, word)])])
    assert failed == 1 and "outside GF(16)" in log
