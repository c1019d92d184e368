import numpy as np
import pytest

from mtmodel import tlm
from mtmodel.params import ParamSet
from mtmodel.sector import GOOD

N = 36864
SHIFT = 1 << tlm.LMS_FRAC


class StepTrainer:
    """Moves every coefficient by one LSB an update, p1 up and p2 down, so each version is known by hand."""

    def __init__(self):
        self.statistics_calls = []
        self.updates = []

    def statistics(self, samples, erased, bits, taps):
        assert len(samples) == len(erased) == len(bits) == tlm.TRAIN_BITS
        self.statistics_calls.append(list(taps))
        return int(np.sum(samples))

    def update(self, state, stats, mu):
        self.updates.append((mu, stats))
        return [[q1 + SHIFT, q2 - SHIFT] for q1, q2 in state]

    def publish(self, state):
        return tuple((min(q1 // SHIFT, 15), max(q2 // SHIFT, -16)) for q1, q2 in state)

    def seed(self, predictors):
        return [[p1 * SHIFT, p2 * SHIFT] for p1, p2 in predictors]


def noiseless(bits, taps):
    x = 1 - 2 * np.asarray(bits, dtype=np.int64)
    return np.clip(np.convolve(x, np.array(taps, dtype=np.int64))[:N], -32, 31)


class Bench:
    def __init__(self, code):
        self.code = code
        self.trainer = StepTrainer()
        self.model = tlm.TopModel(code=code, trainer=self.trainer)
        self.cycle = 10
        self.rng = np.random.default_rng(11)

    def step(self, cycles=2):
        self.cycle += cycles
        return self.cycle

    def write(self, addr, value):
        found = self.model.apb(self.step(), addr, True, value, 0, False)
        assert not found, found

    def read(self, addr, rdata):
        return self.model.apb(self.step(), addr, False, 0, rdata, False)

    def samples(self, taps=(10, 12, 2, 0, 0)):
        codeword, _ = self.code.encode_payload(self.rng.bytes(4220))
        return np.clip(noiseless(codeword, taps) + self.rng.integers(-2, 3, N), -32, 31), np.zeros(N, dtype=bool)

    def sector(self, tag, samples=None, erased=None):
        if samples is None:
            samples, erased = self.samples()
        self.write(tlm.JOB_PUSH, tag)
        self.step(20)
        data, flags = tlm.pack_beats(samples, erased, samples, erased)
        for index, (word, user) in enumerate(zip(data, flags)):
            self.model.beat(self.step(1), word, user | (1 << 8 if index == 0 else 0), tag, index == len(data) - 1)
        return self.model.expected[tag]

    def deliver(self, tag, result=None):
        sector = self.model.expected[tag]
        result = result or self.model.lms_result(sector, self.model.lms_candidates(sector.start_cycle)[0])
        user = tlm.make_tuser(tag, result.status, 0, result.passes, result.iterations, result.unsat)
        beats = [int.from_bytes(result.dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
        first = self.step()
        packet = tlm.Packet(beats, [user] * tlm.OUT_BEATS, [tlm.KEEP_ALL] * tlm.OUT_BEATS,
                            list(range(first, first + tlm.OUT_BEATS)))
        self.cycle = first + tlm.OUT_BEATS
        return self.model.packet(packet)

    def record(self, tag, trained, version, unsat=0):
        """REC0, REC1 and REC_POP as the testbench's record reader does them; returns the errors."""
        record = self.model.records[0]
        assert record.tag == tag
        rec0 = 1 << 31 | tag | record.status << 8 | record.passes << 12 | record.iterations << 16
        found = self.read(tlm.REC0, rec0)
        found += self.read(tlm.REC1, unsat | int(trained) << tlm.REC1_TRAINED_BIT | version << tlm.REC1_VERSION_LSB)
        self.write(tlm.REC_POP, 0)
        return found

    def status(self, version, places=0, training=0):
        return self.read(tlm.LMS_STATUS, version | training << tlm.LMS_TRAINING_BIT | places << tlm.LMS_PLACES_LSB)

    def predictors(self, reader):
        base = tlm.READER1_ACTIVE_NORMAL if reader else tlm.ACTIVE_NORMAL
        return [self.model.read_value(base + 4 * index) for index in tlm.NP_REGS]


@pytest.fixture
def bench(code):
    return Bench(code)


def regs_of(predictors):
    return tlm.predictor_regs(predictors)


def test_register_map(bench):
    assert tlm.register_access(tlm.LMS_CTRL) == tlm.RW
    assert tlm.register_access(tlm.LMS_STATUS) == tlm.RO
    assert tlm.register_access(0x020) is None
    assert bench.model.read_value(tlm.LMS_CTRL) == tlm.LMS_MU_RESET << tlm.LMS_MU_LSB
    assert not bench.read(tlm.LMS_CTRL, tlm.LMS_MU_RESET << tlm.LMS_MU_LSB)
    bench.write(tlm.LMS_CTRL, 0xFFFFFFFF)
    assert bench.model.read_value(tlm.LMS_CTRL) == 0x73
    assert bench.read(tlm.LMS_CTRL, 0xFF)
    assert bench.model.apb(bench.step(), tlm.LMS_STATUS, True, 0, 0, False)
    assert not bench.model.apb(bench.step(), tlm.LMS_STATUS, True, 0, 0, True)
    assert not bench.status(0)
    assert bench.status(1)
    assert bench.read(tlm.LMS_STATUS, 1 << 19)

    # reset clears the register and the epoch
    bench.model.reset(bench.step())
    assert bench.model.read_value(tlm.LMS_CTRL) == tlm.LMS_MU_RESET << tlm.LMS_MU_LSB
    assert bench.model.lms_epoch == 0


def test_off_keeps_release_behaviour(bench):
    bench.sector(1)
    assert not bench.deliver(1)
    record = bench.model.records[0]
    assert record.trained is False and record.version == 0
    assert bench.record(1, True, 0)
    bench.sector(2)
    bench.deliver(2)
    assert bench.record(2, False, 1)
    assert not bench.model.lms_updates
    assert not bench.status(0)


def test_reader0_trains_and_lands(bench):
    bench.write(tlm.LMS_CTRL, 0x21)
    assert bench.model.lms_epoch == 1
    bench.sector(3)
    assert not bench.deliver(3)
    assert not bench.record(3, True, 0)
    assert bench.model.lms_version == 1
    assert bench.trainer.updates == [(2, bench.trainer.updates[0][1])]
    assert bench.trainer.statistics_calls == [[10, 12, 2, 0, 0]]

    # the version lands at some edge, so a read may show 0 or 1, never 2
    assert not bench.status(0, places=1, training=1)
    assert bench.status(2)
    assert not bench.status(1)
    assert bench.predictors(0) == regs_of([(1, -1)] * 8)
    assert bench.predictors(1) == regs_of([(0, 0)] * 8)

    # a sector bound after the read is detected with version 1, and its record must say so
    sector = bench.sector(4)
    assert bench.model.lms_candidates(sector.start_cycle) == [1]
    assert not bench.deliver(4)
    assert sector.versions == [1]
    assert bench.record(4, True, 0)
    assert bench.model.lms_version == 2


def test_version_unknown_until_seen(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(5)
    bench.deliver(5)
    bench.record(5, True, 0)
    sector = bench.sector(6)
    assert bench.model.lms_candidates(sector.start_cycle) == [0, 1]
    assert not bench.deliver(6)
    assert not bench.record(6, True, 1)
    assert sector.versions == [1]
    assert bench.model.lms_known(sector.start_cycle) == 1


def test_joint_and_unselected_reader(bench):
    joint = ParamSet(mode=2)
    for index, value in enumerate(joint.to_regs()):
        bench.write(tlm.STAGING_NORMAL + 4 * index, value)
    for index, value in enumerate(joint.reader1_regs()):
        bench.write(tlm.READER1_STAGING_NORMAL + 4 * index, value)
    bench.write(tlm.APPLY, 1)
    bench.write(tlm.LMS_CTRL, 0x03)
    bench.sector(7)
    bench.deliver(7)
    assert not bench.record(7, True, 0)
    assert not bench.status(1)
    assert bench.predictors(0) == bench.predictors(1) == regs_of([(1, -1)] * 8)

    # reader-0 mode with EN1 alone selects no enabled reader
    bench.write(tlm.LMS_CTRL, 0x02)
    reader0 = ParamSet(mode=0)
    for index, value in enumerate(reader0.reader1_regs()):
        bench.write(tlm.READER1_STAGING_NORMAL + 4 * index, value)
    bench.write(tlm.APPLY, 1)
    bench.sector(8)
    bench.deliver(8)
    assert bench.model.records[0].trained is False
    assert bench.record(8, True, 1)


def test_apply_keeps_enabled_readers(bench):
    staged = ParamSet(mode=2, np=[[3, 2]] * 8, np1=[[-3, -2]] * 8, offset=3)
    for index, value in enumerate(staged.to_regs()):
        bench.write(tlm.STAGING_NORMAL + 4 * index, value)
    for index, value in enumerate(staged.reader1_regs()):
        bench.write(tlm.READER1_STAGING_NORMAL + 4 * index, value)
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.write(tlm.APPLY, 1)
    assert bench.predictors(0) == regs_of([(0, 0)] * 8)
    assert bench.predictors(1) == regs_of([(-3, -2)] * 8)
    assert bench.model.read_value(tlm.ACTIVE_NORMAL + 0x1C) == staged.to_regs()[7]

    # disable, apply, enable seeds from the applied fields
    bench.write(tlm.LMS_CTRL, 0x00)
    bench.write(tlm.APPLY, 1)
    assert bench.predictors(0) == regs_of([(3, 2)] * 8)
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(9)
    bench.deliver(9)
    bench.record(9, True, 0)
    assert not bench.status(1)
    assert bench.predictors(0) == regs_of([(4, 1)] * 8)
    assert bench.predictors(1) == regs_of([(-3, -2)] * 8)


def test_stale_epoch_resolved_by_version(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(10)
    bench.deliver(10)
    bench.record(10, True, 0)
    bench.write(tlm.LMS_CTRL, 0x01)
    assert bench.model.lms_updates[0].stale_cycle is not None
    assert bench.model.lms_version == 0
    assert not bench.status(0)
    assert bench.model.lms_updates[0].outcome == "dropped"
    assert bench.predictors(0) == regs_of([(0, 0)] * 8)

    # a write after the landing was seen leaves it landed
    bench.sector(11)
    bench.deliver(11)
    bench.record(11, True, 0)
    assert not bench.status(1)
    bench.write(tlm.LMS_CTRL, 0x01)
    assert bench.model.lms_updates[1].outcome == "landed"
    assert bench.predictors(0) == regs_of([(1, -1)] * 8)


def test_stale_epoch_landed_before_write(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(12)
    bench.deliver(12)
    bench.record(12, True, 0)
    bench.write(tlm.LMS_CTRL, 0x00)
    assert not bench.status(1)
    assert bench.model.lms_updates[0].outcome == "landed"
    assert bench.predictors(0) == regs_of([(1, -1)] * 8)
    assert bench.status(2)


def test_queue_full_is_free_until_seen(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    for tag in (20, 21, 22):
        bench.sector(tag)
        bench.deliver(tag)
        assert bench.model.records[-1].trained is True
    bench.sector(23)
    bench.deliver(23)
    assert bench.model.records[-1].trained is None
    for tag in (20, 21, 22):
        assert not bench.record(tag, True, 0)
    assert not bench.record(23, False, 0)
    assert bench.model.lms_next == 4 and bench.model.lms_version == 3

    # once a read shows the places free, a GOOD sector must train
    bench.step(100)
    assert not bench.status(3)
    bench.step(100)
    bench.sector(24)
    bench.deliver(24)
    assert bench.model.records[-1].trained is True
    assert bench.record(24, False, 3)


def test_non_good_and_recovery_never_train(bench, code):
    bench.write(tlm.LMS_CTRL, 0x01)
    samples = bench.rng.integers(-32, 32, N)
    bench.sector(30, samples, np.zeros(N, dtype=bool))
    bench.deliver(30)
    assert bench.model.records[0].trained is False
    assert bench.record(30, True, 0)
    assert not bench.model.lms_updates


def test_erased_samples_reach_statistics(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    samples, erased = bench.samples()
    erased[100:140] = True
    sector = bench.sector(31, samples, erased)
    bench.deliver(31)
    assert bench.model.records[0].trained is True
    assert bench.model.result(sector).status == GOOD
    assert not bench.record(31, True, 0)


def test_reset_abandons_training(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(32)
    bench.deliver(32)
    bench.model.reset(bench.step())
    assert bench.model.lms_updates == [] and bench.model.lms_version == 0
    assert bench.model.read_value(tlm.LMS_CTRL) == tlm.LMS_MU_RESET << tlm.LMS_MU_LSB
    assert not bench.status(0)
    assert bench.predictors(0) == regs_of([(0, 0)] * 8)


def test_update_answered_in_time(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(46)
    bench.deliver(46)
    bench.record(46, True, 0)
    assert not bench.status(0, places=1, training=1)
    bench.step(tlm.LMS_PLACES * tlm.LMS_ANSWER_CYCLES + 2 * tlm.LMS_SLACK)
    assert bench.status(0, places=1, training=1)


def test_queue_full_seen_by_version(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    for tag in (40, 41, 42, 43):
        bench.sector(tag)
    for tag in (40, 41, 42, 43):
        bench.deliver(tag)
    for tag in (40, 41, 42):
        assert not bench.record(tag, True, 0)

    # nothing landed by a read after the fourth last beat, so its slot must not have trained
    assert not bench.status(0, places=3, training=1)
    assert bench.record(43, True, 0)


def test_abort_just_after_last_beat(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(44)
    bench.deliver(44)
    bench.write(tlm.ABORT, 44)
    assert bench.model.irq_maybe == tlm.IRQ_ABORT_UNKNOWN
    assert bench.model.records[0].trained is True
    bench.model.quiescent = True
    assert not bench.read(tlm.IRQ_STATUS, tlm.IRQ_RECORD)
    assert bench.read(tlm.IRQ_STATUS, tlm.IRQ_RECORD | tlm.IRQ_ABORT_UNKNOWN)

    # past the window the flag is set
    bench.sector(45)
    bench.deliver(45)
    bench.step(tlm.TAG_FREE_DELAY + 1)
    bench.write(tlm.ABORT, 45)
    assert bench.model.irq_status & tlm.IRQ_ABORT_UNKNOWN


def reference_update(samples, erased, bits, taps, state, mu, frac=tlm.LMS_FRAC):
    """Statistics, update and publish of one reader, written out from the algorithm's formulas."""
    a = np.asarray(bits[:tlm.TRAIN_BITS], dtype=np.int64)
    x = 1 - 2 * a
    r = np.asarray(samples[:tlm.TRAIN_BITS], dtype=np.int64)
    e = np.asarray(erased[:tlm.TRAIN_BITS], dtype=bool)
    sums = np.zeros((8, 5), dtype=object)
    for k in range(4, tlm.TRAIN_BITS):
        if e[k] or e[k - 1] or e[k - 2]:
            continue
        e0 = int(r[k] - sum(taps[i] * x[k - i] for i in range(5)))
        e1 = int(r[k - 1] - sum(taps[i] * x[k - 1 - i] for i in range(4)))
        e2 = int(r[k - 2] - sum(taps[i] * x[k - 2 - i] for i in range(3)))
        j = int(a[k] + 2 * a[k - 1] + 4 * a[k - 2])
        sums[j] += (e0 * e1, e0 * e2, e1 * e1, e1 * e2, e2 * e2)
    low, high = -16 << frac, 15 << frac
    published = []
    new_state = []
    for j, (q1, q2) in enumerate(state):
        r1, r2, s11, s12, s22 = (int(v) for v in sums[j])
        total = s11 + s22
        if total > 0:
            shift = total.bit_length() - 1 + mu
            t1 = (r1 << (4 + frac)) - (s11 * q1 + s12 * q2)
            t2 = (r2 << (4 + frac)) - (s12 * q1 + s22 * q2)
            d1, d2 = ((t1 + (1 << (shift - 1))) >> shift, (t2 + (1 << (shift - 1))) >> shift) if shift else (t1, t2)
            q1, q2 = min(max(q1 + d1, low), high), min(max(q2 + d2, low), high)
        new_state.append([q1, q2])
        published.append(tuple(min(max((q + (1 << (frac - 1))) >> frac, -16), 15) for q in (q1, q2)))
    return new_state, published


def test_model_training_matches_formulas(code):
    pytest.importorskip("mtmodel.lms")
    bench = Bench(code)
    bench.model = tlm.TopModel(code=code)
    bench.write(tlm.LMS_CTRL, 0x11)
    samples, erased = bench.samples((8, 14, 4, -2, 1))
    erased[3000:3100] = True
    sector = bench.sector(60, samples, erased)
    assert not bench.deliver(60)
    assert bench.model.result(sector).status == GOOD
    bits = np.unpackbits(np.frombuffer(bench.model.result(sector).dataword, dtype=np.uint8), bitorder="little")
    _, published = reference_update(samples, erased, bits, sector.params.taps, [[0, 0]] * 8, 1)
    assert bench.model.lms_landings[0].published[0] == tuple(published)


class JumpTrainer(StepTrainer):
    """Moves every coefficient to the edge of its range at once, so the two versions decode apart."""

    def update(self, state, stats, mu):
        self.updates.append((mu, stats))
        return [[15 * SHIFT, -16 * SHIFT] for _ in state]


def noisy(bench, sigma=3.0):
    codeword, _ = bench.code.encode_payload(bench.rng.bytes(4220))
    samples = noiseless(codeword, (10, 12, 2, 0, 0)) + np.round(bench.rng.normal(0, sigma, N)).astype(np.int64)
    return np.clip(samples, -32, 31), np.zeros(N, dtype=bool)


def test_packet_picks_the_version_it_matches(code):
    bench = Bench(code)
    bench.trainer = JumpTrainer()
    bench.model = tlm.TopModel(code=code, trainer=bench.trainer)
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(70)
    bench.deliver(70)
    bench.record(70, True, 0)
    sector = bench.sector(71, *noisy(bench))
    assert bench.model.lms_candidates(sector.start_cycle) == [0, 1]
    old, new = (bench.model.lms_result(sector, version) for version in (0, 1))
    assert (old.status, old.passes, old.iterations, old.dataword) != (new.status, new.passes, new.iterations,
                                                                      new.dataword)
    assert not bench.deliver(71, new)
    assert sector.versions == [1]
    assert bench.record(71, new.status == GOOD, 0)


def test_packet_waits_for_a_stale_update(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(72)
    bench.deliver(72)
    bench.record(72, True, 0)
    bench.write(tlm.LMS_CTRL, 0x01)
    sector = bench.sector(73)
    assert bench.model.lms_candidates(sector.start_cycle) is None
    result = bench.model.lms_result(sector, 0)
    user = tlm.make_tuser(73, result.status, 0, result.passes, result.iterations, result.unsat)
    beats = [int.from_bytes(result.dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
    first = bench.step()
    assert not bench.model.packet(tlm.Packet(beats, [user] * tlm.OUT_BEATS, [tlm.KEEP_ALL] * tlm.OUT_BEATS,
                                             list(range(first, first + tlm.OUT_BEATS))))
    bench.cycle = first + tlm.OUT_BEATS
    assert bench.model.lms_waiting

    # a read now cannot tell the stale update from the new one, the shadow's version can
    assert not bench.status(1)
    assert bench.model.lms_waiting
    assert not bench.record(73, True, 1)
    assert not bench.model.lms_waiting and sector.versions == [1]
    assert bench.model.lms_updates[0].outcome == "landed"
    assert bench.model.lms_updates[1].version == 2
    assert not bench.status(2)
    assert not bench.model.finish()


def test_apply_after_disable_copies_landed_reader(bench):
    bench.write(tlm.LMS_CTRL, 0x01)
    bench.sector(80)
    bench.deliver(80)
    bench.record(80, True, 0)
    assert not bench.status(1)
    bench.write(tlm.LMS_CTRL, 0x02)
    staged = ParamSet(np=[[2, 3]] * 8)
    for index, value in enumerate(staged.to_regs()):
        bench.write(tlm.STAGING_NORMAL + 4 * index, value)
    bench.write(tlm.APPLY, 1)
    assert bench.predictors(0) == regs_of([(2, 3)] * 8)
