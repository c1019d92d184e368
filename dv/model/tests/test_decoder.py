import zlib

import numpy as np
import pytest

from mtmodel import code_tables
from mtmodel.code import bits_from_bytes, code_b
from mtmodel.decoder import decode

N = 36864
Z = 256


TABLES_A = (code_tables.BASE, code_tables.LAYER_ORDER, code_tables.COLUMN_ORDER)
TABLES_B = (code_tables.BASE_B, code_tables.LAYER_ORDER_B, code_tables.COLUMN_ORDER_B)


def slow_decode(lc, budget, offset, tables=TABLES_A):
    # one check at a time, with the running minima of the specification
    base, layer_order, column_order = tables
    posterior = [int(v) for v in lc]
    state = {}
    for iteration in range(1, budget + 1):
        satisfied = True
        changed = False
        for row in layer_order:
            columns = column_order[row]
            for lane in range(Z):
                bits = [c * Z + (lane + base[row][c]) % Z for c in columns]
                old = state.get((row, lane))
                reads = [posterior[b] for b in bits]
                if sum(1 for v in reads if v < 0) % 2:
                    satisfied = False
                qs = []
                for i, value in enumerate(reads):
                    r_old = 0
                    if old is not None:
                        min1, min2, index, parity, signs = old
                        mag = max((min2 if i == index else min1) - offset, 0)
                        r_old = -mag if parity ^ signs[i] else mag
                    qs.append(max(-127, min(127, value - r_old)))
                min1, min2, index, parity = 31, 31, 0, 0
                signs = []
                for i, q in enumerate(qs):
                    m = min(abs(q), 31)
                    sign = 1 if q < 0 else 0
                    signs.append(sign)
                    parity ^= sign
                    if m < min1:
                        min2, min1, index = min1, m, i
                    elif m < min2:
                        min2 = m
                state[(row, lane)] = (min1, min2, index, parity, signs)
                for i, q in enumerate(qs):
                    mag = max((min2 if i == index else min1) - offset, 0)
                    r_new = -mag if parity ^ signs[i] else mag
                    new = max(-127, min(127, q + r_new))
                    if (new < 0) != (reads[i] < 0):
                        changed = True
                    posterior[bits[i]] = new
        if satisfied and not changed:
            return True, iteration - 1, np.array(posterior)
    return False, budget, np.array(posterior)


def _codeword(code, seed):
    rng = np.random.default_rng(seed)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    return codeword, rng


def test_codeword_converges_at_zero_iterations(code):
    codeword, _ = _codeword(code, 1)
    lc = np.where(codeword == 1, -9, 9)
    result = decode(lc, 10, False, 1)
    assert result.converged and result.stopped
    assert result.iterations == 0
    assert result.unsat == 0
    assert result.crc_ok is True
    assert result.extrinsic is None
    assert np.array_equal(result.hard, codeword)


def test_flipped_signs_converge(code, parity_check):
    codeword, rng = _codeword(code, 2)
    lc = np.where(codeword == 1, -12, 12)
    flips = rng.choice(N, 40, replace=False)
    lc[flips] = -np.sign(lc[flips]) * rng.integers(1, 6, 40)
    result = decode(lc, 10, False, 2)
    assert result.converged and result.stopped
    assert 1 <= result.iterations < 10
    assert np.array_equal(result.hard, codeword)
    assert result.crc_ok is True
    assert not parity_check.syndrome(result.hard).any()


@pytest.mark.parametrize("offset", [0, 1, 3])
def test_against_slow_reference(code, offset):
    codeword, rng = _codeword(code, 30 + offset)
    lc = np.clip(np.where(codeword == 1, -6, 6) + np.round(rng.normal(0, 4.5, N)), -31, 31).astype(np.int64)
    budget = 3
    result = decode(lc, budget, False, offset)
    converged, iterations, posterior = slow_decode(lc, budget, offset)
    assert result.converged == converged
    assert result.iterations == iterations
    assert np.array_equal(result.posterior, posterior)
    if not converged:
        assert np.array_equal(result.extrinsic, np.clip(posterior - lc, -31, 31))


def test_slow_reference_counts_converging_run(code):
    codeword, rng = _codeword(code, 40)
    lc = np.clip(np.where(codeword == 1, -7, 7) + np.round(rng.normal(0, 3.0, N)), -31, 31).astype(np.int64)
    result = decode(lc, 8, False, 1)
    converged, iterations, posterior = slow_decode(lc, 8, 1)
    assert converged and result.converged
    assert result.iterations == iterations >= 1
    assert np.array_equal(result.posterior, posterior)


def test_failure_reports_unsatisfied(code, parity_check):
    codeword, rng = _codeword(code, 3)
    lc = np.clip(np.where(codeword == 1, -4, 4) + np.round(rng.normal(0, 8, N)), -31, 31).astype(np.int64)
    result = decode(lc, 4, True, 1)
    assert not result.converged
    assert result.swept
    assert result.iterations == 4
    assert result.extrinsic is None
    assert result.unsat == int(parity_check.syndrome(result.hard).sum())
    assert result.unsat > 0
    assert np.array_equal(result.hard, (result.posterior < 0).astype(np.uint8))


def test_non_final_returns_extrinsic(code):
    codeword, rng = _codeword(code, 4)
    lc = np.clip(np.where(codeword == 1, -4, 4) + np.round(rng.normal(0, 8, N)), -31, 31).astype(np.int64)
    result = decode(lc, 3, False, 1)
    assert not result.converged
    assert result.iterations == 3
    assert result.unsat is None
    assert result.crc_ok is None
    expected = np.clip(result.posterior - lc, -31, 31)
    assert np.array_equal(result.extrinsic, expected)
    assert np.abs(result.extrinsic).max() <= 31


def test_sweep_finds_late_codeword(code):
    # one bad bit fixed in the only iteration, seen only by the read-only sweep
    codeword, _ = _codeword(code, 5)
    lc = np.where(codeword == 1, -20, 20)
    lc[777] = -lc[777] // 20
    final = decode(lc, 1, True, 1)
    assert final.converged and final.swept and not final.stopped
    assert final.iterations == 1
    assert final.unsat == 0
    assert np.array_equal(final.hard, codeword)

    not_final = decode(lc, 1, False, 1)
    assert not not_final.converged
    assert not_final.extrinsic is not None


# code B

def _codeword_b(seed):
    rng = np.random.default_rng(seed)
    codeword, dataword = code_b().encode_payload(rng.bytes(4124))
    return codeword, dataword, rng


def _syndrome_b(word):
    base = np.array(code_tables.BASE_B)
    out = np.zeros((base.shape[0], Z), dtype=np.int64)
    lanes = np.arange(Z)
    for r, c in zip(*np.nonzero(base >= 0)):
        out[r] ^= np.asarray(word)[c * Z + (lanes + base[r, c]) % Z]
    return out.ravel()


def test_code_b_codeword_converges_at_zero_iterations():
    codeword, dataword, _ = _codeword_b(101)
    result = decode(np.where(codeword == 1, -9, 9), 10, False, 1, code_b())
    assert result.converged and result.stopped
    assert result.iterations == 0 and result.unsat == 0
    assert result.crc_ok is True
    assert np.array_equal(result.hard, codeword)
    assert code_b().dataword(result.hard) == dataword


def test_code_b_code_by_select():
    codeword, _, rng = _codeword_b(102)
    lc = np.where(codeword == 1, -12, 12)
    flips = rng.choice(N, 30, replace=False)
    lc[flips] = -np.sign(lc[flips]) * rng.integers(1, 6, 30)
    by_code = decode(lc, 10, False, 2, code_b())
    by_name = decode(lc, 10, False, 2, "B")
    by_select = decode(lc, 10, False, 2, 1)
    assert by_code.converged and 1 <= by_code.iterations < 10
    assert np.array_equal(by_code.hard, codeword) and by_code.crc_ok is True
    for other in (by_name, by_select):
        assert other.iterations == by_code.iterations
        assert np.array_equal(other.posterior, by_code.posterior)


@pytest.mark.parametrize("offset", [0, 2])
def test_code_b_against_slow_reference(offset):
    codeword, _, rng = _codeword_b(110 + offset)
    lc = np.clip(np.where(codeword == 1, -6, 6) + np.round(rng.normal(0, 4.5, N)), -31, 31).astype(np.int64)
    result = decode(lc, 2, False, offset, code_b())
    converged, iterations, posterior = slow_decode(lc, 2, offset, TABLES_B)
    assert result.converged == converged
    assert result.iterations == iterations
    assert np.array_equal(result.posterior, posterior)
    if not converged:
        assert np.array_equal(result.extrinsic, np.clip(posterior - lc, -31, 31))


def test_code_b_slow_reference_counts_converging_run():
    codeword, _, rng = _codeword_b(120)
    lc = np.clip(np.where(codeword == 1, -7, 7) + np.round(rng.normal(0, 3.0, N)), -31, 31).astype(np.int64)
    result = decode(lc, 8, False, 1, code_b())
    converged, iterations, posterior = slow_decode(lc, 8, 1, TABLES_B)
    assert converged and result.converged
    assert result.iterations == iterations >= 1
    assert np.array_equal(result.posterior, posterior)
    assert np.array_equal(result.hard, codeword)


def test_code_b_termination_sees_the_last_layers():
    # a weak wrong bit checked only by rows late in the layer order keeps the first iteration from being clean
    codeword, _, _ = _codeword_b(130)
    order = list(code_tables.LAYER_ORDER_B)
    base = np.array(code_tables.BASE_B)
    earliest = {c: min(order.index(r) for r in np.flatnonzero(base[:, c] >= 0)) for c in range(129)}
    late = max(earliest, key=earliest.get)
    assert earliest[late] >= 11
    lc = np.where(codeword == 1, -20, 20)
    bit = late * Z + 77
    lc[bit] = 1 if codeword[bit] else -1
    result = decode(lc, 5, False, 1, code_b())
    assert result.converged and result.stopped
    assert result.iterations == 1
    assert np.array_equal(result.hard, codeword)


def test_code_b_failure_reports_unsatisfied():
    codeword, _, rng = _codeword_b(140)
    lc = np.clip(np.where(codeword == 1, -4, 4) + np.round(rng.normal(0, 8, N)), -31, 31).astype(np.int64)
    result = decode(lc, 4, True, 1, code_b())
    assert not result.converged and result.swept
    assert result.iterations == 4
    assert result.unsat == int(_syndrome_b(result.hard).sum()) > 0
    assert result.crc_ok is False

    partial = decode(lc, 3, False, 1, code_b())
    assert not partial.converged and partial.unsat is None and partial.crc_ok is None
    assert np.array_equal(partial.extrinsic, np.clip(partial.posterior - lc, -31, 31))


def test_code_b_crc_at_its_own_position():
    rng = np.random.default_rng(150)
    payload = rng.bytes(4124)
    good = payload + zlib.crc32(payload).to_bytes(4, "little")
    bad = payload + (zlib.crc32(payload) ^ 1).to_bytes(4, "little")
    for dataword, expected in ((good, True), (bad, False)):
        codeword = code_b().encode_bits(bits_from_bytes(dataword))
        result = decode(np.where(codeword == 1, -9, 9), 3, True, 1, code_b())
        assert result.converged and result.iterations == 0
        assert result.crc_ok is expected
        assert len(code_b().dataword(result.hard)) == 4128
