import hashlib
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
ROWS_B = 15
INFO_COLS_B = 129

# code A as released, frozen: sha-256 of repr() of the tuples and of the include file up to code B
FROZEN_A = {
    "BASE": "a03ae70676120472d05ae5552a6ff68188eba4f02f23117d32e414bd20f5dea3",
    "LAYER_ORDER": "f01f428bfdc15409f117aabf66fb7a8472bb636d93544f023b144db35cc97d9d",
    "COLUMN_ORDER": "ec70f6fe71899d6baff1f2f42bb952bcf9cfbb553de08763accb0a1c3f6e409c",
}
FROZEN_A_INCLUDE = "97390d0da20e215aa1c448a5778fdb76822642ba3a15b3b54e50f22782098594"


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


def check_layer_tables(text, prefix, base, layer_order, column_order):
    z = code_tables.Z
    order = list(layer_order)
    layers = [list(column_order[r]) for r in order]
    flat = [(p, c) for p, cols in enumerate(layers) for c in cols]
    shift = [int(base[order[p], c]) for p, c in flat]

    assert read_scalar(text, prefix + "CIRCS") == len(flat)
    assert read_scalar(text, prefix + "MAX_DEG") == max(len(cols) for cols in layers)
    assert read_vector(text, prefix + "LAYER_ORDER") == order
    assert read_vector(text, prefix + "LAYER_DEG") == [len(cols) for cols in layers]
    assert read_vector(text, prefix + "LAYER_START") == list(
        np.concatenate(([0], np.cumsum([len(cols) for cols in layers])[:-1])))
    assert read_vector(text, prefix + "CIRC_COL") == [c for _, c in flat]
    assert read_vector(text, prefix + "CIRC_SHIFT") == shift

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
    assert read_vector(text, prefix + "CIRC_REL_SHIFT") == rel
    assert read_vector(text, prefix + "CIRC_SWEEP_SHIFT") == [
        (shift[k] - shift[last[c]]) % z for k, (_, c) in enumerate(flat)]
    assert read_vector(text, prefix + "COL_PRE_ROT") == [shift[last[c]] for c in range(COLS)]
    assert read_vector(text, prefix + "COL_LAST_CIRC") == [last[c] for c in range(COLS)]


def test_include_tables(base):
    text = (ROOT / VH).read_text()
    assert read_scalar(text, "CODE_Z") == code_tables.Z
    check_layer_tables(text, "CODE_", base, code_tables.LAYER_ORDER, code_tables.COLUMN_ORDER)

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
    assert "code A girth >= 6: pass" in result.stdout
    assert "code B girth >= 6: pass" in result.stdout
    for path in (VH, PY):
        assert (tmp_path / path).read_bytes() == (ROOT / path).read_bytes(), str(path)


def test_code_a_frozen():
    for name, digest in FROZEN_A.items():
        assert hashlib.sha256(repr(getattr(code_tables, name)).encode()).hexdigest() == digest, name
    text = (ROOT / VH).read_text()
    part = text[:text.index("// code B")]
    assert hashlib.sha256(part.encode()).hexdigest() == FROZEN_A_INCLUDE


# code B

@pytest.fixture(scope="module")
def base_b():
    matrix = np.array(code_tables.BASE_B, dtype=np.int64)
    assert matrix.shape == (ROWS_B, COLS)
    return matrix


def test_size_b(base_b):
    assert np.all((base_b >= -1) & (base_b < code_tables.Z))
    assert int(np.count_nonzero(base_b >= 0)) == 418
    assert int(np.count_nonzero(base_b[:, :INFO_COLS_B] >= 0)) == 387


def test_weights_b(base_b):
    weights = np.count_nonzero(base_b >= 0, axis=0)
    assert np.all(weights[:INFO_COLS_B] == 3)
    assert weights[INFO_COLS_B] == 3
    assert np.all(weights[INFO_COLS_B + 1:] == 2)

    info = np.count_nonzero(base_b[:, :INFO_COLS_B] >= 0, axis=1)
    assert sorted(info.tolist()) == [25] * 3 + [26] * 12
    assert info[code_tables.MIDDLE_ROW_B] == 25
    degrees = np.count_nonzero(base_b >= 0, axis=1)
    assert set(degrees.tolist()) == {27, 28}


def test_parity_structure_b(base_b):
    parity = base_b[:, INFO_COLS_B:]
    middle = code_tables.MIDDLE_ROW_B
    assert parity[0, 0] == code_tables.SP_B and parity[ROWS_B - 1, 0] == code_tables.SP_B
    assert 0 < code_tables.SP_B < code_tables.Z
    assert list(np.flatnonzero(parity[:, 0] >= 0)) == [0, middle, ROWS_B - 1]
    assert parity[middle, 0] == 0
    for j in range(1, ROWS_B):
        assert list(np.flatnonzero(parity[:, j] >= 0)) == [j - 1, j]
        assert parity[j - 1, j] == 0 and parity[j, j] == 0


def test_no_four_cycles_b(base_b):
    # a 4-cycle needs two rows shared by two columns with equal shift differences
    z = code_tables.Z
    for r1 in range(ROWS_B):
        for r2 in range(r1 + 1, ROWS_B):
            shared = np.flatnonzero((base_b[r1] >= 0) & (base_b[r2] >= 0))
            delta = ((base_b[r1, shared] - base_b[r2, shared]) % z).tolist()
            assert len(set(delta)) == len(delta), (r1, r2)


def test_six_cycles_b(base_b):
    # the generator reports none, so none may be found over any three rows
    z = code_tables.Z
    links = {}
    for x in range(ROWS_B):
        for y in range(ROWS_B):
            if x != y:
                shared = np.flatnonzero((base_b[x] >= 0) & (base_b[y] >= 0))
                links[(x, y)] = [(int(c), int(base_b[x, c] - base_b[y, c])) for c in shared]
    found = 0
    for r1 in range(ROWS_B):
        for r2 in range(r1 + 1, ROWS_B):
            for r3 in range(r2 + 1, ROWS_B):
                for c1, d1 in links[(r1, r2)]:
                    for c2, d2 in links[(r2, r3)]:
                        if c2 == c1:
                            continue
                        for c3, d3 in links[(r3, r1)]:
                            if c3 not in (c1, c2) and (d1 + d2 + d3) % z == 0:
                                found += 1
    assert found == 0


def test_orders_b(base_b):
    assert sorted(code_tables.LAYER_ORDER_B) == list(range(ROWS_B))
    assert len(code_tables.COLUMN_ORDER_B) == ROWS_B
    for r in range(ROWS_B):
        assert sorted(code_tables.COLUMN_ORDER_B[r]) == list(np.flatnonzero(base_b[r] >= 0))


def test_include_tables_b(base_b):
    text = (ROOT / VH).read_text()
    assert read_scalar(text, "CODE_B_ROWS") == ROWS_B
    assert read_scalar(text, "CODE_B_INFO_COLS") == INFO_COLS_B
    assert read_scalar(text, "CODE_B_PARITY_COLS") == COLS - INFO_COLS_B
    assert read_scalar(text, "CODE_B_ENC_CIRCS") == 387
    assert read_scalar(text, "CODE_B_MAX_DEG") == 28
    check_layer_tables(text, "CODE_B_", base_b, code_tables.LAYER_ORDER_B, code_tables.COLUMN_ORDER_B)

    assert read_scalar(text, "CODE_B_SP") == code_tables.SP_B
    assert read_scalar(text, "CODE_B_MIDDLE_ROW") == code_tables.MIDDLE_ROW_B
    enc = [(r, c) for r in range(ROWS_B) for c in range(INFO_COLS_B) if base_b[r, c] >= 0]
    assert read_vector(text, "CODE_B_ENC_COL") == [c for _, c in enc]
    assert read_vector(text, "CODE_B_ENC_SHIFT") == [int(base_b[r, c]) for r, c in enc]
    start = read_vector(text, "CODE_B_ENC_ROW_START")
    degree = read_vector(text, "CODE_B_ENC_ROW_DEG")
    for r in range(ROWS_B):
        assert [c for row, c in enc if row == r] == [c for _, c in enc[start[r]:start[r] + degree[r]]]
        assert degree[r] == int(np.count_nonzero(base_b[r, :INFO_COLS_B] >= 0))


def test_include_maxima():
    text = (ROOT / VH).read_text()
    assert read_scalar(text, "CODE_ROWS_MAX") == 15
    assert read_scalar(text, "CODE_CIRCS_MAX") == 421
    assert read_scalar(text, "CODE_MAX_DEG_ALL") == 36
    assert read_scalar(text, "CODE_MAX_DEG") == 36
