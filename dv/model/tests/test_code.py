import zlib

import numpy as np

from mtmodel import code_tables

Z = 256


def test_encoded_payloads_satisfy_checks(code, parity_check):
    rng = np.random.default_rng(2024)
    for _ in range(200):
        payload = rng.bytes(4220)
        codeword, dataword = code.encode_payload(payload)
        assert codeword.dtype == np.uint8 and codeword.shape == (36864,)
        assert set(np.unique(codeword)) <= {0, 1}

        expected = payload + zlib.crc32(payload).to_bytes(4, "little")
        assert dataword == expected
        info = np.unpackbits(np.frombuffer(expected, dtype=np.uint8), bitorder="little")
        assert np.array_equal(codeword[:33792], info)
        assert not parity_check.syndrome(codeword).any()


def test_syndrome_matches_independent_product(code, parity_check):
    rng = np.random.default_rng(5)
    word = rng.integers(0, 2, 36864, dtype=np.uint8)
    assert np.array_equal(code.syndrome(word), parity_check.syndrome(word)[0])
    assert code.syndrome(word).any()


def test_single_bit_error_detected(code, parity_check):
    rng = np.random.default_rng(6)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    weights = (np.array(code_tables.BASE) >= 0).sum(axis=0)
    for position in (0, 12345, 33791, 33792, 34048, 36863):
        bad = codeword.copy()
        bad[position] ^= 1
        assert parity_check.syndrome(bad).sum() == weights[position // Z]


def test_girth_at_least_six():
    base = np.array(code_tables.BASE)
    rows, cols = base.shape
    for c1 in range(cols):
        for c2 in range(c1 + 1, cols):
            shared = [r for r in range(rows) if base[r, c1] >= 0 and base[r, c2] >= 0]
            differences = [(base[r, c1] - base[r, c2]) % Z for r in shared]
            assert len(set(differences)) == len(differences), (c1, c2)


def test_girth_on_expanded_graph(parity_check):
    # no two checks share more than one bit
    bit_checks = {}
    for check, bit in zip(parity_check.check.tolist(), parity_check.bit.tolist()):
        bit_checks.setdefault(bit, []).append(check)
    pairs = set()
    for checks in bit_checks.values():
        checks.sort()
        for i in range(len(checks)):
            for j in range(i + 1, len(checks)):
                pair = (checks[i], checks[j])
                assert pair not in pairs
                pairs.add(pair)
