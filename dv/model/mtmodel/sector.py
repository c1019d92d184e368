from dataclasses import dataclass, field
from typing import Optional

import numpy as np

from .code import N, get_code
from .decoder import decode
from .detector import detect

GOOD = 0
FAILED = 1
MISCORRECTED = 2
ABORTED = 3
FORMAT_ERROR = 4
RECOVERED = 5
RECOVERY_MISMATCH = 6

STATUS_NAMES = {
    GOOD: "GOOD",
    FAILED: "FAILED",
    MISCORRECTED: "MISCORRECTED",
    ABORTED: "ABORTED",
    FORMAT_ERROR: "FORMAT_ERROR",
    RECOVERED: "RECOVERED",
    RECOVERY_MISMATCH: "RECOVERY_MISMATCH",
}


@dataclass
class SectorResult:
    status: int
    passes: int
    iterations: int
    unsat: int
    dataword: Optional[bytes]
    crc_ok: Optional[bool]
    channel_llrs: list = field(default_factory=list)
    extrinsics: list = field(default_factory=list)
    invocations: list = field(default_factory=list)
    code: str = "A"

    @property
    def status_name(self):
        return STATUS_NAMES[self.status]


ALL_READERS = 0b11


def apply_erasure_windows(erased, windows, reader=0):
    """Flags of one reader with the windows that erase it; a window is (first, last) or (first, last, mask)."""
    erased = np.array(erased, dtype=bool)
    for window in windows:
        first, last = window[0], window[1]
        mask = window[2] if len(window) > 2 else ALL_READERS
        if not mask >> reader & 1:
            continue
        first = max(int(first), 0)
        last = min(int(last), N - 1)
        if first <= last:
            erased[first:last + 1] = True
    return erased


def run_sector(samples, erased, p, erasure_windows=(), code=None, keep_debug=True, samples1=None,
               erased1=None):
    code = get_code(code or "A")
    p = p.for_code(code)
    erased = apply_erasure_windows(erased, erasure_windows, 0)
    if samples1 is not None:
        if erased1 is None:
            erased1 = np.zeros(N, dtype=bool)
        erased1 = apply_erasure_windows(erased1, erasure_windows, 1)
    apriori = np.zeros(N, dtype=np.int64)
    used = 0
    channel_llrs = []
    extrinsics = []
    invocations = []

    for pass_number in range(1, p.pass_limit + 1):
        lc = detect(samples, erased, apriori, p, samples1, erased1)
        remaining = p.iter_limit - used
        budget = min(p.budget_limit, remaining)
        final = pass_number == p.pass_limit or p.budget_limit >= remaining
        result = decode(lc, budget, final, p.offset, code)
        used += result.iterations
        if keep_debug:
            channel_llrs.append(lc)
            invocations.append(result)
            if result.extrinsic is not None:
                extrinsics.append(result.extrinsic)

        if result.converged or final:
            dataword = code.dataword(result.hard)
            if result.converged:
                status = GOOD if result.crc_ok else MISCORRECTED
                unsat = 0
            else:
                status = FAILED
                unsat = result.unsat
            return SectorResult(
                status=status,
                passes=pass_number,
                iterations=used,
                unsat=unsat,
                dataword=dataword,
                crc_ok=result.crc_ok,
                channel_llrs=channel_llrs,
                extrinsics=extrinsics,
                invocations=invocations,
                code=code.name,
            )
        apriori = result.extrinsic

    raise AssertionError("the last pass is always final")
