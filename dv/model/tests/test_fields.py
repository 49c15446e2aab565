# ============================================================================
# test_fields.py : field tables against galois and the RTL constants
# ============================================================================
import math
import os
import re

import numpy as np
import pytest

from conftest import ROOT
from bxbmodel import gf
from bxbmodel.rtl_tables import read_tables

RTL_TABLES = os.path.join(ROOT, "rtl", "bxb_gf_tables_pkg.sv")

# Typed from the requirements, not taken from the model
REQUIRED_POLY = {
    16:  "x^4 + x + 1",
    64:  "x^6 + x + 1",
    256: "x^8 + x^4 + x^3 + x^2 + 1",
}


def required_field(q):
    import galois
    poly = galois.Poly.Str(REQUIRED_POLY[q])
    field = galois.GF(2 ** poly.degree, irreducible_poly=poly)
    assert field.order == q
    return field


def rtl_field_tables(q):
    """ALOG and LOG of one field as parsed from the package, sizes checked."""
    text = open(RTL_TABLES).read()
    depth = re.search(r"localparam\s+int\s+unsigned\s+ALOG_DEPTH\s*=\s*(\d+)\s*;", text)
    assert depth, "ALOG_DEPTH not found in the package"
    tables = read_tables(RTL_TABLES)
    antilog = np.array(tables[f"ALOG_GF{q}"])
    log = np.array(tables[f"LOG_GF{q}"])
    assert len(antilog) == int(depth.group(1))
    assert len(log) == 256
    return antilog, log


@pytest.mark.parametrize("q", [16, 64, 256])
def test_multiplication_matches_galois(q):
    field = gf.field(q)
    reference = required_field(q)
    symbols = np.arange(q)
    product = np.array(reference(symbols[:, None]) * reference(symbols[None, :]))
    assert np.array_equal(product, field.mul)
    nonzero = np.arange(1, q)
    quotient = np.array(reference(symbols[:, None]) / reference(nonzero[None, :]))
    assert np.array_equal(quotient, field.div[:, 1:])
    assert np.array_equal(np.array(reference(nonzero) ** -1), field.inv[1:])


@pytest.mark.parametrize("q", [16, 64, 256])
def test_polynomials_are_primitive(q):
    import galois
    poly = galois.Poly.Str(REQUIRED_POLY[q])
    assert poly.is_primitive()
    assert int(poly) == gf.PRIMITIVE_POLY[q]
    # The tables are powers of x, so x itself must generate the field
    assert int(required_field(q).primitive_element) == 2


@pytest.mark.parametrize("q", [16, 64, 256])
def test_rtl_log_and_antilog_tables(q):
    antilog, log = rtl_field_tables(q)
    reference = required_field(q)
    powers = np.array(reference(2) ** np.arange(q - 1))
    assert np.array_equal(antilog, powers[np.arange(len(antilog)) % (q - 1)])
    logs = np.array(reference(np.arange(1, q)).log())
    assert np.array_equal(log[1:q], logs)
    assert np.array_equal(gf.field(q).exp[:q - 1], powers)
    assert np.array_equal(gf.field(q).log[1:], logs)


@pytest.mark.parametrize("q", [16, 64, 256])
def test_rtl_table_products_and_inverses(q):
    """Products, inverses and quotients read through the RTL tables.

    The antilog table is indexed without a modulo, so sums of two logs and
    q - 1 plus a difference of logs must land on the right entry."""
    antilog, log = rtl_field_tables(q)
    reference = required_field(q)
    nonzero = np.arange(1, q)
    la = log[nonzero][:, None]
    lb = log[nonzero][None, :]
    assert la.max() <= q - 2

    product = np.array(reference(nonzero[:, None]) * reference(nonzero[None, :]))
    assert np.array_equal(antilog[la + lb], product)

    inverse = np.array(reference(nonzero) ** -1)
    assert np.array_equal(antilog[(q - 1) - log[nonzero]], inverse)

    quotient = np.array(reference(nonzero[:, None]) / reference(nonzero[None, :]))
    assert np.array_equal(antilog[la + (q - 1) - lb], quotient)


def test_rtl_lq_table():
    tables = read_tables(RTL_TABLES)
    for k in range(1, 256):
        assert tables["LQ"][k] == math.floor(2.0 * math.log(k) + 0.5), f"Lq({k})"
    assert (tables["LQ"][1], tables["LQ"][63], tables["LQ"][255]) == (0, 8, 11)


@pytest.mark.parametrize("name", ["OFFSET_RESET", "OFFSET_MM_RESET"])
def test_offset_table_shape_and_range(name):
    table = read_tables(os.path.join(ROOT, "rtl", "bxb_offset_table_pkg.sv"))[name]
    assert len(table) == 3 and all(len(row) == 33 for row in table)
    for f, q in enumerate((16, 64, 256)):
        for nm in range(33):
            assert 0 <= table[f][nm] <= 15
            if nm < 4 or nm > q:
                assert table[f][nm] == 0
