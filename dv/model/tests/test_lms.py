import itertools
import math
import re
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest
from numpy.lib.stride_tricks import sliding_window_view

from lms_study import ZERO, Noise, Stream, closed_loop, phases, settling, swing
from mtmodel.channel import DEFAULT_TARGET, READER1_TARGET, ChannelModel
from mtmodel.lms import (LMS_FRAC, LMS_MU_RESET, Adaptation, lms_publish, lms_statistics, lms_update, np_field,
                         publish_coefficient, update_set)
from mtmodel.params import PS_NP_LSB, ParamSet
from mtmodel.sector import GOOD

ROOT = Path(__file__).resolve().parents[3]
N = 36864
BITS = 33792


def reference_statistics(samples, erased, bits, taps):
    """Sums per set from a window of five bits at every k, a table of ideal values and a one-hot product."""
    r = np.asarray(samples, dtype=np.int64)[:BITS]
    flags = np.asarray(erased, dtype=bool)[:BITS]
    a = np.asarray(bits, dtype=np.int64)[:BITS]
    h = np.asarray(taps, dtype=np.int64)

    # column i of a row k is a_{k-i}, rows from k = 4
    history = sliding_window_view(a, 5)[:, ::-1]
    symbols = 1 - 2 * history
    ideal0 = symbols @ h
    ideal1 = symbols[:, 1:] @ h[:4]
    ideal2 = symbols[:, 2:] @ h[:3]
    r_windows = sliding_window_view(r, 5)[:, ::-1]
    noise = np.stack([r_windows[:, 0] - ideal0, r_windows[:, 1] - ideal1, r_windows[:, 2] - ideal2], axis=1)

    keep = ~sliding_window_view(flags, 5)[:, 2:].any(axis=1)
    sets = history[:, :3] @ np.array([1, 2, 4])
    one_hot = (sets[:, None] == np.arange(8)[None, :]) & keep[:, None]
    products = np.stack([noise[:, 0] * noise[:, 1], noise[:, 0] * noise[:, 2], noise[:, 1] * noise[:, 1],
                         noise[:, 1] * noise[:, 2], noise[:, 2] * noise[:, 2]], axis=1)
    return one_hot.astype(np.int64).T @ products, noise, keep


def random_sector(rng, target, snr_db, jitter, bursts=3, scattered=200):
    bits = rng.integers(0, 2, N, dtype=np.uint8)
    channel = ChannelModel(target=target, snr_db=snr_db, jitter=jitter, seed=int(rng.integers(1 << 30)))
    samples, erased = channel.make_samples(bits)
    for _ in range(bursts):
        first = int(rng.integers(0, N - 600))
        erased[first:first + int(rng.integers(1, 600))] = True
    erased[rng.integers(0, N, scattered)] = True
    return samples, erased, bits, channel.integer_taps


@pytest.mark.parametrize("seed", range(4))
@pytest.mark.parametrize("target", [DEFAULT_TARGET, READER1_TARGET], ids=["reader0", "reader1"])
def test_statistics_against_numpy(seed, target):
    rng = np.random.default_rng(900 + seed)
    samples, erased, bits, taps = random_sector(rng, target, 4.0 + 3 * seed, 0.05 * seed)
    expected, _, keep = reference_statistics(samples, erased, bits, taps)
    got = lms_statistics(samples, erased, bits, taps)
    assert keep.sum() < BITS - 4
    assert np.array_equal(np.array(got, dtype=np.int64), expected)
    assert all(expected[:, 2] > 0)


def test_statistics_with_random_taps_and_dense_erasures():
    rng = np.random.default_rng(77)
    for _ in range(3):
        samples = rng.integers(-32, 32, N)
        erased = rng.random(N) < 0.2
        bits = rng.integers(0, 2, N)
        taps = [int(v) for v in rng.integers(-32, 32, 5)]
        expected, _, _ = reference_statistics(samples, erased, bits, taps)
        assert np.array_equal(np.array(lms_statistics(samples, erased, bits, taps), dtype=np.int64), expected)


def test_contributing_bits():
    rng = np.random.default_rng(5)
    samples, erased, bits, taps = random_sector(rng, DEFAULT_TARGET, 10.0, 0.0, bursts=0, scattered=0)
    base = np.array(lms_statistics(samples, erased, bits, taps))

    # bits past the information blocks never count
    changed = samples.copy()
    changed[BITS:] = -samples[BITS:]
    flipped = bits.copy()
    flipped[BITS:] ^= 1
    assert np.array_equal(np.array(lms_statistics(changed, erased, flipped, taps)), base)

    # bits 0 to 3 enter only through the history of bit 4 on
    early = samples.copy()
    early[:2] = 31
    assert np.array_equal(np.array(lms_statistics(early, erased, bits, taps)), base)

    # an erasure at k takes out bits k, k + 1 and k + 2 only
    k = 1000
    flags = erased.copy()
    flags[k] = True
    _, noise, _ = reference_statistics(samples, erased, bits, taps)
    removed = np.zeros_like(base)
    for m in (k, k + 1, k + 2):
        row = noise[m - 4]
        j = bits[m] + 2 * bits[m - 1] + 4 * bits[m - 2]
        removed[j] += [row[0] * row[1], row[0] * row[2], row[1] * row[1], row[1] * row[2], row[2] * row[2]]
    assert np.array_equal(np.array(lms_statistics(samples, flags, bits, taps)), base - removed)


def test_statistics_at_the_extremes():
    # all bits 0 with taps of -32 give e_0 = 191, e_1 = 159 and e_2 = 127 at every bit
    samples = np.full(N, 31)
    bits = np.zeros(N, dtype=np.uint8)
    stats = lms_statistics(samples, np.zeros(N, dtype=bool), bits, [-32] * 5)
    count = BITS - 4
    assert stats[0] == (count * 191 * 159, count * 191 * 127, count * 159 ** 2, count * 159 * 127, count * 127 ** 2)
    assert all(s == (0, 0, 0, 0, 0) for s in stats[1:])
    assert stats[0].r1 < 1 << 30 and stats[0].s11 + stats[0].s22 < 1 << 31

    # the negative end in set 7
    stats = lms_statistics(np.full(N, -32), np.zeros(N, dtype=bool), np.ones(N, dtype=np.uint8), [-32] * 5)
    assert stats[7][:2] == (count * 192 * 160, count * 192 * 128)


def test_statistics_reject_bad_inputs():
    zeros = np.zeros(N, dtype=np.int64)
    flags = np.zeros(N, dtype=bool)
    with pytest.raises(ValueError):
        lms_statistics(zeros + 32, flags, zeros, [10, 12, 2, 0, 0])
    with pytest.raises(ValueError):
        lms_statistics(zeros, flags, zeros + 2, [10, 12, 2, 0, 0])
    with pytest.raises(ValueError):
        lms_statistics(zeros, flags, zeros, [10, 12, 2, 0, 32])
    with pytest.raises(ValueError):
        lms_statistics(zeros[:BITS - 1], flags, zeros, [10, 12, 2, 0, 0])


def test_update_of_a_diagonal_set():
    # S12 = 0 and T = 2^10 give s = 10 + MU
    frac = 8
    q = (3 << frac, -2 << frac)
    stats = (300, -100, 512, 0, 512)
    t1 = (300 << 12) - 512 * q[0]
    t2 = (-100 << 12) - 512 * q[1]
    for mu in range(8):
        s = 10 + mu
        expected = (q[0] + ((t1 + (1 << (s - 1))) >> s), q[1] + ((t2 + (1 << (s - 1))) >> s))
        assert update_set(q, stats, mu, frac) == expected


def test_zero_energy_leaves_the_set():
    q = [(j * 100 - 300, 50 - j * 7) for j in range(8)]
    stats = [(1000, -1000, 0, 0, 0)] * 8
    assert lms_update(q, stats, 3) == q
    stats[5] = (1000, -1000, 1, 0, 0)
    new = lms_update(q, stats, 3)
    assert new[:5] == q[:5] and new[6:] == q[6:] and new[5] != q[5]


def test_leading_one_at_powers_of_two():
    # with q = 0, d_1 = round(r1 2^(4 + F) / 2^L), and r1 near T / 64 keeps it clear of saturation
    frac = 4
    for n in range(0, 31):
        for total in sorted({1 << n, (1 << n) | 1, (2 << n) - 1}):
            r1 = max(1, total >> 6)
            step = Fraction(r1 << 8, 1 << n)
            expected = min(math.floor(step + Fraction(1, 2)), 15 << frac)
            assert update_set((0, 0), (r1, 0, total, 0, 0), 0, frac) == (expected, 0)
        if n:
            below = (1 << n) - 1
            r1 = max(1, below >> 6)
            expected = min(math.floor(Fraction(r1 << 8, 1 << (n - 1)) + Fraction(1, 2)), 15 << frac)
            assert update_set((0, 0), (r1, 0, below, 0, 0), 0, frac) == (expected, 0)


def test_rounding_at_half():
    # S11 = S12 = S22 = 1 gives T = 2 and t_1 = t_2 = -q2 with q1 = 0, so an odd q2 lands on a half at MU = 0
    for t, rounded in ((-5, -2), (-3, -1), (-1, 0), (1, 1), (3, 2), (5, 3)):
        assert update_set((0, -t), (0, 0, 1, 1, 1), 0, 4) == (rounded, -t + rounded)

    # s = 4 at MU = 3
    for t, rounded in ((8, 1), (7, 0), (-8, 0), (-9, -1), (-24, -1), (24, 2)):
        assert update_set((0, -t), (0, 0, 1, 1, 1), 3, 4)[0] == rounded


def test_shift_of_zero_keeps_the_step():
    # T = 1 and MU = 0 is the one case with s = 0
    assert update_set((7, 3), (0, 0, 1, 0, 0), 0, 4) == (0, 3)
    assert update_set((7, 3), (0, 0, 1, 0, 0), 1, 4) == (4, 3)


def test_saturation():
    for frac in (4, 8, 10):
        high, low = 15 << frac, -16 << frac
        big = (1 << 29, -(1 << 29), 1 << 20, 0, 1 << 20)
        assert update_set((0, 0), big, 0, frac) == (high, low)
        assert update_set((high, low), big, 7, frac) == (high, low)
        assert update_set((high - 1, low + 1), big, 7, frac) == (high, low)
        assert lms_publish([(high, low)], frac) == [(15, -16)]


def test_mu_and_frac_range():
    stats = (10, 10, 10, 0, 10)
    for mu in (-1, 8):
        with pytest.raises(ValueError):
            update_set((0, 0), stats, mu)
    for frac in (0, 11):
        with pytest.raises(ValueError):
            update_set((0, 0), stats, 1, frac)
    for mu in range(8):
        update_set((0, 0), stats, mu)


def test_int64_holds_the_update_up_to_frac_10():
    # t_i in int64 at F = 10 with the extreme sums and states equals the Python integers
    frac = 10
    limit = (1 << 30) - 1
    values = np.array(list(itertools.product((limit, -limit), (limit, 0), (limit, -limit), (limit, 0),
                                             (15 << frac, -16 << frac), (15 << frac, -16 << frac))),
                      dtype=np.int64)
    r1, s11, s12, s22, q1, q2 = values.T
    wide = r1 * np.int64(1 << (4 + frac)) - (s11 * q1 + s12 * q2)
    for row, t1 in zip(values.tolist(), wide.tolist()):
        r1, s11, s12, s22, q1, q2 = row
        assert t1 == (r1 << (4 + frac)) - (s11 * q1 + s12 * q2)
        assert abs(t1) < 1 << (36 + frac)
        if s11 + s22:
            s = (s11 + s22).bit_length() - 1 + 2
            expected = min(max(q1 + ((t1 + (1 << (s - 1))) >> s), -16 << frac), 15 << frac)
            assert update_set((q1, q2), (r1, 0, s11, s12, s22), 2, frac)[0] == expected


def test_update_converges_to_the_solution():
    # repeated sums of one exact system drive the state to c = S^-1 r in units of 1/16
    s = np.array([[4000, 1500], [1500, 3000]])
    c = np.array([5.25, -2.25]) / 16
    r = s @ c * 64
    stats = (int(round(r[0])), int(round(r[1])), 4000 * 64, 1500 * 64, 3000 * 64)
    q = [(0, 0)] * 8
    for _ in range(60):
        q = lms_update(q, [stats] * 8, 1, 8)
    solution = np.linalg.solve(s * 64, np.array(stats[:2])) * 16 * 256
    assert np.allclose(q[0], solution, atol=3)
    assert lms_publish(q, 8)[0] == (5, -2)


def test_publish_rounding_at_ties():
    for frac in (4, 8, 10):
        unit = 1 << frac
        half = unit // 2
        assert publish_coefficient(half, frac) == 1
        assert publish_coefficient(half - 1, frac) == 0
        assert publish_coefficient(-half, frac) == 0
        assert publish_coefficient(-half - 1, frac) == -1
        assert publish_coefficient(-3 * half, frac) == -1
        assert publish_coefficient(5 * half, frac) == 3
        assert publish_coefficient(15 * unit, frac) == 15
        assert publish_coefficient(-16 * unit, frac) == -16
        assert publish_coefficient(15 * unit + half, frac) == 15


def test_np_field_layout():
    rng = np.random.default_rng(8)
    coefs = [[int(v) for v in rng.integers(-16, 16, 2)] for _ in range(8)]
    bus = ParamSet(np=coefs).to_bus()
    assert np_field(coefs) == (bus >> PS_NP_LSB) & ((1 << 80) - 1)


def test_seed_and_publish():
    adaptation = Adaptation(frac=8)
    predictors = [(j - 4, 3 - j) for j in range(8)]
    adaptation.seed(1, predictors)
    assert adaptation.states[1] == [(p1 << 8, p2 << 8) for p1, p2 in predictors]
    assert adaptation.published(1) == predictors
    assert adaptation.states[0] == [(0, 0)] * 8
    with pytest.raises(ValueError):
        adaptation.seed(0, [(16, 0)] * 8)
    with pytest.raises(ValueError):
        adaptation.seed(0, [(0, 0)] * 7)


def _two_reader_sector(rng):
    samples0, erased0, bits, taps0 = random_sector(rng, DEFAULT_TARGET, 8.0, 0.1)
    channel = ChannelModel(target=READER1_TARGET, snr_db=7.0, jitter=0.1, seed=int(rng.integers(1 << 30)))
    samples1, erased1 = channel.make_samples(bits)
    return bits, (samples0, samples1), (erased0, erased1), (taps0, channel.integer_taps)


def test_train_land_and_drop():
    rng = np.random.default_rng(21)
    bits, samples, erased, taps = _two_reader_sector(rng)
    adaptation = Adaptation(frac=6)
    start = [(1, -1)] * 8
    adaptation.seed(0, start)
    adaptation.seed(1, start)
    seeded = [list(s) for s in adaptation.states]

    # dropped update leaves both states
    pending = adaptation.train(samples, erased, bits, taps, 0b11, 2)
    assert sorted(pending) == [0, 1]
    with pytest.raises(RuntimeError):
        adaptation.train(samples, erased, bits, taps, 0b01, 2)
    adaptation.drop()
    assert adaptation.states == seeded and adaptation.version == 0
    assert adaptation.train(samples, erased, bits, taps, 0b11, 2) == pending

    # each reader from its own samples and target, with the shared bits
    for reader in (0, 1):
        stats = lms_statistics(samples[reader], erased[reader], bits, taps[reader])
        expected = lms_update(seeded[reader], stats, 2, 6)
        assert pending[reader] == lms_publish(expected, 6)

    landed = adaptation.land()
    assert landed == pending and adaptation.version == 1
    assert adaptation.published(0) == pending[0] and adaptation.published(1) == pending[1]
    with pytest.raises(RuntimeError):
        adaptation.land()

    # reader 1 alone
    before = list(adaptation.states[0])
    pending = adaptation.train(samples, erased, bits, taps, 0b10, 0)
    assert list(pending) == [1]
    adaptation.land()
    assert adaptation.states[0] == before and adaptation.version == 2

    with pytest.raises(ValueError):
        adaptation.train(samples, erased, bits, taps, 0, 1)


def test_version_wraps():
    rng = np.random.default_rng(22)
    bits, samples, erased, taps = _two_reader_sector(rng)
    adaptation = Adaptation()
    adaptation.version = (1 << 16) - 1
    adaptation.train(samples, erased, bits, taps, 0b01, 1)
    adaptation.land()
    assert adaptation.version == 0


def test_constants_follow_the_rtl():
    text = (ROOT / "rtl" / "include" / "mt_params.vh").read_text()
    frac = int(re.search(r"localparam\s+LMS_FRAC\s*=\s*(\d+)\s*;", text).group(1))
    mu = int(re.search(r"localparam\s+LMS_MU_RESET\s*=\s*(\d+)\s*;", text).group(1))
    assert (frac, mu) == (LMS_FRAC, LMS_MU_RESET)


def test_training_on_written_bits_reaches_the_fit():
    # 12 dB with jitter of 0.15 bit periods gives predictors up to 6 LSB, against at most 2 at use case 1
    stream = Stream("reader0", 3, Noise(0.15, 12.0), Noise(0.15, 12.0), 1 << 20)
    adaptation = Adaptation()
    values = [(ZERO,)]
    for index in range(36):
        bits, samples, erased = stream.sector(index)
        adaptation.train(samples, erased, bits, stream.taps, 0b01, LMS_MU_RESET)
        values.append((tuple(adaptation.land()[0]),))
    assert max(abs(p) for pair in stream.references[0][0] for p in pair) >= 6
    settled = settling(values, stream.references[0])
    assert settled is not None and settled <= 12
    assert swing(values[24:]) <= 1


def test_closed_loop_detects_with_updates_three_sectors_old():
    stream = Stream("reader0", 1, Noise(0.1, 9.25), Noise(0.05, 9.25), 4)
    trained, load, wrong_bits = closed_loop(stream, LMS_FRAC, LMS_MU_RESET, 3, 8)
    assert [index for index, _, _ in trained] == list(range(8)) and wrong_bits == 0
    assert all(status == GOOD for status, _, _ in load)

    # sector n is detected with the update of sector n - 4
    used = {index: predictors for index, predictors in stream.detections}
    zero = (ZERO,)
    assert [used[index] for index in range(4)] == [zero] * 4
    assert [used[index] for index in range(4, 8)] == [published for _, published, _ in trained[:4]]
    assert settling([zero] + [published for _, published, _ in trained[:4]], stream.references[0]) is not None


@pytest.mark.slow
@pytest.mark.parametrize("mode, start", [("reader0", Noise(0.1, 9.25)), ("joint", Noise(0.12, 6.25))])
def test_convergence_and_tracking_at_line_rate(mode, start):
    # from all-zero predictors, then after the jitter drops to that of the stream tests
    stream = Stream(mode, 1, start, Noise(0.05, start.snr_db), 40)
    trained, load, wrong_bits = closed_loop(stream, LMS_FRAC, LMS_MU_RESET, 3, 80)
    figures = phases(stream, trained)
    assert figures["converge"] is not None and figures["converge"] <= 24
    assert figures["track"] is not None and figures["track"] <= 24
    assert figures["converge_swing"] <= 1 and figures["track_swing"] <= 1
    assert wrong_bits == 0
