from dataclasses import dataclass
from typing import Optional

import numpy as np

from .code import N, Z, get_code

POST_MAX = 127
MAG_MAX = 31
LLR_MAX = 31


@dataclass
class DecodeResult:
    converged: bool
    iterations: int
    unsat: Optional[int]
    posterior: np.ndarray
    hard: np.ndarray
    extrinsic: Optional[np.ndarray]
    crc_ok: Optional[bool]
    stopped: bool = False
    swept: bool = False


class CheckState:
    def __init__(self, degree):
        self.visited = False
        self.min1 = np.full(Z, MAG_MAX, dtype=np.int64)
        self.min2 = np.full(Z, MAG_MAX, dtype=np.int64)
        self.index = np.zeros(Z, dtype=np.int64)
        self.parity = np.zeros(Z, dtype=bool)
        self.signs = np.zeros((degree, Z), dtype=bool)

    def messages(self, offset):
        degree = self.signs.shape[0]
        if not self.visited:
            return np.zeros((degree, Z), dtype=np.int64)
        position = np.arange(degree)[:, None]
        mag = np.where(position == self.index[None, :], self.min2[None, :], self.min1[None, :])
        mag = np.maximum(mag - offset, 0)
        negative = self.parity[None, :] ^ self.signs
        return np.where(negative, -mag, mag)

    def update(self, q):
        m = np.minimum(np.abs(q), MAG_MAX)
        self.signs = q < 0
        self.min1 = m.min(axis=0)
        self.min2 = np.partition(m, 1, axis=0)[1]
        self.index = np.argmin(m, axis=0)
        self.parity = np.bitwise_xor.reduce(self.signs, axis=0)
        self.visited = True


def decode(lc, budget, final, offset, code=None):
    code = get_code(code or "A")
    lc = np.asarray(lc).astype(np.int64)
    if lc.shape != (N,):
        raise ValueError("decode takes 36,864 channel LLRs")
    if lc.min() < -LLR_MAX - 1 or lc.max() > LLR_MAX:
        raise ValueError("channel LLRs are 6-bit")
    if budget < 1:
        raise ValueError("budget must be at least one iteration")
    if not 0 <= offset <= 7:
        raise ValueError("OFFSET is 0 to 7")

    posterior = lc.copy()
    states = [CheckState(len(code.column_order[r])) for r in range(len(code.column_order))]
    converged = False
    stopped = False
    counted = budget

    for iteration in range(1, budget + 1):
        satisfied = True
        changed = False
        for row in code.layer_order:
            index = code.row_bits[row]
            state = states[row]
            read = posterior[index]
            if np.bitwise_xor.reduce(read < 0, axis=0).any():
                satisfied = False

            q = np.clip(read - state.messages(offset), -POST_MAX, POST_MAX)
            state.update(q)
            written = np.clip(q + state.messages(offset), -POST_MAX, POST_MAX)
            if not changed and np.any((written < 0) != (read < 0)):
                changed = True
            posterior[index] = written

        if satisfied and not changed:
            converged = True
            stopped = True
            counted = iteration - 1
            break

    hard = (posterior < 0).astype(np.uint8)
    unsat = 0 if converged else None
    swept = False
    if not converged and final:
        swept = True
        unsat = code.unsatisfied(hard)
        converged = unsat == 0

    if converged or final:
        extrinsic = None
        crc_ok = code.check_dataword(code.dataword(hard))
    else:
        extrinsic = np.clip(posterior - lc, -LLR_MAX, LLR_MAX)
        crc_ok = None

    return DecodeResult(
        converged=converged,
        iterations=counted,
        unsat=unsat,
        posterior=posterior,
        hard=hard,
        extrinsic=extrinsic,
        crc_ok=crc_ok,
        stopped=stopped,
        swept=swept,
    )
