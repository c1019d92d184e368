import numpy as np
import pytest

from mtmodel import code_tables

Z = 256


class ParityCheck:
    # built from the base matrix alone, independent of the model's encoder and syndrome
    def __init__(self):
        base = np.array(code_tables.BASE)
        rows, cols = np.nonzero(base >= 0)
        shifts = base[rows, cols]
        lanes = np.arange(Z)
        self.check = (rows[:, None] * Z + lanes[None, :]).ravel()
        self.bit = (cols[:, None] * Z + (lanes[None, :] + shifts[:, None]) % Z).ravel()
        self.checks = base.shape[0] * Z
        self.bits = base.shape[1] * Z

    def syndrome(self, words):
        words = np.atleast_2d(np.asarray(words, dtype=np.int64))
        out = np.zeros((words.shape[0], self.checks), dtype=np.int64)
        for i, word in enumerate(words):
            out[i] = np.bincount(self.check, weights=word[self.bit], minlength=self.checks).astype(np.int64)
        return out % 2


@pytest.fixture(scope="session")
def parity_check():
    return ParityCheck()


@pytest.fixture(scope="session")
def code():
    from mtmodel.code import default_code
    return default_code()
