import numpy as np

from . import code_tables
from .crc import crc_bytes

Z = 256
ROWS = 12
COLS = 144
INFO_COLS = 132
N = Z * COLS
M = Z * ROWS
K = Z * INFO_COLS
PAYLOAD_BYTES = 4220
DATAWORD_BYTES = 4224


def rot(block, shift):
    return np.roll(block, -int(shift))


def bits_from_bytes(data: bytes) -> np.ndarray:
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")


def bytes_from_bits(bits) -> bytes:
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


class Code:
    def __init__(self):
        self.H = np.array(code_tables.BASE, dtype=np.int64)
        if self.H.shape != (ROWS, COLS) or code_tables.Z != Z:
            raise ValueError("code tables do not match the code size")
        self.layer_order = tuple(int(r) for r in code_tables.LAYER_ORDER)
        self.column_order = tuple(tuple(int(c) for c in cols) for cols in code_tables.COLUMN_ORDER)
        for r in range(ROWS):
            if sorted(self.column_order[r]) != list(np.flatnonzero(self.H[r] >= 0)):
                raise ValueError(f"column order of row {r} does not match the base matrix")
        if sorted(self.layer_order) != list(range(ROWS)):
            raise ValueError("layer order is not a permutation")

        # parity structure
        self.s_p = int(self.H[0, INFO_COLS])
        middle = [r for r in range(1, ROWS - 1) if self.H[r, INFO_COLS] >= 0]
        if len(middle) != 1:
            raise ValueError("parity column 132 needs exactly one middle row")
        self.middle_row = middle[0]

        # per row, the bit index of every lane in every column of the column order
        lanes = np.arange(Z)
        self.row_bits = []
        for r in range(ROWS):
            cols = np.array(self.column_order[r])
            shifts = self.H[r, cols]
            self.row_bits.append(cols[:, None] * Z + (lanes[None, :] + shifts[:, None]) % Z)

        # edge list: check 256 r + j to bit
        checks = []
        bits = []
        for r in range(ROWS):
            index = self.row_bits[r]
            checks.append(np.broadcast_to(r * Z + lanes, index.shape).ravel())
            bits.append(index.ravel())
        self.edge_check = np.concatenate(checks)
        self.edge_bit = np.concatenate(bits)

    def syndrome(self, bits) -> np.ndarray:
        bits = np.asarray(bits, dtype=np.uint8) & 1
        out = np.zeros((ROWS, Z), dtype=np.uint8)
        for r in range(ROWS):
            out[r] = np.bitwise_xor.reduce(bits[self.row_bits[r]], axis=0)
        return out.ravel()

    def unsatisfied(self, bits) -> int:
        return int(self.syndrome(bits).sum())

    def encode_bits(self, info_bits) -> np.ndarray:
        info = np.asarray(info_bits, dtype=np.uint8) & 1
        if info.shape != (K,):
            raise ValueError("encode_bits takes 33,792 information bits")
        blocks = info.reshape(INFO_COLS, Z)
        lanes = np.arange(Z)
        lam = np.zeros((ROWS, Z), dtype=np.uint8)
        for r in range(ROWS):
            for c in np.flatnonzero(self.H[r, :INFO_COLS] >= 0):
                lam[r] ^= blocks[c, (lanes + self.H[r, c]) % Z]

        parity = np.zeros((ROWS, Z), dtype=np.uint8)
        parity[0] = np.bitwise_xor.reduce(lam, axis=0)
        parity[1] = lam[0] ^ rot(parity[0], self.s_p)
        for j in range(1, ROWS - 1):
            parity[j + 1] = lam[j] ^ parity[j]
            if j == self.middle_row:
                parity[j + 1] ^= parity[0]
        return np.concatenate([info, parity.ravel()])

    def encode_payload(self, payload: bytes):
        payload = bytes(payload)
        if len(payload) != PAYLOAD_BYTES:
            raise ValueError("a payload is 4,220 bytes")
        dataword = payload + crc_bytes(payload)
        return self.encode_bits(bits_from_bytes(dataword)), dataword


_default = None


def default_code() -> Code:
    global _default
    if _default is None:
        _default = Code()
    return _default
