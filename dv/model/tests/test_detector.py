import numpy as np
import pytest

from mtmodel import detector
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


class SlowJointDetector(SlowDetector):
    # branch metric summed over the readers of the mode, each from its own stream and fields
    def __init__(self, streams, apriori, p):
        super().__init__(streams[0][0], streams[0][1], apriori, p)
        self.readers = []
        for reader in p.readers_used:
            samples, erased = streams[reader]
            taps, coefs, dshift = p.reader(reader)
            self.readers.append(([int(v) for v in samples], [bool(v) for v in erased], taps, coefs, dshift))

    def gamma(self, k, b):
        key = (k, b)
        if key in self.cache:
            return self.cache[key]
        x = [1 - 2 * ((b >> i) & 1) for i in range(5)]
        total = self.la[k] * 2 ** self.p.ashift if b % 2 == 1 else 0
        for r, erased, h, coefs, dshift in self.readers:
            if erased[k]:
                continue
            e0 = r[k] - sum(h[i] * x[i] for i in range(5))
            e1 = 0
            if k >= 1 and not erased[k - 1]:
                e1 = r[k - 1] - sum(h[i] * x[i + 1] for i in range(4))
            e2 = 0
            if k >= 2 and not erased[k - 2]:
                e2 = r[k - 2] - sum(h[i] * x[i + 2] for i in range(3))
            p1, p2 = coefs[b % 8]
            w = max(-63, min(63, e0 - (p1 * e1 + p2 * e2 + 8) // 16))
            total += (w * w) // (2 ** dshift)
        self.cache[key] = total
        return total


def _second_reader(seed, taps, bits_seed):
    # reader 1 sees the bits of reader 0's case through its own target and noise
    rng = np.random.default_rng(bits_seed)
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    noise = np.random.default_rng(seed)
    samples = np.clip(_noiseless(bits, taps) + np.round(noise.normal(0, 5, N)).astype(np.int64), -32, 31)
    erased = np.zeros(N, bool)
    erased[1050:1200] = True
    erased[3 * WINDOW - 20:3 * WINDOW + 20] = True
    erased[noise.integers(0, N, 300)] = True
    return samples, erased


def _joint_params(mode, base=0):
    p = PARAMS[base]
    return ParamSet(taps=p.taps, np=p.np, dshift=p.dshift, ashift=p.ashift, oshift=p.oshift, oscale=p.oscale,
                    offset=p.offset, mode=mode, taps1=[8, 14, 4, -2, 0],
                    np1=[[-3, 1], [4, -1], [0, 5], [15, -16], [-1, -1], [3, 0], [-7, -2], [1, 1]], dshift1=2)


JOINT_CASES = [(2, 0), (2, 2), (1, 0)]


@pytest.mark.parametrize("case", range(len(JOINT_CASES)))
def test_two_readers_against_slow_reference(case):
    mode, base = JOINT_CASES[case]
    p = _joint_params(mode, base)
    samples, erased, apriori = _random_case(200 + case, p)
    samples1, erased1 = _second_reader(300 + case, p.taps1, 200 + case)
    debug = detect_debug(samples, erased, apriori, p, samples1, erased1)
    slow = SlowJointDetector([(samples, erased), (samples1, erased1)], apriori, p)
    alphas = slow.alphas(3)
    assert np.array_equal(debug["alpha"][3 * WINDOW:4 * WINDOW],
                          np.array([alphas[k] for k in range(3 * WINDOW, 4 * WINDOW)]))
    for engine in (0, 15) if case == 0 else (15,):
        expected = slow.lc(engine)
        keys = sorted(expected)
        got = debug["lc"][keys]
        want = np.array([expected[k] for k in keys])
        assert np.array_equal(got, want), f"engine {engine}: first mismatch at bit {keys[int(np.argmax(got != want))]}"


def test_joint_metric_is_the_sum():
    p = _joint_params(2)
    samples, erased, apriori = _random_case(210, p)
    samples1, erased1 = _second_reader(310, p.taps1, 210)
    zero = np.zeros(N, np.int64)
    joint, a = detector.branch_metrics(samples, erased, apriori, p, samples1, erased1)
    only0, _ = detector.branch_metrics(samples, erased, zero, _joint_params(0))
    only1, _ = detector.branch_metrics(samples, erased, zero, _joint_params(1), samples1, erased1)
    assert np.array_equal(joint, only0 + only1 + np.outer(a, np.arange(32) & 1))

    # a bit erased in both readers keeps only its a-priori term
    both = erased & erased1
    assert both.sum() > 50
    assert np.array_equal(joint[both], np.outer(a[both], np.arange(32) & 1))


def test_reader0_mode_ignores_reader1():
    rng = np.random.default_rng(220)
    for case, p in enumerate(PARAMS):
        samples, erased, apriori = _random_case(100 + case, p)
        noise = rng.integers(-32, 32, N)
        flags = rng.integers(0, 2, N).astype(bool)
        alone = detect(samples, erased, apriori, p)
        for mode in (0, 3):
            q = ParamSet(**{**p.__dict__, "mode": mode, "taps1": [31, -32, 5, 0, 2], "dshift1": 0})
            assert np.array_equal(detect(samples, erased, apriori, q, noise, flags), alone)
        assert np.array_equal(detect(samples, erased, apriori, q), alone)


def test_reader1_mode_swaps_the_readers():
    p = _joint_params(1)
    samples, erased, apriori = _random_case(230, p)
    samples1, erased1 = _second_reader(330, p.taps1, 230)
    swapped = ParamSet(**{**p.__dict__, "mode": 0, "taps": p.taps1, "np": p.np1, "dshift": p.dshift1,
                          "taps1": p.taps, "np1": p.np, "dshift1": p.dshift})
    assert np.array_equal(detect(samples, erased, apriori, p, samples1, erased1),
                          detect(samples1, erased1, apriori, swapped, samples, erased))


def test_joint_with_reader1_erased_is_reader0():
    p = _joint_params(2)
    samples, erased, apriori = _random_case(240, p)
    samples1, _ = _second_reader(340, p.taps1, 240)
    joint = detect(samples, erased, apriori, p, samples1, np.ones(N, bool))
    assert np.array_equal(joint, detect(samples, erased, apriori, _joint_params(0)))


def test_joint_needs_reader1():
    p = _joint_params(2)
    samples, erased, apriori = _random_case(250, p)
    with pytest.raises(ValueError):
        detect(samples, erased, apriori, p)
    with pytest.raises(ValueError):
        detect(samples, erased, apriori, _joint_params(1))
    with pytest.raises(ValueError):
        detect(samples, erased, apriori, p, np.full(N, 32), erased)


# bounds of the metric range in the algorithm specification
GAMMA_SPREAD = 2 * 63 * 63 + 32 * 2 ** 7
METRIC_SPREAD = 4 * GAMMA_SPREAD
OUTPUT_SPREAD = 2 * METRIC_SPREAD + GAMMA_SPREAD


def test_metric_range_with_extreme_inputs():
    assert (GAMMA_SPREAD, METRIC_SPREAD, OUTPUT_SPREAD) == (12_034, 48_136, 108_306)
    assert OUTPUT_SPREAD < 2 ** 17
    rng = np.random.default_rng(260)
    for trial in range(3):
        p = ParamSet(taps=[int(v) for v in rng.choice([-32, 31, 16], 5)], dshift=0, ashift=7, oshift=0, mode=2,
                     taps1=[int(v) for v in rng.choice([-32, 31, 16], 5)],
                     np1=[[int(a), int(b)] for a, b in rng.integers(-16, 16, (8, 2))], dshift1=0)
        samples = rng.choice([-32, 31], N)
        samples1 = rng.choice([-32, 31], N) if trial else rng.integers(-32, 32, N)
        apriori = rng.choice([-32, 0, 31], N)
        debug = detect_debug(samples, rng.random(N) < 0.01, apriori, p, samples1, np.zeros(N, bool))
        alpha, beta, gamma = debug["alpha"], debug["beta_next"], debug["gamma"]
        total = alpha[:, np.arange(32) >> 1] + gamma + beta[:, np.arange(32) & 15]
        assert np.ptp(gamma, axis=1).max() <= GAMMA_SPREAD
        assert np.ptp(alpha, axis=1).max() <= METRIC_SPREAD
        assert np.ptp(beta, axis=1).max() <= METRIC_SPREAD
        assert np.ptp(total, axis=1).max() <= OUTPUT_SPREAD

    # the branch spread is reached: D = 0 with a_k = a_k-1 = 1, both readers clipped with a_k = a_k-1 = 0
    p = ParamSet(taps=[31, 1, 0, 0, 0], dshift=0, ashift=7, mode=2, taps1=[31, 1, 0, 0, 0], dshift1=0)
    low = np.full(N, -32)
    gamma, _ = detector.branch_metrics(low, np.zeros(N, bool), low, p, low, np.zeros(N, bool))
    assert np.all(np.ptp(gamma, axis=1) == GAMMA_SPREAD)
