import numpy as np

from .code import PAYLOAD_BYTES, code_b

# payload lengths of code A and code B
PAYLOAD_LENGTHS = (PAYLOAD_BYTES, code_b().payload_bytes)

FIELD_POLY = 0x11D
ALPHA = 0x02
MAX_MEMBERS = 64


def _tables():
    antilog = np.zeros(512, dtype=np.uint8)
    log = np.zeros(256, dtype=np.int64)
    value = 1
    for power in range(255):
        antilog[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= FIELD_POLY
    # doubled antilog table, so a sum of two logs needs no reduction
    antilog[255:510] = antilog[:255]
    return antilog, log


EXP, LOG = _tables()


def power(exponent):
    """alpha^exponent."""
    return int(EXP[exponent % 255])


def inverse(value):
    if value == 0:
        raise ZeroDivisionError("zero has no inverse in GF(2^8)")
    return int(EXP[255 - LOG[value]])


def scale(constant, data):
    """constant times every byte of data."""
    data = np.frombuffer(bytes(data), dtype=np.uint8) if not isinstance(data, np.ndarray) else data
    if constant == 0:
        return np.zeros_like(data)
    product = EXP[LOG[data] + LOG[constant]]
    return np.where(data == 0, 0, product).astype(np.uint8)


def as_array(payload, length=None):
    data = np.frombuffer(bytes(payload), dtype=np.uint8)
    if data.size not in PAYLOAD_LENGTHS or (length is not None and data.size != length):
        expected = length if length is not None else " or ".join(str(n) for n in PAYLOAD_LENGTHS)
        raise ValueError(f"a payload is {expected} bytes, got {data.size}")
    return data


class Sums:
    """The two sums A and B of a group over the members added so far."""

    def __init__(self, length=PAYLOAD_BYTES):
        self.length = length
        self.a = np.zeros(length, dtype=np.uint8)
        self.b = np.zeros(length, dtype=np.uint8)

    def add(self, index, payload):
        data = as_array(payload, self.length)
        self.a ^= data
        self.b ^= scale(power(index), data)

    def copy(self):
        other = Sums(self.length)
        other.a = self.a.copy()
        other.b = self.b.copy()
        return other


def solve(sums, a, b=None):
    """The missing payloads (d_a, d_b) from the sums of the known members; d_b is None without b."""
    if b is None:
        return sums.a.tobytes(), None
    if a == b:
        raise ValueError("the two missing indices must differ")
    denominator = power(a) ^ power(b)
    d_a = scale(inverse(denominator), sums.b ^ scale(power(b), sums.a))
    d_b = sums.a ^ d_a
    return d_a.tobytes(), d_b.tobytes()


def check(sums, a):
    """With E = 2 and one missing index a, the second sum must be alpha^a times the first."""
    return bool(np.array_equal(sums.b, scale(power(a), sums.a)))


def parity(data_payloads, redundancy):
    """The parity payloads of a group of data payloads, index G first."""
    count = len(data_payloads)
    if count < 1 or redundancy not in (1, 2) or count + redundancy > MAX_MEMBERS:
        raise ValueError(f"no group with G = {count} and E = {redundancy}")
    sums = Sums(as_array(data_payloads[0]).size)
    for index, payload in enumerate(data_payloads):
        sums.add(index, payload)
    if redundancy == 1:
        return [sums.a.tobytes()]
    first, second = solve(sums, count, count + 1)
    return [first, second]
