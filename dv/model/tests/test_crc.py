import zlib

import numpy as np

from mtmodel.crc import check_dataword, crc32


def test_check_value():
    assert crc32(b"123456789") == 0xCBF43926


def test_known_answers():
    assert crc32(b"") == 0
    assert crc32(b"a") == 0xE8B7BE43
    assert crc32(b"The quick brown fox jumps over the lazy dog") == 0x414FA339


def test_random_against_zlib():
    rng = np.random.default_rng(7)
    for length in (1, 3, 64, 4220):
        data = rng.bytes(length)
        assert crc32(data) == zlib.crc32(data)


def test_dataword_check():
    rng = np.random.default_rng(8)
    payload = rng.bytes(4220)
    dataword = payload + zlib.crc32(payload).to_bytes(4, "little")
    assert check_dataword(dataword)
    broken = bytearray(dataword)
    broken[100] ^= 0x10
    assert not check_dataword(bytes(broken))
