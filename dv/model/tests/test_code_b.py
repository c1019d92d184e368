import zlib

import numpy as np
import pytest

from mtmodel import code_tables
from mtmodel.code import (CODE_SEL_A, CODE_SEL_B, DATAWORD_BYTES, INFO_COLS, K, PAYLOAD_BYTES, ROWS, Code, code_b,
                          default_code, get_code)
from mtmodel.crc import check_dataword

Z = 256
N = 36864
ROWS_B = 15
INFO_COLS_B = 129
K_B = 33024


class GF2Check:
    # H of code B expanded from BASE_B alone, apart from the model's encoder and syndrome
    def __init__(self, base):
        base = np.asarray(base)
        rows, cols = np.nonzero(base >= 0)
        shifts = base[rows, cols]
        lanes = np.arange(Z)
        self.check = (rows[:, None] * Z + lanes[None, :]).ravel()
        self.bit = (cols[:, None] * Z + (lanes[None, :] + shifts[:, None]) % Z).ravel()
        self.checks = base.shape[0] * Z

    def syndrome(self, word):
        word = np.asarray(word, dtype=np.int64)
        return np.bincount(self.check, weights=word[self.bit], minlength=self.checks).astype(np.int64) % 2

    def degrees(self):
        return (np.bincount(self.check, minlength=self.checks),
                np.bincount(self.bit, minlength=N))


@pytest.fixture(scope="module")
def check_b():
    return GF2Check(code_tables.BASE_B)


@pytest.fixture(scope="module")
def b():
    return code_b()


def test_sizes(b):
    assert b.name == "B" and b.select == CODE_SEL_B
    assert (b.rows, b.info_cols, b.parity_cols) == (ROWS_B, INFO_COLS_B, 15)
    assert (b.n, b.m, b.k) == (N, 15 * Z, K_B)
    assert (b.payload_bytes, b.dataword_bytes, b.dataword_beats) == (4124, 4128, 258)
    assert b.middle_row == code_tables.MIDDLE_ROW_B and b.s_p == code_tables.SP_B
    assert b.layer_order == tuple(code_tables.LAYER_ORDER_B)
    assert len(b.row_bits) == ROWS_B


def test_code_a_unchanged():
    a = default_code()
    assert a is get_code("A") is get_code(CODE_SEL_A) and a.select == CODE_SEL_A
    assert code_b() is get_code(CODE_SEL_B) is get_code("B") is get_code(code_b())
    assert (ROWS, INFO_COLS, K, PAYLOAD_BYTES, DATAWORD_BYTES) == (12, 132, 33792, 4220, 4224)
    assert (a.rows, a.info_cols, a.k, a.payload_bytes, a.dataword_bytes, a.dataword_beats) == (
        12, 132, 33792, 4220, 4224, 264)
    assert a.layer_order == tuple(code_tables.LAYER_ORDER)
    assert np.array_equal(a.H, np.array(code_tables.BASE))
    with pytest.raises(ValueError):
        Code("C")


def test_weights(b, check_b):
    check_degree, bit_degree = check_b.degrees()
    blocks = bit_degree.reshape(144, Z)
    assert np.all(blocks == blocks[:, :1])
    assert np.all(blocks[:INFO_COLS_B, 0] == 3)
    assert blocks[INFO_COLS_B, 0] == 3
    assert np.all(blocks[INFO_COLS_B + 1:, 0] == 2)

    rows = check_degree.reshape(ROWS_B, Z)
    assert np.all(rows == rows[:, :1])
    assert sorted(rows[:, 0].tolist()) == [27] * 2 + [28] * 13
    assert rows[b.middle_row, 0] == 28
    assert len(check_b.bit) == 418 * Z


def test_no_four_cycles_from_base():
    base = np.array(code_tables.BASE_B)
    for c1 in range(base.shape[1]):
        for c2 in range(c1 + 1, base.shape[1]):
            shared = [r for r in range(ROWS_B) if base[r, c1] >= 0 and base[r, c2] >= 0]
            differences = [(base[r, c1] - base[r, c2]) % Z for r in shared]
            assert len(set(differences)) == len(differences), (c1, c2)


def test_no_four_cycles_expanded(check_b):
    # no two checks share more than one bit
    bit_checks = {}
    for check, bit in zip(check_b.check.tolist(), check_b.bit.tolist()):
        bit_checks.setdefault(bit, []).append(check)
    pairs = set()
    for checks in bit_checks.values():
        checks.sort()
        for i in range(len(checks)):
            for j in range(i + 1, len(checks)):
                pair = (checks[i], checks[j])
                assert pair not in pairs
                pairs.add(pair)


def test_encoded_payloads_satisfy_checks(b, check_b):
    rng = np.random.default_rng(2027)
    for _ in range(200):
        payload = rng.bytes(4124)
        codeword, dataword = b.encode_payload(payload)
        assert codeword.dtype == np.uint8 and codeword.shape == (N,)
        assert set(np.unique(codeword)) <= {0, 1}

        expected = payload + zlib.crc32(payload).to_bytes(4, "little")
        assert dataword == expected and len(dataword) == 4128
        info = np.unpackbits(np.frombuffer(expected, dtype=np.uint8), bitorder="little")
        assert np.array_equal(codeword[:K_B], info)
        assert not check_b.syndrome(codeword).any()
        assert b.dataword(codeword) == dataword


def test_user_bytes_in_same_bits_in_both_codes(b):
    # the first 4,096 bytes take the same channel bits in code A and code B
    rng = np.random.default_rng(8)
    user = rng.bytes(4096)
    word_a, _ = default_code().encode_payload(user + bytes(124))
    word_b, _ = b.encode_payload(user + bytes(28))
    assert np.array_equal(word_a[:4096 * 8], word_b[:4096 * 8])


def test_syndrome_matches_independent_product(b, check_b):
    rng = np.random.default_rng(9)
    word = rng.integers(0, 2, N, dtype=np.uint8)
    assert np.array_equal(b.syndrome(word), check_b.syndrome(word))
    assert b.syndrome(word).shape == (15 * Z,)
    assert b.unsatisfied(word) == int(check_b.syndrome(word).sum()) > 0


def test_single_bit_error_detected(b, check_b):
    rng = np.random.default_rng(10)
    codeword, _ = b.encode_payload(rng.bytes(4124))
    weights = (np.array(code_tables.BASE_B) >= 0).sum(axis=0)
    for position in (0, 12345, K_B - 1, K_B, K_B + Z, 36863):
        bad = codeword.copy()
        bad[position] ^= 1
        assert check_b.syndrome(bad).sum() == weights[position // Z]
        assert b.unsatisfied(bad) == weights[position // Z]


def test_wrong_lengths_rejected(b):
    with pytest.raises(ValueError):
        b.encode_payload(bytes(4220))
    with pytest.raises(ValueError):
        default_code().encode_payload(bytes(4124))
    with pytest.raises(ValueError):
        b.encode_bits(np.zeros(33792, dtype=np.uint8))


def test_crc_position(b):
    rng = np.random.default_rng(11)
    payload = rng.bytes(4124)
    dataword = payload + zlib.crc32(payload).to_bytes(4, "little")
    assert b.check_dataword(dataword)
    assert check_dataword(dataword, 4124)
    assert not default_code().check_dataword(dataword)
    broken = bytearray(dataword)
    broken[4126] ^= 0x40
    assert not b.check_dataword(bytes(broken))
    broken = bytearray(dataword)
    broken[17] ^= 1
    assert not b.check_dataword(bytes(broken))
