import numpy as np

# Written apart from the model's log and antilog tables: products are formed by
# carry-less multiplication and reduction, and inverses by exponentiation.
POLY = 0x11D
ALPHA = 2
PAYLOAD_BYTES = 4220
PAYLOAD_LENGTHS = (4220, 4124)


def _bytes(data):
    return np.frombuffer(bytes(data), dtype=np.uint8).astype(np.uint16)


def gf_mul(x, y):
    x = np.asarray(x, dtype=np.uint16)
    y = np.asarray(y, dtype=np.uint16)
    x, y = np.broadcast_arrays(x, y)
    product = np.zeros(x.shape, dtype=np.uint16)
    for bit in range(8):
        product ^= np.where((y >> bit) & 1, x << bit, 0).astype(np.uint16)
    for bit in range(14, 7, -1):
        product ^= np.where((product >> bit) & 1, POLY << (bit - 8), 0).astype(np.uint16)
    return product.astype(np.uint8)


def gf_pow(x, n):
    result = np.uint8(1)
    base = np.uint8(x)
    while n:
        if n & 1:
            result = gf_mul(result, base)
        base = gf_mul(base, base)
        n >>= 1
    return int(result)


def gf_inv(x):
    if x == 0:
        raise ZeroDivisionError("zero has no inverse")
    return gf_pow(x, 254)


def payload_of(codeword, length=PAYLOAD_BYTES):
    return bytes(codeword[:length])


def outer_sums(payloads):
    """(sum of d_i, sum of alpha^i d_i) over the payloads at indices 0, 1, ..."""
    payloads = list(payloads)
    length = len(payloads[0]) if payloads else PAYLOAD_BYTES
    first = np.zeros(length, dtype=np.uint8)
    second = np.zeros(length, dtype=np.uint8)
    # Horner's rule from the highest index down
    for payload in reversed(list(payloads)):
        data = _bytes(payload).astype(np.uint8)
        first ^= data
        second = gf_mul(second, ALPHA) ^ data
    return first, second


def outer_check(payloads, G, E):
    if len(payloads) != G + E or len({len(p) for p in payloads}) != 1 or len(payloads[0]) not in PAYLOAD_LENGTHS:
        return False
    first, second = outer_sums(payloads)
    if first.any():
        return False
    return E == 1 or not second.any()


def outer_solve(payloads, G, E):
    """The group with its one or two missing (None) payloads filled in."""
    payloads = list(payloads)
    if len(payloads) != G + E:
        raise ValueError(f"{len(payloads)} payloads for a group of {G + E}")
    missing = [index for index, payload in enumerate(payloads) if payload is None]
    if not missing or len(missing) > E:
        raise ValueError(f"{len(missing)} missing payloads with E = {E}")
    length = next(len(payload) for payload in payloads if payload is not None)
    known = [bytes(length) if payload is None else payload for payload in payloads]
    first, second = outer_sums(known)
    if len(missing) == 1:
        payloads[missing[0]] = first.tobytes()
        return payloads

    # x_a + x_b = S0 and alpha^a x_a + alpha^b x_b = S1, by Cramer's rule
    a, b = missing
    weight_a, weight_b = gf_pow(ALPHA, a), gf_pow(ALPHA, b)
    scale = gf_inv(weight_a ^ weight_b)
    payloads[a] = gf_mul(second ^ gf_mul(first, weight_b), scale).tobytes()
    payloads[b] = gf_mul(second ^ gf_mul(first, weight_a), scale).tobytes()
    return payloads


def outer_parity(data, E):
    G = len(data)
    return outer_solve(list(data) + [None] * E, G, E)[G:]
