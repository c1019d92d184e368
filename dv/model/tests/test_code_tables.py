import itertools
import re
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

from mtmodel import code_tables

ROOT = Path(__file__).resolve().parents[3]
GENERATOR = ROOT / "scripts" / "gen_code_tables.py"
VH = Path("rtl") / "include" / "mt_code.vh"
PY = Path("dv") / "model" / "mtmodel" / "code_tables.py"

ROWS = 12
COLS = 144
INFO_COLS = 132


@pytest.fixture(scope="module")
def base():
    matrix = np.array(code_tables.BASE, dtype=np.int64)
    assert matrix.shape == (ROWS, COLS)
    return matrix


def test_size(base):
    assert code_tables.Z == 256
    assert np.all((base >= -1) & (base < code_tables.Z))
    assert int(np.count_nonzero(base >= 0)) == 421


def test_column_weights(base):
    weights = np.count_nonzero(base >= 0, axis=0)
    assert np.all(weights[:INFO_COLS] == 3)
    assert weights[INFO_COLS] == 3
    assert np.all(weights[INFO_COLS + 1:] == 2)


def test_information_rows_balanced(base):
    per_row = np.count_nonzero(base[:, :INFO_COLS] >= 0, axis=1)
    assert np.all(per_row == 33)
    triples = {tuple(np.flatnonzero(base[:, c] >= 0)) for c in range(INFO_COLS)}
    assert len(triples) > 12


def test_parity_structure(base):
    parity = base[:, INFO_COLS:]
    s_p = parity[0, 0]
    assert s_p >= 0
    assert parity[ROWS - 1, 0] == s_p
    middle = [r for r in range(1, ROWS - 1) if parity[r, 0] >= 0]
    assert len(middle) == 1 and middle[0] in (5, 6)
    assert parity[middle[0], 0] == 0
    for j in range(1, 12):
        rows = np.flatnonzero(parity[:, j] >= 0)
        assert list(rows) == [j - 1, j]
        assert parity[j - 1, j] == 0 and parity[j, j] == 0


def test_encodable(base):
    # the parity blocks of all rows, summed over GF(2) as shift multisets, leave p_0 unrotated
    terms = {}
    for r in range(ROWS):
        for c in range(INFO_COLS, COLS):
            if base[r, c] >= 0:
                key = (c, int(base[r, c]))
                terms[key] = terms.get(key, 0) ^ 1
    assert {k for k, v in terms.items() if v} == {(INFO_COLS, 0)}


def test_no_four_cycles(base):
    # every pair of columns shares at most one row pair with equal shift differences
    z = code_tables.Z
    present = base >= 0
    for c1 in range(COLS):
        for c2 in range(c1 + 1, COLS):
            common = np.flatnonzero(present[:, c1] & present[:, c2])
            if len(common) < 2:
                continue
            delta = (base[common, c1] - base[common, c2]) % z
            assert len(set(delta.tolist())) == len(common), (c1, c2, common.tolist())


def test_layer_order(base):
    assert sorted(code_tables.LAYER_ORDER) == list(range(ROWS))


def test_column_orders(base):
    assert len(code_tables.COLUMN_ORDER) == ROWS
    for r in range(ROWS):
        order = list(code_tables.COLUMN_ORDER[r])
        assert sorted(order) == list(np.flatnonzero(base[r] >= 0))


def read_vector(text, name):
    match = re.search(r"localparam \[(\w+)\*(\w+)-1:0\] %s = \{(.*?)\};" % name, text, re.S)
    assert match, name
    entries = re.findall(r"(\d+)'d(\d+)", match.group(3))
    return [int(v) for _, v in reversed(entries)]


def read_scalar(text, name):
    match = re.search(r"localparam (?:integer|\[[^\]]*\]) %s = (?:\d+'d)?(\d+);" % name, text)
    assert match, name
    return int(match.group(1))


def test_include_tables(base):
    text = (ROOT / VH).read_text()
    z = code_tables.Z
    order = list(code_tables.LAYER_ORDER)
    layers = [list(code_tables.COLUMN_ORDER[r]) for r in order]
    flat = [(p, c) for p, cols in enumerate(layers) for c in cols]
    shift = [int(base[order[p], c]) for p, c in flat]

    assert read_scalar(text, "CODE_Z") == z
    assert read_scalar(text, "CODE_CIRCS") == len(flat)
    assert read_scalar(text, "CODE_MAX_DEG") == max(len(cols) for cols in layers)
    assert read_vector(text, "CODE_LAYER_ORDER") == order
    assert read_vector(text, "CODE_LAYER_DEG") == [len(cols) for cols in layers]
    assert read_vector(text, "CODE_LAYER_START") == list(
        np.concatenate(([0], np.cumsum([len(cols) for cols in layers])[:-1])))
    assert read_vector(text, "CODE_CIRC_COL") == [c for _, c in flat]
    assert read_vector(text, "CODE_CIRC_SHIFT") == shift

    # orientations walked position by position over two iterations
    last = {}
    for k, (p, c) in enumerate(flat):
        last[c] = k
    orientation = {c: shift[last[c]] for c in range(COLS)}
    rel = []
    for k, (p, c) in enumerate(flat):
        rel.append((shift[k] - orientation[c]) % z)
        orientation[c] = shift[k]
    assert all(orientation[c] == shift[last[c]] for c in range(COLS))
    assert read_vector(text, "CODE_CIRC_REL_SHIFT") == rel
    assert read_vector(text, "CODE_CIRC_SWEEP_SHIFT") == [
        (shift[k] - shift[last[c]]) % z for k, (_, c) in enumerate(flat)]
    assert read_vector(text, "CODE_COL_PRE_ROT") == [shift[last[c]] for c in range(COLS)]
    assert read_vector(text, "CODE_COL_LAST_CIRC") == [last[c] for c in range(COLS)]

    s_p = read_scalar(text, "CODE_SP")
    middle = read_scalar(text, "CODE_MIDDLE_ROW")
    assert base[0, INFO_COLS] == s_p and base[middle, INFO_COLS] == 0
    enc = [(r, c) for r in range(ROWS) for c in range(INFO_COLS) if base[r, c] >= 0]
    assert read_vector(text, "CODE_ENC_COL") == [c for _, c in enc]
    assert read_vector(text, "CODE_ENC_SHIFT") == [int(base[r, c]) for r, c in enc]


def test_generator_reproduces(tmp_path):
    result = subprocess.run([sys.executable, str(GENERATOR), "--out", str(tmp_path)],
                            capture_output=True, text=True, timeout=300)
    assert result.returncode == 0, result.stdout + result.stderr
    assert "girth >= 6: pass" in result.stdout
    for path in (VH, PY):
        assert (tmp_path / path).read_bytes() == (ROOT / path).read_bytes(), str(path)
