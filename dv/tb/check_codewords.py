#!/usr/bin/env python3
# ============================================================================
# check_codewords.py : H·c = 0 of dumped codewords in galois
# ============================================================================
"""Check every codeword of one or more dump files against its code's parity
matrix, computed with galois alone.

A dump file is a stream of whitespace-separated tokens. Each codeword is
the keyword ``codeword``, the code name (a file in the cases folder without
``.code``), a tag, the decimal symbol count N and N hexadecimal symbols.

With --expect-log, the number of codewords is read from the last line
``codewords written: N`` of the testbench log.

Usage: check_codewords.py [--cases DIR] [--expect N | --expect-log LOG] DUMP...
"""
import argparse
import os
import re
import sys

import galois
import numpy as np

# Typed from the requirements
POLYNOMIALS = {
    16:  "x^4 + x + 1",
    64:  "x^6 + x + 1",
    256: "x^8 + x^4 + x^3 + x^2 + 1",
}

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


class DumpError(Exception):
    pass


# ============================================================================
# Codes
# ============================================================================
def field_of(q):
    if q not in POLYNOMIALS:
        raise DumpError(f"field size {q} is not supported")
    poly = galois.Poly.Str(POLYNOMIALS[q])
    return galois.GF(2 ** poly.degree, irreducible_poly=poly)


def read_code(path):
    """Field, size N and the edges of H of a code file.

    The edges are returned sorted by check, as check indices, node indices
    and coefficients, so H·c is one product per edge and one sum per check."""
    tokens = open(path).read().split()
    try:
        values = [int(token, 10) for token in tokens]
    except ValueError as error:
        raise DumpError(f"{path}: {error}") from None
    if len(values) < 5:
        raise DumpError(f"{path}: header is incomplete")
    q, z, mb, nb, count = values[:5]
    body = values[5:]
    if len(body) != 4 * count:
        raise DumpError(f"{path}: {count} blocks declared, {len(body) / 4:g} given")

    field = field_of(q)
    h = np.zeros((mb * z, nb * z), dtype=np.int64)
    t = np.arange(z)
    for index in range(count):
        row, col, shift, coef = body[4 * index:4 * index + 4]
        if not (0 <= row < mb and 0 <= col < nb and 0 <= shift < z and 0 < coef < q):
            raise DumpError(f"{path}: block {index} ({row} {col} {shift} {coef}) out of range")
        if h[row * z, col * z + shift]:
            raise DumpError(f"{path}: block {row},{col} given twice")
        # Check r·Z + t holds node j·Z + (t + s) mod Z with coefficient h
        h[row * z + t, col * z + (t + shift) % z] = coef
    checks, nodes = np.nonzero(h)
    return field, nb * z, (checks, nodes, field(h[checks, nodes]))


def syndrome(field, edges, word):
    checks, nodes, coefs = edges
    products = coefs * field(word)[nodes]
    starts = np.flatnonzero(np.r_[True, checks[1:] != checks[:-1]])
    return checks[starts], np.add.reduceat(products, starts)


# ============================================================================
# Dumps
# ============================================================================
def read_dump(path):
    """List of (code, tag, symbols) in file order."""
    tokens = open(path).read().split()
    words = []
    pos = 0
    while pos < len(tokens):
        if tokens[pos] != "codeword" or pos + 4 > len(tokens):
            raise DumpError(f"{path}: token {pos} ({tokens[pos]!r}) does not start a codeword")
        code, tag, count = tokens[pos + 1], tokens[pos + 2], tokens[pos + 3]
        try:
            count = int(count, 10)
            symbols = [int(token, 16) for token in tokens[pos + 4:pos + 4 + count]]
        except ValueError as error:
            raise DumpError(f"{path}: codeword {tag}: {error}") from None
        if len(symbols) != count:
            raise DumpError(f"{path}: codeword {tag} ends after {len(symbols)} of {count} symbols")
        words.append((code, tag, symbols))
        pos += 4 + count
    return words


def check(paths, cases=CASES, expect=None, out=sys.stdout):
    """Number of failing codewords, counting every fault that stops a check."""
    codes = {}
    checked = 0
    failed = 0
    for path in paths:
        try:
            words = read_dump(path)
        except (DumpError, OSError) as error:
            print(f"FAIL {error}", file=out)
            failed += 1
            continue
        for code, tag, symbols in words:
            checked += 1
            try:
                if code not in codes:
                    codes[code] = read_code(os.path.join(cases, code + ".code"))
                field, n, edges = codes[code]
                if len(symbols) != n:
                    raise DumpError(f"{len(symbols)} symbols, code has N = {n}")
                if max(symbols) >= field.order:
                    raise DumpError(f"symbol {max(symbols):x} outside GF({field.order})")
                # A zero word passes every H, and the testbench never encodes zero information
                if not any(symbols):
                    raise DumpError("all symbols are zero")
                checks, sums = syndrome(field, edges, symbols)
            except (DumpError, OSError) as error:
                print(f"FAIL {path} {code} {tag}: {error}", file=out)
                failed += 1
                continue
            bad = checks[np.asarray(sums) != 0]
            if len(bad):
                print(f"FAIL {path} {code} {tag}: {len(bad)} checks nonzero, first {bad[0]}",
                      file=out)
                failed += 1
    if checked == 0:
        print("FAIL no codeword found", file=out)
        failed += 1
    if expect is not None and checked != expect:
        print(f"FAIL {checked} codewords found, {expect} expected", file=out)
        failed += 1
    print(f"{checked} codewords checked, {failed} failures", file=out)
    return failed


def written_count(log_path):
    """Codeword count that the testbench reported, or None."""
    counts = re.findall(r"^codewords written: (\d+)\s*$", open(log_path).read(), re.M)
    return int(counts[-1]) if counts else None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dumps", nargs="+")
    parser.add_argument("--cases", default=CASES)
    parser.add_argument("--expect", type=int)
    parser.add_argument("--expect-log")
    args = parser.parse_args()
    expect = args.expect
    if args.expect_log is not None:
        try:
            expect = written_count(args.expect_log)
        except OSError as error:
            print(f"FAIL codeword check: {error}")
            return 1
        if expect is None:
            print(f"FAIL codeword check: {args.expect_log} gives no codeword count")
            return 1
    failed = check(args.dumps, args.cases, expect)
    print("codeword check passed" if failed == 0 else "FAIL codeword check")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
