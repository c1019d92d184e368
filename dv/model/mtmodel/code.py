import numpy as np

from . import code_tables
from .crc import check_dataword, crc_bytes

Z = 256
ROWS = 12
COLS = 144
INFO_COLS = 132
N = Z * COLS
M = Z * ROWS
K = Z * INFO_COLS
PAYLOAD_BYTES = 4220
DATAWORD_BYTES = 4224
BEAT_BYTES = 16

# code select of a job, decoder go, completion and packet
CODE_SEL_A = 0
CODE_SEL_B = 1

# the module constants above are code A's
SIZES = {
    "A": dict(rows=ROWS, info_cols=INFO_COLS, payload_bytes=PAYLOAD_BYTES, select=CODE_SEL_A),
    "B": dict(rows=15, info_cols=129, payload_bytes=4124, select=CODE_SEL_B),
}


def rot(block, shift):
    return np.roll(block, -int(shift))


def bits_from_bytes(data: bytes) -> np.ndarray:
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")


def bytes_from_bits(bits) -> bytes:
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


class Code:
    def __init__(self, name="A"):
        if name not in SIZES:
            raise ValueError(f"no code {name!r}")
        sizes = SIZES[name]
        suffix = "" if name == "A" else "_" + name
        self.name = name
        self.select = sizes["select"]
        self.rows = sizes["rows"]
        self.info_cols = sizes["info_cols"]
        self.parity_cols = COLS - self.info_cols
        self.n = N
        self.m = Z * self.rows
        self.k = Z * self.info_cols
        self.payload_bytes = sizes["payload_bytes"]
        self.dataword_bytes = self.payload_bytes + 4
        self.dataword_beats = self.dataword_bytes // BEAT_BYTES
        if self.k != 8 * self.dataword_bytes:
            raise ValueError(f"the dataword of code {name} does not fill its information blocks")

        self.H = np.array(getattr(code_tables, "BASE" + suffix), dtype=np.int64)
        if self.H.shape != (self.rows, COLS) or code_tables.Z != Z:
            raise ValueError("code tables do not match the code size")
        self.layer_order = tuple(int(r) for r in getattr(code_tables, "LAYER_ORDER" + suffix))
        self.column_order = tuple(tuple(int(c) for c in cols)
                                  for cols in getattr(code_tables, "COLUMN_ORDER" + suffix))
        for r in range(self.rows):
            if sorted(self.column_order[r]) != list(np.flatnonzero(self.H[r] >= 0)):
                raise ValueError(f"column order of row {r} does not match the base matrix")
        if sorted(self.layer_order) != list(range(self.rows)):
            raise ValueError("layer order is not a permutation")

        # parity structure
        self.s_p = int(self.H[0, self.info_cols])
        middle = [r for r in range(1, self.rows - 1) if self.H[r, self.info_cols] >= 0]
        if len(middle) != 1:
            raise ValueError(f"parity column {self.info_cols} needs exactly one middle row")
        self.middle_row = middle[0]

        # per row, the bit index of every lane in every column of the column order
        lanes = np.arange(Z)
        self.row_bits = []
        for r in range(self.rows):
            cols = np.array(self.column_order[r])
            shifts = self.H[r, cols]
            self.row_bits.append(cols[:, None] * Z + (lanes[None, :] + shifts[:, None]) % Z)

        # edge list: check 256 r + j to bit
        checks = []
        bits = []
        for r in range(self.rows):
            index = self.row_bits[r]
            checks.append(np.broadcast_to(r * Z + lanes, index.shape).ravel())
            bits.append(index.ravel())
        self.edge_check = np.concatenate(checks)
        self.edge_bit = np.concatenate(bits)

    def __repr__(self):
        return f"Code({self.name!r})"

    def syndrome(self, bits) -> np.ndarray:
        bits = np.asarray(bits, dtype=np.uint8) & 1
        out = np.zeros((self.rows, Z), dtype=np.uint8)
        for r in range(self.rows):
            out[r] = np.bitwise_xor.reduce(bits[self.row_bits[r]], axis=0)
        return out.ravel()

    def unsatisfied(self, bits) -> int:
        return int(self.syndrome(bits).sum())

    def encode_bits(self, info_bits) -> np.ndarray:
        info = np.asarray(info_bits, dtype=np.uint8) & 1
        if info.shape != (self.k,):
            raise ValueError(f"encode_bits takes {self.k:,} information bits")
        blocks = info.reshape(self.info_cols, Z)
        lanes = np.arange(Z)
        lam = np.zeros((self.rows, Z), dtype=np.uint8)
        for r in range(self.rows):
            for c in np.flatnonzero(self.H[r, :self.info_cols] >= 0):
                lam[r] ^= blocks[c, (lanes + self.H[r, c]) % Z]

        # dual diagonal: the row sums give p_0, then each row the next parity block
        parity = np.zeros((self.rows, Z), dtype=np.uint8)
        parity[0] = np.bitwise_xor.reduce(lam, axis=0)
        parity[1] = lam[0] ^ rot(parity[0], self.s_p)
        for j in range(1, self.rows - 1):
            parity[j + 1] = lam[j] ^ parity[j]
            if j == self.middle_row:
                parity[j + 1] ^= parity[0]
        return np.concatenate([info, parity.ravel()])

    def encode_payload(self, payload: bytes):
        payload = bytes(payload)
        if len(payload) != self.payload_bytes:
            raise ValueError(f"a payload of code {self.name} is {self.payload_bytes:,} bytes")
        dataword = payload + crc_bytes(payload)
        return self.encode_bits(bits_from_bytes(dataword)), dataword

    def dataword(self, hard) -> bytes:
        """The dataword of a hard decision: its information blocks in byte order."""
        return bytes_from_bits(np.asarray(hard)[:self.k])

    def check_dataword(self, dataword: bytes) -> bool:
        return check_dataword(dataword, self.payload_bytes)


_codes = {}


def get_code(which="A") -> Code:
    """The shared Code of a name ("A", "B"), a code select (0, 1) or a Code."""
    if isinstance(which, Code):
        return which
    if isinstance(which, (int, np.integer)):
        which = {CODE_SEL_A: "A", CODE_SEL_B: "B"}[int(which)]
    if which not in _codes:
        _codes[which] = Code(which)
    return _codes[which]


def default_code() -> Code:
    return get_code("A")


def code_b() -> Code:
    return get_code("B")
