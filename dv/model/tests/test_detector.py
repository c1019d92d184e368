import numpy as np
import pytest

from mtmodel.detector import detect, detect_debug
from mtmodel.params import ParamSet

N = 36864
WINDOW = 2304
SUB = 64


class SlowDetector:
    # straight per-state loops over the windowed schedule
    def __init__(self, samples, erased, apriori, p):
        self.r = [int(v) for v in samples]
        self.erased = [bool(v) for v in erased]
        self.la = [int(v) for v in apriori]
        self.p = p
        self.cache = {}

    def gamma(self, k, b):
        key = (k, b)
        if key in self.cache:
            return self.cache[key]
        p = self.p
        h = p.taps
        x = [1 - 2 * ((b >> i) & 1) for i in range(5)]
        e0 = self.r[k] - sum(h[i] * x[i] for i in range(5))
        e1 = 0
        if k >= 1 and not self.erased[k - 1]:
            e1 = self.r[k - 1] - sum(h[i] * x[i + 1] for i in range(4))
        e2 = 0
        if k >= 2 and not self.erased[k - 2]:
            e2 = self.r[k - 2] - sum(h[i] * x[i + 2] for i in range(3))
        p1, p2 = p.np[b % 8]
        w = e0 - (p1 * e1 + p2 * e2 + 8) // 16
        w = max(-63, min(63, w))
        d = 0 if self.erased[k] else (w * w) // (2 ** p.dshift)
        a = self.la[k] * 2 ** p.ashift if b % 2 == 1 else 0
        self.cache[key] = d + a
        return d + a

    def alphas(self, engine):
        start = 0 if engine == 0 else WINDOW * engine - SUB
        alpha = [0] * 16
        stored = {}
        for k in range(start, WINDOW * (engine + 1)):
            if k >= WINDOW * engine:
                stored[k] = alpha
            nxt = []
            for state in range(16):
                nxt.append(min(alpha[b // 2] + self.gamma(k, b) for b in (state, state + 16)))
            alpha = nxt
        return stored

    def lc(self, engine):
        alphas = self.alphas(engine)
        p = self.p
        out = {}
        for j in range(WINDOW // SUB):
            t = WINDOW * engine + SUB * j
            start = N if (engine == 15 and j == 35) else t + 2 * SUB
            beta = [0] * 16
            for k in range(start - 1, t - 1, -1):
                if k < t + SUB:
                    best = [None, None]
                    for b in range(32):
                        total = alphas[k][b // 2] + self.gamma(k, b) + beta[b % 16]
                        a = b % 2
                        if best[a] is None or total < best[a]:
                            best[a] = total
                    lam = best[1] - best[0]
                    le = lam - self.la[k] * 2 ** p.ashift
                    scaled = le * p.oscale
                    if p.oshift > 0:
                        value = (scaled + 2 ** (p.oshift - 1)) // 2 ** p.oshift
                    else:
                        value = scaled
                    out[k] = max(-31, min(31, value))
                beta = [min(beta[(a + 2 * s) % 16] + self.gamma(k, a + 2 * s) for a in (0, 1)) for s in range(16)]
        return out


def _noiseless(bits, taps):
    x = 1 - 2 * bits.astype(np.int64)
    return np.convolve(x, np.array(taps, dtype=np.int64))[:len(bits)]


def test_noiseless_signs(code):
    rng = np.random.default_rng(11)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    p = ParamSet.reset()
    samples = _noiseless(codeword, p.taps)
    assert samples.min() >= -32 and samples.max() <= 31
    lc = detect(samples, np.zeros(N, bool), np.zeros(N, np.int64), p)
    assert lc.shape == (N,)
    assert np.all(np.abs(lc) <= 31)
    assert np.all(lc != 0)
    assert np.array_equal((lc < 0).astype(np.uint8), codeword)


def _random_case(seed, p):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    clean = _noiseless(bits, p.taps)
    samples = np.clip(clean + np.round(rng.normal(0, 4, N)).astype(np.int64), -32, 31)
    erased = np.zeros(N, bool)
    erased[1000:1100] = True
    erased[WINDOW - 30:WINDOW + 40] = True
    erased[N - 70:N - 5] = True
    erased[rng.integers(0, N, 300)] = True
    apriori = rng.integers(-31, 32, N)
    return samples, erased, apriori


PARAMS = [
    ParamSet(taps=[9, 13, 3, -1, 1], np=[[3, -2], [-4, 1], [5, 0], [-16, 15], [1, 1], [0, -3], [7, 2], [-1, -1]],
             dshift=1, ashift=2, oshift=3, oscale=1, offset=1),
    ParamSet(taps=[10, 12, 2, 0, 0], np=[[2, 1]] * 8, dshift=0, ashift=0, oshift=0, oscale=1, offset=0),
    ParamSet(taps=[31, -32, 5, 0, 2], np=[[15, -16]] * 8, dshift=7, ashift=7, oshift=15, oscale=15, offset=7),
    ParamSet(taps=[9, 13, 3, -1, 1], np=[[3, -2], [-4, 1], [5, 0], [-16, 15], [1, 1], [0, -3], [7, 2], [-1, -1]],
             dshift=1, ashift=1, oshift=5, oscale=10, offset=1),
    ParamSet(taps=[10, 12, 2, 0, 0], np=[[2, 1]] * 8, dshift=2, ashift=3, oshift=0, oscale=15, offset=0),
    ParamSet(taps=[10, 12, 2, 0, 0], np=[[2, 1]] * 8, dshift=2, ashift=3, oshift=4, oscale=0, offset=0),
]


def test_output_scale_one_is_the_unscaled_output():
    p = PARAMS[0]
    samples, erased, apriori = _random_case(100, p)
    debug = detect_debug(samples, erased, apriori, p)
    le = debug["extrinsic"]
    expected = np.clip((le + (1 << (p.oshift - 1))) >> p.oshift, -31, 31)
    assert np.array_equal(debug["lc"], expected)


def test_output_scale_zero_gives_zero():
    p = PARAMS[5]
    samples, erased, apriori = _random_case(105, p)
    assert not np.any(detect(samples, erased, apriori, p))


@pytest.mark.parametrize("case", range(len(PARAMS)))
def test_against_slow_reference(case):
    p = PARAMS[case]
    samples, erased, apriori = _random_case(100 + case, p)
    debug = detect_debug(samples, erased, apriori, p)
    fast = detect(samples, erased, apriori, p)
    assert np.array_equal(fast, debug["lc"])
    slow = SlowDetector(samples, erased, apriori, p)
    alphas = slow.alphas(1)
    assert np.array_equal(debug["alpha"][WINDOW:2 * WINDOW], np.array([alphas[k] for k in range(WINDOW, 2 * WINDOW)]))
    engines = (0, 1, 15) if case == 0 else (1, 15)
    for engine in engines:
        expected = slow.lc(engine)
        keys = sorted(expected)
        assert len(keys) == WINDOW
        got = fast[keys]
        want = np.array([expected[k] for k in keys])
        assert np.array_equal(got, want), f"engine {engine}: first mismatch at bit {keys[int(np.argmax(got != want))]}"


def test_range_checks():
    p = ParamSet.reset()
    with pytest.raises(ValueError):
        detect(np.full(N, 40), np.zeros(N, bool), np.zeros(N, int), p)
    with pytest.raises(ValueError):
        detect(np.zeros(100, int), np.zeros(100, bool), np.zeros(100, int), p)
