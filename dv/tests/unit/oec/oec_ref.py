"""Outer erasure code over GF(2^8) in NumPy, written from the algorithm specification."""

import zlib

import numpy as np

FIELD_POLY = 0x11D
PAYLOAD_BYTES = 4220
DATAWORD_BYTES = 4224
# code B's payload and dataword
PAYLOAD_BYTES_B = 4124
DATAWORD_BYTES_B = 4128
BEAT_BYTES = 16
BEATS = DATAWORD_BYTES // BEAT_BYTES
BEATS_B = DATAWORD_BYTES_B // BEAT_BYTES


def _tables():
    exp = np.zeros(512, dtype=np.int64)
    log = np.zeros(256, dtype=np.int64)
    value = 1
    for power in range(255):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= FIELD_POLY
    exp[255:510] = exp[0:255]
    return exp, log


EXP, LOG = _tables()

# full product table, rows by the constant
MUL = np.zeros((256, 256), dtype=np.uint8)
for _a in range(1, 256):
    MUL[_a, 1:] = EXP[LOG[_a] + LOG[np.arange(1, 256)]]


def alpha_power(power):
    return int(EXP[power % 255])


def inverse(value):
    assert value != 0
    return int(EXP[(255 - LOG[value]) % 255])


def scale(constant, payload):
    """Every byte of a payload times a field constant."""
    return MUL[constant][payload]


def sums(members):
    """Sums A and B over the members given as {index: payload}, all of one length."""
    length = len(next(iter(members.values()))) if members else PAYLOAD_BYTES
    total_a = np.zeros(length, dtype=np.uint8)
    total_b = np.zeros(length, dtype=np.uint8)
    for index, payload in members.items():
        total_a ^= payload
        total_b ^= scale(alpha_power(index), payload)
    return total_a, total_b


def solve(members, missing_a, missing_b=None):
    """Payload at index a from the known members, with b also missing or not."""
    total_a, total_b = sums(members)
    if missing_b is None:
        return total_a
    factor = inverse(alpha_power(missing_a) ^ alpha_power(missing_b))
    return scale(factor, total_b ^ scale(alpha_power(missing_b), total_a))


def check_passes(members, missing_a):
    total_a, total_b = sums(members)
    return bool(np.array_equal(total_b, scale(alpha_power(missing_a), total_a)))


def encode_group(rng, size_g, size_e, length=PAYLOAD_BYTES):
    """G random data payloads followed by E parity payloads, as a list by index."""
    data = [np.frombuffer(rng.randbytes(length), dtype=np.uint8).copy() for _ in range(size_g)]
    known = dict(enumerate(data))
    if size_e == 1:
        parity = [solve(known, size_g)]
    else:
        first = solve(known, size_g, size_g + 1)
        total_a, _ = sums(known)
        parity = [first, total_a ^ first]
    group = data + parity
    total_a, total_b = sums(dict(enumerate(group)))
    assert not total_a.any()
    assert size_e == 1 or not total_b.any()
    return group


def dataword(payload):
    crc = zlib.crc32(payload.tobytes()) & 0xFFFFFFFF
    return payload.tobytes() + crc.to_bytes(4, "little")


def beats(payload):
    word = dataword(payload)
    return [int.from_bytes(word[BEAT_BYTES * b:BEAT_BYTES * (b + 1)], "little") for b in range(len(word) // BEAT_BYTES)]
