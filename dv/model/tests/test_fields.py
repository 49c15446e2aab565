# ============================================================================
# test_fields.py : field tables against galois and the RTL constants
# ============================================================================
import math
import os

import numpy as np
import pytest

from conftest import ROOT
from bxbmodel import gf
from bxbmodel.rtl_tables import read_tables

RTL_TABLES = os.path.join(ROOT, "rtl", "bxb_gf_tables_pkg.sv")


@pytest.mark.parametrize("q", [16, 64, 256])
def test_multiplication_matches_galois(q):
    field = gf.field(q)
    reference = gf.galois_field(q)
    symbols = np.arange(q)
    product = np.array(reference(symbols[:, None]) * reference(symbols[None, :]))
    assert np.array_equal(product, field.mul)
    nonzero = np.arange(1, q)
    quotient = np.array(reference(symbols[:, None]) / reference(nonzero[None, :]))
    assert np.array_equal(quotient, field.div[:, 1:])


@pytest.mark.parametrize("q", [16, 64, 256])
def test_polynomials_are_primitive(q):
    import galois
    assert galois.Poly.Int(gf.PRIMITIVE_POLY[q]).is_primitive()


@pytest.mark.parametrize("q", [16, 64, 256])
def test_rtl_log_and_antilog_tables(q):
    tables = read_tables(RTL_TABLES)
    reference = gf.galois_field(q)
    powers = np.array(reference(2) ** np.arange(q - 1))
    antilog = np.array(tables[f"ALOG_GF{q}"])
    assert np.array_equal(antilog, powers[np.arange(len(antilog)) % (q - 1)])
    logs = np.array(reference(np.arange(1, q)).log())
    assert np.array_equal(np.array(tables[f"LOG_GF{q}"])[1:q], logs)
    assert np.array_equal(gf.field(q).exp[:q - 1], powers)
    assert np.array_equal(gf.field(q).log[1:], logs)


def test_rtl_lq_table():
    tables = read_tables(RTL_TABLES)
    for k in range(1, 256):
        assert tables["LQ"][k] == math.floor(2.0 * math.log(k) + 0.5), f"Lq({k})"
    assert (tables["LQ"][1], tables["LQ"][63], tables["LQ"][255]) == (0, 8, 11)


def test_offset_table_shape_and_range():
    table = read_tables(os.path.join(ROOT, "rtl", "bxb_offset_table_pkg.sv"))["OFFSET_RESET"]
    assert len(table) == 3 and all(len(row) == 33 for row in table)
    for f, q in enumerate((16, 64, 256)):
        for nm in range(33):
            assert 0 <= table[f][nm] <= 15
            if nm < 4 or nm > q:
                assert table[f][nm] == 0
