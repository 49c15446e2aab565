# ============================================================================
# conftest.py : import path and shared fixtures of the model tests
# ============================================================================
import os
import sys

import pytest

MODEL = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
ROOT = os.path.abspath(os.path.join(MODEL, "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
sys.path.insert(0, MODEL)
sys.path.insert(0, os.path.dirname(__file__))


@pytest.fixture(scope="session")
def codes():
    from bxbmodel.code import read_code
    names = sorted(f for f in os.listdir(CASES) if f.endswith(".code"))
    assert names, "no code files found"
    return {name[:-5]: read_code(os.path.join(CASES, name)) for name in names}
