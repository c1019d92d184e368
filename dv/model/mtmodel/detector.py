import numpy as np

N = 36864
ENGINES = 16
WINDOW = 2304
SUB = 64
SUBS = WINDOW // SUB
STATES = 16
BRANCHES = 32
LLR_MAX = 31
W_MAX = 63

_branch = np.arange(BRANCHES)
# bit i of a branch is a_{k-i}
_symbols = 1 - 2 * ((_branch[:, None] >> np.arange(5)[None, :]) & 1)
_bit = _branch & 1
_pred_set = _branch & 7

# trellis connections
_into_low = np.arange(STATES)
_into_high = _into_low + STATES
_from_state_low = _into_low >> 1
_from_state_high = (_into_low >> 1) + 8
_out_even = 2 * np.arange(STATES)
_out_odd = _out_even + 1


def _as_int(array, name, low, high, length=N):
    out = np.asarray(array).astype(np.int64)
    if out.shape != (length,):
        raise ValueError(f"{name} must have {length} entries")
    if out.min() < low or out.max() > high:
        raise ValueError(f"{name} outside [{low}, {high}]")
    return out


def reader_metric(samples, erased, taps, coefs, dshift):
    """D of one reader for every bit and branch."""
    r = _as_int(samples, "samples", -32, 31)
    e = np.asarray(erased, dtype=bool)
    if e.shape != r.shape:
        raise ValueError("one erasure flag per sample")
    h = np.asarray(taps, dtype=np.int64)
    coef = np.asarray(coefs, dtype=np.int64)

    ideal0 = _symbols @ h
    ideal1 = _symbols[:, 1:5] @ h[0:4]
    ideal2 = _symbols[:, 2:5] @ h[0:3]

    r1 = np.concatenate([[0], r[:-1]])
    r2 = np.concatenate([[0, 0], r[:-2]])
    valid1 = np.concatenate([[False], ~e[:-1]])
    valid2 = np.concatenate([[False, False], ~e[:-2]])

    e0 = r[:, None] - ideal0[None, :]
    e1 = np.where(valid1[:, None], r1[:, None] - ideal1[None, :], 0)
    e2 = np.where(valid2[:, None], r2[:, None] - ideal2[None, :], 0)
    p1 = coef[_pred_set, 0]
    p2 = coef[_pred_set, 1]
    w = e0 - ((p1[None, :] * e1 + p2[None, :] * e2 + 8) >> 4)
    wc = np.clip(w, -W_MAX, W_MAX)
    d = (wc * wc) >> dshift
    d[e] = 0
    return d


def branch_metrics(samples, erased, apriori, p, samples1=None, erased1=None):
    la = _as_int(apriori, "apriori", -32, 31)
    streams = [(samples, erased), (samples1, erased1)]
    if samples1 is not None and erased1 is None:
        streams[1] = (samples1, np.zeros(N, dtype=bool))

    d = np.zeros((N, BRANCHES), dtype=np.int64)
    for reader in p.readers_used:
        reader_samples, reader_erased = streams[reader]
        if reader_samples is None:
            raise ValueError(f"reader {reader} has no samples in reader mode {p.mode}")
        taps, coefs, dshift = p.reader(reader)
        d += reader_metric(reader_samples, reader_erased, taps, coefs, dshift)

    a = la * (1 << p.ashift)
    gamma = d + np.outer(a, _bit)
    return gamma, a


def _forward_step(alpha, g):
    return np.minimum(alpha[..., _from_state_low] + g[..., _into_low],
                      alpha[..., _from_state_high] + g[..., _into_high])


def _backward_step(beta, g):
    return np.minimum(beta[..., _out_even & 15] + g[..., _out_even],
                      beta[..., _out_odd & 15] + g[..., _out_odd])


def forward(gamma):
    by_engine = gamma.reshape(ENGINES, WINDOW, BRANCHES)
    alpha = np.zeros((ENGINES, STATES), dtype=np.int64)

    # warm-up over the 64 bits ahead of each window, engine 0 has none
    for t in range(WINDOW - SUB, WINDOW):
        alpha[1:] = _forward_step(alpha[1:], by_engine[:-1, t])

    stored = np.empty((ENGINES, WINDOW, STATES), dtype=np.int64)
    for t in range(WINDOW):
        stored[:, t] = alpha
        alpha = _forward_step(alpha, by_engine[:, t])
    return stored.reshape(N, STATES)


def backward(gamma):
    by_sub = gamma.reshape(ENGINES * SUBS, SUB, BRANCHES)
    count = ENGINES * SUBS
    beta = np.zeros((count, STATES), dtype=np.int64)

    # warm-up over the next sub-window, the sector's last sub-window has none
    for u in range(SUB - 1, -1, -1):
        beta[:-1] = _backward_step(beta[:-1], by_sub[1:, u])

    stored = np.empty((count, SUB, STATES), dtype=np.int64)
    for u in range(SUB - 1, -1, -1):
        stored[:, u] = beta
        beta = _backward_step(beta, by_sub[:, u])
    return stored.reshape(N, STATES)


def soft_output(alpha, gamma, beta_next, a, oshift, oscale):
    total = alpha[:, _branch >> 1] + gamma + beta_next[:, _branch & 15]
    m0 = total[:, 0::2].min(axis=1)
    m1 = total[:, 1::2].min(axis=1)
    lam = m1 - m0
    le = lam - a
    scaled = le * oscale
    if oshift > 0:
        lc = np.clip((scaled + (1 << (oshift - 1))) >> oshift, -LLR_MAX, LLR_MAX)
    else:
        lc = np.clip(scaled, -LLR_MAX, LLR_MAX)
    return lam, le, lc


def detect_debug(samples, erased, apriori, p, samples1=None, erased1=None):
    gamma, a = branch_metrics(samples, erased, apriori, p, samples1, erased1)
    alpha = forward(gamma)
    beta_next = backward(gamma)
    lam, le, lc = soft_output(alpha, gamma, beta_next, a, p.oshift, p.oscale)
    return {
        "gamma": gamma,
        "apriori_metric": a,
        "alpha": alpha,
        "beta_next": beta_next,
        "lambda": lam,
        "extrinsic": le,
        "lc": lc,
    }


def detect(samples, erased, apriori, p, samples1=None, erased1=None):
    return detect_debug(samples, erased, apriori, p, samples1, erased1)["lc"]
