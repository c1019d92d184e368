from dataclasses import dataclass
from typing import Optional

import numpy as np

from .code import N, Z, get_code

STATES = 16
BRANCHES = 32
ENGINES = 16
SUB = 64
LLR_LIMIT = 60.0

_branch = np.arange(BRANCHES)
_symbols = 1.0 - 2.0 * ((_branch[:, None] >> np.arange(5)[None, :]) & 1)
_bit = (_branch & 1).astype(float)
_pred_set = _branch & 7
_previous = _branch >> 1
_following = _branch & 15


@dataclass
class FloatDetectorParams:
    taps: np.ndarray
    coefficients: np.ndarray
    variances: np.ndarray

    @classmethod
    def from_fit(cls, fit, per_set_variance=True):
        variances = np.asarray(fit.variances, dtype=float)
        if not per_set_variance:
            variances = np.full(len(variances), variances.mean())
        return cls(np.asarray(fit.taps, dtype=float), np.asarray(fit.coefficients, dtype=float), variances)


def float_branch_metrics(samples, erased, apriori, fp: FloatDetectorParams, samples1=None, erased1=None,
                         fp1: Optional[FloatDetectorParams] = None):
    """Metrics of reader 0, or of both readers summed when reader 1 and its parameters are given."""
    d = float_channel_metrics(samples, erased, fp, samples1, erased1, fp1)
    return _with_apriori(d, apriori)


def float_channel_metrics(samples, erased, fp: FloatDetectorParams, samples1=None, erased1=None,
                          fp1: Optional[FloatDetectorParams] = None):
    """The branch metrics without the a-priori term, which every pass of a sector shares."""
    d = _reader_metrics(samples, erased, fp)
    if fp1 is not None:
        if samples1 is None:
            raise ValueError("the joint detector needs reader 1's samples")
        if erased1 is None:
            erased1 = np.zeros(np.shape(samples1), dtype=bool)
        d = d + _reader_metrics(samples1, erased1, fp1)
    return d


def _with_apriori(d, apriori):
    la = np.atleast_2d(np.asarray(apriori, dtype=float))
    return d + la[..., None] * _bit


def _reader_metrics(samples, erased, fp):
    # leading axis is the sector within a batch
    r = np.atleast_2d(np.asarray(samples, dtype=float))
    e = np.atleast_2d(np.asarray(erased, dtype=bool))
    h = fp.taps
    ideal0 = _symbols @ h
    ideal1 = _symbols[:, 1:5] @ h[0:4]
    ideal2 = _symbols[:, 2:5] @ h[0:3]

    pad = np.zeros((r.shape[0], 2))
    r1 = np.concatenate([pad[:, :1], r[:, :-1]], axis=1)
    r2 = np.concatenate([pad, r[:, :-2]], axis=1)
    valid1 = np.concatenate([np.zeros((r.shape[0], 1), bool), ~e[:, :-1]], axis=1)
    valid2 = np.concatenate([np.zeros((r.shape[0], 2), bool), ~e[:, :-2]], axis=1)

    e0 = r[..., None] - ideal0
    e1 = np.where(valid1[..., None], r1[..., None] - ideal1, 0.0)
    e2 = np.where(valid2[..., None], r2[..., None] - ideal2, 0.0)
    coef = fp.coefficients[_pred_set]
    var = fp.variances[_pred_set]
    w = e0 - coef[:, 0] * e1 - coef[:, 1] * e2
    d = w * w / (2.0 * var) + 0.5 * np.log(var)
    return np.where(e[..., None], 0.0, d)


def float_detect(samples, erased, apriori, fp: FloatDetectorParams, log_map=True, batch=16, samples1=None,
                 erased1=None, fp1: Optional[FloatDetectorParams] = None, windows=False):
    samples = np.atleast_2d(samples)
    erased = np.atleast_2d(erased)
    apriori = np.atleast_2d(apriori)
    if fp1 is not None:
        samples1 = np.atleast_2d(samples1)
        erased1 = np.zeros(samples1.shape, dtype=bool) if erased1 is None else np.atleast_2d(erased1)
    out = np.empty(samples.shape, dtype=float)
    for first in range(0, samples.shape[0], batch):
        part = slice(first, first + batch)
        reader1 = (samples1[part], erased1[part], fp1) if fp1 is not None else (None, None, None)
        out[part] = _float_detect_batch(samples[part], erased[part], apriori[part], fp, log_map, *reader1,
                                        windows=windows)
    return out


def _forward_step(state, score, merge):
    paths = (state[..., _previous] + score).reshape(state.shape[:-1] + (2, STATES))
    return merge(paths[..., 0, :], paths[..., 1, :])


def _backward_step(state, score, merge):
    paths = (state[..., _following] + score).reshape(state.shape[:-1] + (STATES, 2))
    return merge(paths[..., 0], paths[..., 1])


def _whole_sector(score, merge):
    length, batch, _ = score.shape
    alpha = np.empty((length, batch, STATES))
    state = np.zeros((batch, STATES))
    for k in range(length):
        alpha[k] = state
        state = _forward_step(state, score[k], merge)
        if k % 16 == 15:
            state -= state.max(axis=-1, keepdims=True)

    beta_next = np.empty((length, batch, STATES))
    state = np.zeros((batch, STATES))
    for k in range(length - 1, -1, -1):
        beta_next[k] = state
        state = _backward_step(state, score[k], merge)
        if k % 16 == 0:
            state -= state.max(axis=-1, keepdims=True)
    return alpha, beta_next


def _windowed(score, merge):
    # the window schedule of the algorithm specification, as in the fixed-point detector
    length, batch, _ = score.shape
    by_engine = score.reshape(ENGINES, length // ENGINES, batch, BRANCHES)
    window = by_engine.shape[1]
    state = np.zeros((ENGINES, batch, STATES))
    for t in range(window - SUB, window):
        state[1:] = _forward_step(state[1:], by_engine[:-1, t], merge)
    alpha = np.empty((ENGINES, window, batch, STATES))
    for t in range(window):
        alpha[:, t] = state
        state = _forward_step(state, by_engine[:, t], merge)
        if t % 16 == 15:
            state -= state.max(axis=-1, keepdims=True)

    by_sub = score.reshape(length // SUB, SUB, batch, BRANCHES)
    state = np.zeros((length // SUB, batch, STATES))
    for u in range(SUB - 1, -1, -1):
        state[:-1] = _backward_step(state[:-1], by_sub[1:, u], merge)
    beta_next = np.empty((length // SUB, SUB, batch, STATES))
    for u in range(SUB - 1, -1, -1):
        beta_next[:, u] = state
        state = _backward_step(state, by_sub[:, u], merge)
        if u % 16 == 0:
            state -= state.max(axis=-1, keepdims=True)
    return alpha.reshape(length, batch, STATES), beta_next.reshape(length, batch, STATES)


def _float_detect_batch(samples, erased, apriori, fp, log_map, samples1=None, erased1=None, fp1=None,
                        windows=False):
    metrics = float_branch_metrics(samples, erased, apriori, fp, samples1, erased1, fp1)
    return _detect_from_metrics(metrics, apriori, log_map, windows)


def float_detect_cached(channel, apriori, log_map=True, windows=False):
    """float_detect on the channel metrics of float_channel_metrics, with the same result."""
    return _detect_from_metrics(_with_apriori(channel, apriori), np.atleast_2d(apriori), log_map, windows)


def _detect_from_metrics(metrics, apriori, log_map, windows):
    # log-probability domain, time-major
    score = -np.ascontiguousarray(metrics.transpose(1, 0, 2))
    merge = np.logaddexp if log_map else np.maximum
    alpha, beta_next = (_windowed if windows else _whole_sector)(score, merge)

    total = alpha[:, :, _previous] + score + beta_next[:, :, _following]
    del alpha, beta_next
    if log_map:
        top = total.max(axis=2, keepdims=True)
        weights = np.exp(total - top)
        s0 = np.log(weights[:, :, 0::2].sum(axis=2))
        s1 = np.log(weights[:, :, 1::2].sum(axis=2))
    else:
        s0 = total[:, :, 0::2].max(axis=2)
        s1 = total[:, :, 1::2].max(axis=2)
    llr = (s0 - s1).T - np.asarray(apriori, dtype=float)
    return np.clip(llr, -LLR_LIMIT, LLR_LIMIT)


@dataclass
class FloatDecodeResult:
    converged: bool
    iterations: int
    posterior: np.ndarray
    hard: np.ndarray
    extrinsic: Optional[np.ndarray]
    messages: Optional[list] = None


def float_decode(lc, budget, code=None, offset=None, messages=None, close=None, gap=0.0, second=None):
    """Layered sum-product, or layered offset min-sum with a real offset when one is given.

    With close, a message built from min1 takes close instead of offset where min2 - min1 is at most gap, and
    second, when given, is the offset of the message built from min2. Check messages given from an earlier
    invocation are kept and added to the posteriors at the start.
    """
    code = get_code(code or "A")
    lc = np.asarray(lc, dtype=float)
    posterior = lc.copy()
    if messages is None:
        messages = [np.zeros((len(code.column_order[r]), Z)) for r in range(len(code.column_order))]
    else:
        messages = [m.copy() for m in messages]
        for row in range(len(messages)):
            np.add.at(posterior, code.row_bits[row], messages[row])
        posterior = np.clip(posterior, -LLR_LIMIT * 4, LLR_LIMIT * 4)
    hard = (posterior < 0).astype(np.uint8)
    if code.unsatisfied(hard) == 0:
        return FloatDecodeResult(True, 0, posterior, hard, None)

    for iteration in range(1, budget + 1):
        for row in code.layer_order:
            index = code.row_bits[row]
            q = posterior[index] - messages[row]
            mag = _sum_product_magnitudes(q) if offset is None else _min_sum_magnitudes(q, offset, close, gap, second)
            negative = q < 0
            sign = np.bitwise_xor.reduce(negative, axis=0, keepdims=True) ^ negative
            r_new = np.where(sign, -mag, mag)
            messages[row] = r_new
            posterior[index] = np.clip(q + r_new, -LLR_LIMIT * 4, LLR_LIMIT * 4)
        hard = (posterior < 0).astype(np.uint8)
        if code.unsatisfied(hard) == 0:
            return FloatDecodeResult(True, iteration, posterior, hard, None)

    extrinsic = np.clip(posterior - lc, -LLR_LIMIT, LLR_LIMIT)
    return FloatDecodeResult(False, budget, posterior, hard, extrinsic, messages)


def _sum_product_magnitudes(q):
    t = np.clip(np.tanh(np.abs(q) / 2.0), 1e-15, 1.0 - 1e-15)
    log_t = np.log(t)
    others = np.exp(log_t.sum(axis=0, keepdims=True) - log_t)
    return 2.0 * np.arctanh(np.clip(others, 0.0, 1.0 - 1e-15))


def _min_sum_magnitudes(q, offset, close=None, gap=0.0, second=None):
    m = np.abs(q)
    first = np.argmin(m, axis=0)
    lowest = np.partition(m, 1, axis=0)
    near = offset if close is None else np.where(lowest[1] - lowest[0] <= gap, close, offset)
    far = offset if second is None else second
    at_first = np.arange(m.shape[0])[:, None] == first[None, :]
    return np.where(at_first, np.maximum(lowest[1] - far, 0.0), np.maximum(lowest[0] - near, 0.0))


@dataclass
class FloatSectorResult:
    good: bool
    converged: bool
    passes: int
    iterations: int
    dataword: bytes


def float_sectors(samples, erased, fp: FloatDetectorParams, pass_cap=6, iter_cap=40, budget=10,
                  log_map=True, code=None, samples1=None, erased1=None, fp1: Optional[FloatDetectorParams] = None,
                  llr_scale=1.0, windows=False, decoder=None, group=16):
    """Turbo loop of every sector. decoder(x, budget, final) stands in for float_decode when given."""
    code = get_code(code or "A")
    decoder = decoder or (lambda x, this_budget, final: float_decode(x, this_budget, code))
    samples = np.atleast_2d(samples)
    erased = np.atleast_2d(erased)
    if fp1 is not None:
        samples1 = np.atleast_2d(samples1)
        erased1 = np.zeros(samples1.shape, dtype=bool) if erased1 is None else np.atleast_2d(erased1)
    results = []

    # sectors are independent, so a group at a time keeps the cached metrics small
    for first in range(0, samples.shape[0], group):
        part = slice(first, first + group)
        reader1 = (samples1[part], erased1[part], fp1) if fp1 is not None else (None, None, None)
        channel = float_channel_metrics(samples[part], erased[part], fp, *reader1)
        results += float_turbo(channel, decoder, pass_cap, iter_cap, budget, log_map, windows, llr_scale,
                               code=code)
    return results


def float_turbo(channel, decoder, pass_cap=6, iter_cap=40, budget=10, log_map=True, windows=False, llr_scale=1.0,
                first=None, keep=False, code=None):
    """The turbo loop of float_sectors on cached channel metrics, optionally with pass 1's LLRs given.

    With keep, decoder takes the check messages of the sector's last invocation as a fourth argument.
    """
    code = get_code(code or "A")
    count = channel.shape[0]
    kept = [None] * count
    apriori = np.zeros((count, N))
    used = np.zeros(count, dtype=int)
    results = [None] * count
    active = list(range(count))

    for pass_number in range(1, pass_cap + 1):
        if not active:
            break
        if pass_number == 1 and first is not None:
            lc_all = first
        else:
            lc_all = float_detect_cached(channel[active], apriori[active], log_map, windows)
        if llr_scale != 1.0:
            lc_all = llr_scale * lc_all
        still = []
        for row, sector in enumerate(active):
            remaining = iter_cap - used[sector]
            this_budget = min(budget, remaining)
            final = pass_number == pass_cap or budget >= remaining
            if keep:
                result = decoder(lc_all[row], this_budget, final, kept[sector])
                kept[sector] = result.messages
            else:
                result = decoder(lc_all[row], this_budget, final)
            used[sector] += result.iterations
            if result.converged or final:
                dataword = code.dataword(result.hard)
                good = result.converged and code.check_dataword(dataword)
                results[sector] = FloatSectorResult(good, result.converged, pass_number, int(used[sector]),
                                                    dataword)
            else:
                apriori[sector] = result.extrinsic
                still.append(sector)
        active = still
    return results
