import zlib

import numpy as np
import pytest

from mtmodel import lms, oec
from mtmodel.oec import (CTX_NOT_COLLECTED, IRQ_MEMBER_DROP, RECOVERED, RECOVERY_MISMATCH, WRONG_CODE, OuterModel,
                         Sums, parity, payload_bytes, rebuild_from)

CODE_A, CODE_B = 0, 1


def random_payloads(rng, count, code):
    return [rng.integers(0, 256, payload_bytes(code), dtype=np.uint8).tobytes() for _ in range(count)]


# outer code


def test_payload_lengths():
    assert payload_bytes(CODE_A) == 4220 and payload_bytes(CODE_B) == 4124
    assert oec.code_of_payload(bytes(4124)) == CODE_B and oec.code_of_payload(bytes(4220)) == CODE_A
    with pytest.raises(ValueError):
        oec.code_of_payload(bytes(4128))
    with pytest.raises(ValueError):
        Sums(CODE_B).add(0, bytes(4220))


@pytest.mark.parametrize("E", [1, 2])
def test_code_b_parity_zeroes_both_sums(E):
    rng = np.random.default_rng(40 + E)
    data = random_payloads(rng, 7, CODE_B)
    group = data + parity(data, E)
    assert all(len(payload) == 4124 for payload in group)
    sums = Sums(CODE_B)
    for index, payload in enumerate(group):
        sums.add(index, payload)
    assert not sums.a.any()
    assert E == 1 or not sums.b.any()


def test_code_b_rebuild_of_two_and_its_crc():
    rng = np.random.default_rng(43)
    data = random_payloads(rng, 6, CODE_B)
    group = data + parity(data, 2)
    for a, b in ((1, 4), (4, 1), (0, 7)):
        sums = Sums(CODE_B)
        for index, payload in enumerate(group):
            if index not in (a, b):
                sums.add(index, payload)
        result = rebuild_from(sums, 2, a, b)
        assert result.status == RECOVERED and result.code == CODE_B
        assert result.payload == group[a]
        # the dataword is 258 beats with the CRC-32 over its own 4,124 bytes in the last four
        assert len(result.dataword) == 4128
        assert result.dataword[4124:] == (zlib.crc32(group[a]) & 0xFFFFFFFF).to_bytes(4, "little")


def test_code_b_check_with_one_missing():
    rng = np.random.default_rng(44)
    data = random_payloads(rng, 3, CODE_B)
    group = data + parity(data, 2)
    sums = Sums(CODE_B)
    for index in (0, 2, 3, 4):
        sums.add(index, group[index])
    assert rebuild_from(sums, 2, 1, None).status == RECOVERED
    changed = bytearray(group[3])
    changed[4123] ^= 0x80
    sums = Sums(CODE_B)
    for index, payload in ((0, group[0]), (2, group[2]), (3, bytes(changed)), (4, group[4])):
        sums.add(index, payload)
    assert rebuild_from(sums, 2, 1, None).status == RECOVERY_MISMATCH


def open_word(group, G, E, context, code):
    return group | G << 16 | E << 24 | context << 28 | code << 31


def test_member_of_the_other_code_is_not_collected():
    errors = []
    model = OuterModel(errors.append)
    rng = np.random.default_rng(45)
    model.open(10, open_word(0x21, 2, 1, 0, CODE_B), slverr=False)
    model.open(12, open_word(0x22, 2, 1, 1, CODE_A), slverr=False)
    assert not errors
    assert model.context(0).code == CODE_B and model.context(1).code == CODE_A

    # code A into the code-B context, code B into the code-A context, then the right codes
    cycle = 100
    for tag, group, code in ((1, 0x21, CODE_A), (2, 0x22, CODE_B), (3, 0x21, CODE_B), (4, 0x22, CODE_A)):
        model.first_beat(cycle, tag, (group, 0), True, code)
        payload = random_payloads(rng, 1, code)[0]
        model.packet_end(cycle + 300, tag, payload, cut=False)
        model.advance(cycle + 400)
        cycle += 500
    model.finish()
    assert model.member_outcome(1) == {WRONG_CODE} and model.member_outcome(2) == {WRONG_CODE}
    assert model.member_outcome(3) == {oec.COLLECTED} and model.member_outcome(4) == {oec.COLLECTED}
    for number in (0, 1):
        view = model.context(number)
        assert view.not_collected and view.bitmap == 1
    assert model.irq_allowed() == {IRQ_MEMBER_DROP}

    # CTX_STATUS reads the code in bit 31, the flags NOT_COLLECTED
    assert model.register_allowed((0, 0), cycle) == {0x21 | 1 << 15 | 2 << 16 | 1 << 22 | 1 << 24 | 1 << 31}
    assert model.register_allowed((1, 0), cycle) == {0x22 | 1 << 15 | 2 << 16 | 1 << 22 | 1 << 24}
    assert model.register_allowed((0, 1), cycle) == {CTX_NOT_COLLECTED}
    assert not errors


def test_encoder_group_code_field():
    fields = oec.decode_enc_group(5 | 2 << 8 | 1 << 16 | 1 << 24)
    assert fields == {"G": 5, "E": 2, "enable": True, "code": CODE_B}
    assert oec.decode_open(open_word(7, 3, 2, 2, CODE_B))["code"] == CODE_B
    assert oec.decode_open(open_word(7, 3, 2, 2, CODE_A))["code"] == CODE_A


# adaptation


def independent_statistics(samples, erased, bits, taps, count):
    """Sums per set by an explicit walk over bits 4 to count - 1."""
    r = np.asarray(samples[:count], dtype=np.int64)
    flags = np.asarray(erased[:count], dtype=bool)
    x = 1 - 2 * np.asarray(bits[:count], dtype=np.int64)
    sums = np.zeros((8, 5), dtype=np.int64)
    for k in range(4, count):
        if flags[k] or flags[k - 1] or flags[k - 2]:
            continue
        e = [r[k - d] - sum(taps[i] * x[k - d - i] for i in range(5 - d)) for d in range(3)]
        j = int(bits[k]) + 2 * int(bits[k - 1]) + 4 * int(bits[k - 2])
        sums[j] += [e[0] * e[1], e[0] * e[2], e[1] * e[1], e[1] * e[2], e[2] * e[2]]
    return sums


def test_code_b_statistics_cover_129_blocks():
    assert lms.info_bits(CODE_A) == 132 * 256 and lms.info_bits(CODE_B) == 129 * 256
    rng = np.random.default_rng(46)
    bits = rng.integers(0, 2, 36864)
    taps = [10, 12, 2, 0, -1]
    samples = rng.integers(-32, 32, 36864)
    erased = rng.random(36864) < 0.05
    count = lms.info_bits(CODE_B)
    # a short piece walked bit by bit, the whole sector against the model's own code-A sums over fewer bits
    assert np.array_equal(np.array(lms.lms_statistics(samples, erased, bits, taps, 600)),
                          independent_statistics(samples, erased, bits, taps, 600))
    code_b = lms.lms_statistics(samples, erased, bits, taps, count)
    assert code_b == lms.lms_statistics(samples[:count], erased[:count], bits[:count], taps, count)
    # bits of blocks 129 to 131 change nothing in code B and everything in code A
    other = samples.copy()
    other[count:] = rng.integers(-32, 32, 36864 - count)
    assert lms.lms_statistics(other, erased, bits, taps, count) == code_b
    assert lms.lms_statistics(other, erased, bits, taps) != lms.lms_statistics(samples, erased, bits, taps)


def test_adaptation_trains_over_the_code():
    rng = np.random.default_rng(47)
    bits = rng.integers(0, 2, 36864)
    samples = [rng.integers(-20, 20, 36864) for _ in range(2)]
    erased = [rng.random(36864) < 0.02 for _ in range(2)]
    taps = [[10, 12, 2, 0, 0], [8, 10, 3, 0, 0]]
    adaptation = lms.Adaptation()
    pending = adaptation.train(samples, erased, bits, taps, 0b11, 3, code=CODE_B)
    for reader in (0, 1):
        stats = lms.lms_statistics(samples[reader], erased[reader], bits, taps[reader], lms.info_bits(CODE_B))
        assert pending[reader] == lms.lms_publish(lms.lms_update([(0, 0)] * 8, stats, 3))
    adaptation.drop()
    assert adaptation.train(samples, erased, bits, taps, 0b11, 3) != pending
