from collections import namedtuple

import numpy as np

from .params import COEF_W, NP_SETS, TAPS

# as LMS_FRAC and LMS_MU_RESET in mt_params.vh
LMS_FRAC = 8
LMS_MU_RESET = 2

MU_MAX = 7
FRAC_MAX = 10
VERSION_W = 16

# a sector trains over the information blocks of its code: 132 in code A, 129 in code B
INFO_BITS = 33792
INFO_BITS_B = 33024
FIRST_BIT = 4
COEF_MIN = -(1 << (COEF_W - 1))
COEF_MAX = (1 << (COEF_W - 1)) - 1

SetStatistics = namedtuple("SetStatistics", "r1 r2 s11 s12 s22")


def _check_frac(frac):
    # t_i takes 37 + F bits, 47 at the largest F that was studied
    if not 1 <= frac <= FRAC_MAX:
        raise ValueError(f"F = {frac} outside [1, {FRAC_MAX}]")


def _check_mu(mu):
    if not 0 <= mu <= MU_MAX:
        raise ValueError(f"MU = {mu} outside [0, {MU_MAX}]")


def info_bits(code=0):
    """Information bits of a code select (0 for code A, 1 for code B)."""
    return INFO_BITS_B if code == 1 else INFO_BITS


def noise_terms(samples, erased, bits, taps, count=INFO_BITS):
    """e_0, e_1, e_2, the set j and the contributing flag of bits 4 to count - 1 (33,791 in code A)."""
    r = np.asarray(samples, dtype=np.int64)[:count]
    flags = np.asarray(erased, dtype=bool)[:count]
    a = np.asarray(bits, dtype=np.int64)[:count]
    h = [int(t) for t in taps]
    if len(r) != count or len(flags) != count or len(a) != count:
        raise ValueError(f"samples, flags and bits need {count} entries at least")
    if len(h) != TAPS or min(h) < -32 or max(h) > 31:
        raise ValueError("a target has five 6-bit taps")
    if r.min() < -32 or r.max() > 31:
        raise ValueError("samples outside [-32, 31]")
    if ((a != 0) & (a != 1)).any():
        raise ValueError("bits are 0 or 1")
    x = 1 - 2 * a

    # bit k at index k - FIRST_BIT of every delayed view
    def late(v, delay):
        return v[FIRST_BIT - delay:count - delay]

    e0 = late(r, 0) - sum(h[i] * late(x, i) for i in range(5))
    e1 = late(r, 1) - sum(h[i] * late(x, 1 + i) for i in range(4))
    e2 = late(r, 2) - sum(h[i] * late(x, 2 + i) for i in range(3))
    sets = late(a, 0) + 2 * late(a, 1) + 4 * late(a, 2)
    contributing = ~(late(flags, 0) | late(flags, 1) | late(flags, 2))
    return e0, e1, e2, sets, contributing


def lms_statistics(samples, erased, bits, taps, count=INFO_BITS):
    """(r1, r2, S11, S12, S22) of every set j as exact integer sums over the contributing bits."""
    e0, e1, e2, sets, contributing = noise_terms(samples, erased, bits, taps, count)
    out = []
    for j in range(NP_SETS):
        pick = contributing & (sets == j)
        a0, a1, a2 = e0[pick], e1[pick], e2[pick]
        out.append(SetStatistics(int(a0 @ a1), int(a0 @ a2), int(a1 @ a1), int(a1 @ a2), int(a2 @ a2)))
    return out


def _round_shift(value, shift):
    # arithmetic shift with half rounded up
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def _saturate(value, low, high):
    return min(max(value, low), high)


def update_set(q, stats, mu, frac=LMS_FRAC):
    """(q1', q2') of one set, or q itself when S11 + S22 is zero."""
    _check_frac(frac)
    _check_mu(mu)
    q1, q2 = int(q[0]), int(q[1])
    r1, r2, s11, s12, s22 = (int(v) for v in stats)
    total = s11 + s22
    if total <= 0:
        return q1, q2
    shift = total.bit_length() - 1 + mu
    t1 = (r1 << (4 + frac)) - (s11 * q1 + s12 * q2)
    t2 = (r2 << (4 + frac)) - (s12 * q1 + s22 * q2)
    low, high = COEF_MIN << frac, COEF_MAX << frac
    return (_saturate(q1 + _round_shift(t1, shift), low, high),
            _saturate(q2 + _round_shift(t2, shift), low, high))


def lms_update(state_q, stats, mu, frac=LMS_FRAC):
    """New state of all eight sets, each updated from the old state and its own sums."""
    if len(state_q) != NP_SETS or len(stats) != NP_SETS:
        raise ValueError("one state and one set of sums per predictor set")
    return [update_set(q, s, mu, frac) for q, s in zip(state_q, stats)]


def publish_coefficient(q, frac=LMS_FRAC):
    _check_frac(frac)
    return _saturate((int(q) + (1 << (frac - 1))) >> frac, COEF_MIN, COEF_MAX)


def lms_publish(q, frac=LMS_FRAC):
    """5-bit (p1, p2) of every set."""
    return [(publish_coefficient(q1, frac), publish_coefficient(q2, frac)) for q1, q2 in q]


def seed_state(predictors, frac=LMS_FRAC):
    _check_frac(frac)
    if len(predictors) != NP_SETS:
        raise ValueError("eight predictor sets")
    state = []
    for p1, p2 in predictors:
        for p in (p1, p2):
            if not COEF_MIN <= p <= COEF_MAX:
                raise ValueError(f"predictor {p} outside [{COEF_MIN}, {COEF_MAX}]")
        state.append((int(p1) << frac, int(p2) << frac))
    return state


def np_field(predictors):
    """The 80-bit predictor field of one reader, set n at bits 10n + 9 to 10n."""
    mask = (1 << COEF_W) - 1
    field = 0
    for n, (p1, p2) in enumerate(predictors):
        field |= (p1 & mask) << (2 * COEF_W * n)
        field |= (p2 & mask) << (2 * COEF_W * n + COEF_W)
    return field


def readers_of(mask):
    return tuple(r for r in (0, 1) if mask >> r & 1)


class Adaptation:
    """Both readers' states as mt_lms holds them, with one update pending at most."""

    def __init__(self, frac=LMS_FRAC):
        _check_frac(frac)
        self.frac = frac
        self.reset()

    def reset(self):
        self.states = [[(0, 0)] * NP_SETS for _ in range(2)]
        self.pending = None
        self.version = 0

    def seed(self, reader, predictors):
        self.states[reader] = seed_state(predictors, self.frac)

    def published(self, reader):
        return lms_publish(self.states[reader], self.frac)

    def train(self, samples, erased, bits, taps, readers, mu, code=0):
        """Pending publish {reader: eight (p1, p2)} of one sector, with samples, erased and taps indexed by reader,
        over the information bits of the sector's code."""
        if self.pending is not None:
            raise RuntimeError("an update is pending")
        _check_mu(mu)
        trained = readers_of(readers)
        if not trained:
            raise ValueError("a trained sector has a reader")
        states = {}
        for reader in trained:
            stats = lms_statistics(samples[reader], erased[reader], bits, taps[reader], info_bits(code))
            states[reader] = lms_update(self.states[reader], stats, mu, self.frac)
        self.pending = states
        return {reader: lms_publish(state, self.frac) for reader, state in states.items()}

    def land(self):
        """Commit the pending states, count the version and give the published sets."""
        if self.pending is None:
            raise RuntimeError("no update is pending")
        for reader, state in self.pending.items():
            self.states[reader] = state
        published = {reader: lms_publish(state, self.frac) for reader, state in self.pending.items()}
        self.pending = None
        self.version = (self.version + 1) % (1 << VERSION_W)
        return published

    def drop(self):
        if self.pending is None:
            raise RuntimeError("no update is pending")
        self.pending = None
