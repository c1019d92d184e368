import sys
from pathlib import Path

import numpy as np
import pytest

from mtmodel import outer, tlm
from mtmodel.crc import crc_bytes
from mtmodel.oec import RECOVERED, RECOVERY_MISMATCH
from mtmodel.sector import ABORTED, FAILED, GOOD, SectorResult

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests" / "top"))
import outer_code  # noqa: E402

PAYLOAD = 4220


def payloads(rng, count):
    return [rng.integers(0, 256, PAYLOAD, dtype=np.uint8).tobytes() for _ in range(count)]


def sums_of(group, skip):
    sums = outer.Sums()
    for index, payload in enumerate(group):
        if index not in skip:
            sums.add(index, payload)
    return sums


# field and code

def test_tables_match_carry_less_products():
    values = np.arange(256, dtype=np.uint8)
    for constant in range(256):
        assert np.array_equal(outer.scale(constant, values), outer_code.gf_mul(values, constant)), constant
    assert outer.power(0) == 1 and outer.power(1) == 2 and outer.power(8) == 0x1D
    assert len({outer.power(i) for i in range(255)}) == 255
    for value in range(1, 256):
        assert outer.inverse(value) == outer_code.gf_inv(value)
        assert outer_code.gf_mul(value, outer.inverse(value)) == 1


@pytest.mark.parametrize("G", [1, 2, 8, 62])
@pytest.mark.parametrize("E", [1, 2])
def test_parity_both_ways(G, E):
    rng = np.random.default_rng(100 * G + E)
    data = payloads(rng, G)
    model_parity = outer.parity(data, E)
    assert outer_code.outer_check(data + model_parity, G, E)
    independent = outer_code.outer_parity(data, E)
    assert independent == model_parity

    # the other way: the independent parity gives zero sums in the model
    sums = sums_of(data + independent, ())
    assert not sums.a.any()
    assert E == 1 or not sums.b.any()

    # one byte changed anywhere breaks the group for both
    for victim in (0, G - 1, G + E - 1):
        group = data + model_parity
        broken = bytearray(group[victim])
        broken[rng.integers(PAYLOAD)] ^= 1 << int(rng.integers(8))
        group[victim] = bytes(broken)
        assert not outer_code.outer_check(group, G, E)
        sums = sums_of(group, ())
        assert sums.a.any() or sums.b.any()


def missing_sets(G, E):
    indices = range(G + E)
    sets = [(a,) for a in range(G)]
    if E == 2:
        sets += [(a, b) for a in range(G) for b in indices if b != a]
    return sets


@pytest.mark.parametrize("G,E", [(1, 1), (1, 2), (2, 1), (2, 2), (3, 2), (5, 2), (8, 1), (8, 2)])
def test_every_solve_small_groups(G, E):
    rng = np.random.default_rng(7 * G + E)
    data = payloads(rng, G)
    group = data + outer.parity(data, E)
    for missing in missing_sets(G, E):
        a = missing[0]
        b = missing[1] if len(missing) > 1 else None
        d_a, d_b = outer.solve(sums_of(group, missing), a, b)
        assert d_a == group[a], missing
        holes = [None if index in missing else payload for index, payload in enumerate(group)]
        filled = outer_code.outer_solve(holes, G, E)
        assert filled[a] == d_a
        if b is not None:
            assert d_b == group[b] == filled[b]
        if E == 2 and b is None:
            assert outer.check(sums_of(group, missing), a)


@pytest.mark.parametrize("G,E", [(62, 1), (62, 2)])
def test_solve_large_group(G, E):
    rng = np.random.default_rng(62 + E)
    data = payloads(rng, G)
    group = data + outer.parity(data, E)
    pairs = [(0,), (61,), (30,)] + ([(0, 1), (61, 63), (17, 62), (40, 3)] if E == 2 else [])
    for missing in pairs:
        b = missing[1] if len(missing) > 1 else None
        d_a, d_b = outer.solve(sums_of(group, missing), missing[0], b)
        holes = [None if index in missing else payload for index, payload in enumerate(group)]
        filled = outer_code.outer_solve(holes, G, E)
        assert d_a == group[missing[0]] == filled[missing[0]]
        if b is not None:
            assert d_b == group[b] == filled[b]


def test_check_finds_a_replaced_member():
    rng = np.random.default_rng(3)
    data = payloads(rng, 4)
    group = data + outer.parity(data, 2)
    group[2] = payloads(rng, 1)[0]
    sums = sums_of(group, (1,))
    assert not outer.check(sums, 1)
    assert not outer_code.outer_check(group, 4, 2)
    # the rebuilt payload is A alone, whatever the check says
    assert outer.solve(sums, 1)[0] == sums.a.tobytes()


# read path through the transaction model

class Bench:
    """Drives the model the way the top-level scoreboard does, with sectors bound from a known result."""

    def __init__(self, code):
        self.model = tlm.TopModel(code=code)
        self.cycle = 10
        self.seq = 0

    def step(self, cycles=2):
        self.cycle += cycles
        return self.cycle

    def write(self, addr, value, slverr=False):
        found = self.model.apb(self.step(), addr, True, value, 0, slverr)
        assert not found, found

    def read(self, addr, rdata):
        # IRQ_STATUS and the counters are compared only while nothing is in flight
        self.model.quiescent = True
        return self.model.apb(self.step(), addr, False, 0, rdata, False)

    def member(self, tag, group, index, payload, status=GOOD, hold=False):
        """A pushed member job whose sector has arrived with the given result."""
        self.write(tlm.JOB_PUSH, tlm.push_word(tag, hold=hold, group=group, index=index))
        job = self.model.queue.pop(tag)
        sector = tlm.Sector(tag, self.seq, job, None, self.step(20), state="filled", end_cycle=self.cycle,
                            completed=True)
        self.seq += 1
        dataword = payload + crc_bytes(payload)
        sector.result = SectorResult(status, 1, 3 if status else 0, 5 if status == FAILED else 0, dataword,
                                     status == GOOD)
        self.model.sectors.append(sector)
        self.model.expected[tag] = sector
        return sector

    def deliver(self, tag, cut_at=None, gap=2):
        """The packet of tag leaves; cut_at cuts it with an ABORTED beat after that many beats."""
        sector = self.model.expected[tag]
        user = self.model.expected_tuser(sector)
        dataword = sector.result.dataword
        beats = [int.from_bytes(dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
        users = [user] * tlm.OUT_BEATS
        first = self.step(gap)
        self.model.packet_started(first, tag)
        self.model.packet_first_beat(first, tag, user)
        if cut_at is not None:
            assert not self.model.apb(first + cut_at - 1, tlm.ABORT, True, tag, 0, False)
            beats = beats[:cut_at] + [0]
            users = users[:cut_at] + [user & ~0x700 | ABORTED << 8]
        cycles = list(range(first, first + len(beats)))
        self.cycle = cycles[-1]
        found = self.model.packet(tlm.Packet(beats, users, [tlm.KEEP_ALL] * len(beats), cycles))
        assert not found, found
        return beats, users

    def settle(self):
        self.step(4 * 8)
        self.model.outer.advance(self.cycle)

    def rebuilt(self, tag):
        """Delivers the rebuilt packet the model predicts and returns (status, dataword)."""
        sector = self.model.expected[tag]
        result = self.model.outer.rebuild_results()[0]
        sector.result = self.model.rebuild_result(result)
        self.deliver(tag)
        return result.status, result.dataword


@pytest.fixture
def bench(code):
    return Bench(code)


def write_group(bench, group, G, E, data, skip=(), base_tag=0, statuses=None):
    members = data + outer.parity(data, E)
    for index, payload in enumerate(members):
        status = (statuses or {}).get(index, GOOD)
        if index in skip:
            continue
        bench.member(base_tag + index, group, index, payload, status)
        bench.deliver(base_tag + index)
    bench.settle()
    return members


def test_rebuild_one_missing(bench):
    rng = np.random.default_rng(11)
    bench.write(tlm.OEC_OPEN, tlm.open_word(1, 0x1234, 4, 2))
    members = write_group(bench, 0x1234, 4, 2, payloads(rng, 4), skip=(2,))
    view = bench.model.context(1)
    assert (view.open, view.group, view.count, view.bitmap) == (True, 0x1234, 5, 0b111011)
    assert not bench.read(tlm.ctx_status(1), 0x1234 | 1 << 15 | 4 << 16 | 2 << 22 | 5 << 24)
    assert bench.read(tlm.ctx_status(1), 0x1234 | 1 << 15 | 4 << 16 | 2 << 22 | 4 << 24)
    assert not bench.read(tlm.ctx_bitmap_lo(1), 0b111011)
    assert not bench.read(tlm.ctx_bitmap_hi(1), 0)
    assert not bench.read(tlm.ctx_flags(1), 0)

    word = tlm.rebuild_word(1, 200, 2)
    assert bench.model.rebuild_outcomes(word) == {True}
    bench.write(tlm.OEC_REBUILD, word)
    assert not bench.read(tlm.OEC_STATUS, 1 | 1 << 4 | 200 << 8)
    assert not bench.read(tlm.ctx_flags(1), tlm.CTX_FROZEN)
    assert bench.model.predict_rebuild(1, 2).payload == members[2]
    status, dataword = bench.rebuilt(200)
    assert status == RECOVERED
    assert dataword == members[2] + crc_bytes(members[2])
    bench.settle()
    assert not bench.read(tlm.OEC_STATUS, 0) or not bench.read(tlm.OEC_STATUS, 1 << 4 | 200 << 8)
    assert bench.model.records[-1] == tlm.Record(200, RECOVERED, 0, 0, 0, False)
    assert bench.model.counters["RECOVERED"] == [1, 1]
    assert bench.model.counters["SECTORS"] == [0, 0]


def test_rebuild_two_missing_both_orders(bench):
    rng = np.random.default_rng(12)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 5, 3, 2))
    members = write_group(bench, 5, 3, 2, payloads(rng, 3), skip=(0, 4))
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 90, 0, 4))
    status, dataword = bench.rebuilt(90)
    assert (status, dataword[:PAYLOAD]) == (RECOVERED, members[0])
    bench.settle()
    # the parity index cannot be a
    assert bench.model.rebuild_outcomes(tlm.rebuild_word(0, 91, 4, 0)) == {False}
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 91, 4, 0), slverr=True)
    assert bench.model.last_rejection == "a < G"


def test_two_missing_data_each_way(bench):
    rng = np.random.default_rng(13)
    bench.write(tlm.OEC_OPEN, tlm.open_word(2, 77, 6, 2))
    members = write_group(bench, 77, 6, 2, payloads(rng, 6), skip=(1, 4))
    for tag, (a, b) in ((30, (1, 4)), (31, (4, 1))):
        bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(2, tag, a, b))
        status, dataword = bench.rebuilt(tag)
        assert (status, dataword[:PAYLOAD]) == (RECOVERED, members[a])
        bench.settle()


def test_mismatch(bench):
    rng = np.random.default_rng(14)
    data = payloads(rng, 4)
    members = data + outer.parity(data, 2)
    members[3] = payloads(rng, 1)[0]
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 9, 4, 2))
    for index, payload in enumerate(members):
        if index != 1:
            bench.member(index, 9, index, payload)
            bench.deliver(index)
    bench.settle()
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 40, 1))
    status, dataword = bench.rebuilt(40)
    expected = outer_code.outer_sums([bytes(PAYLOAD) if i == 1 else p for i, p in enumerate(members)])[0]
    assert status == RECOVERY_MISMATCH
    assert dataword[:PAYLOAD] == expected.tobytes()
    assert bench.model.counters["RECOVERY_MISMATCH"] == [1, 1]

    # with E = 1 there is nothing to check against
    bench.write(tlm.OEC_OPEN, tlm.open_word(1, 10, 4, 1))
    members = data + outer.parity(data, 1)
    members[3] = payloads(rng, 1)[0]
    for index, payload in enumerate(members):
        if index != 1:
            bench.member(50 + index, 10, index, payload)
            bench.deliver(50 + index)
    bench.settle()
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(1, 41, 1))
    status, _ = bench.rebuilt(41)
    assert status == RECOVERED


def test_wrong_answer_is_an_error(bench):
    rng = np.random.default_rng(15)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 1, 2, 1))
    write_group(bench, 1, 2, 1, payloads(rng, 2), skip=(0,))
    found = bench.model.apb(bench.step(), tlm.OEC_REBUILD, True, tlm.rebuild_word(0, 60, 0), 0, True)
    assert found and "OEC_REBUILD" in found[0]
    found = bench.model.apb(bench.step(), tlm.OEC_OPEN, True, tlm.open_word(0, 1, 0, 1), 0, False)
    assert found and "OEC_OPEN" in found[0]


def test_rebuilt_data_is_checked(bench):
    rng = np.random.default_rng(16)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 1, 2, 1))
    write_group(bench, 1, 2, 1, payloads(rng, 2), skip=(1,))
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 61, 1))
    sector = bench.model.expected[61]
    user = bench.model.expected_tuser(sector)
    beats = [int.from_bytes(sector.result.dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
    beats[100] ^= 1
    first = bench.step()
    bench.model.packet_started(first, 61)
    found = bench.model.packet(tlm.Packet(beats, [user] * tlm.OUT_BEATS, [tlm.KEEP_ALL] * tlm.OUT_BEATS,
                                          list(range(first, first + tlm.OUT_BEATS))))
    assert found and "beat 100" in found[0]


def open_rules():
    # (word, reason) after context 0 holds group 3 and context 1 nothing
    return [
        (tlm.open_word(1, 3, 2, 1), "same group open elsewhere"),
        (tlm.open_word(1, 4, 0, 1), "G, E"),
        (tlm.open_word(1, 4, 2, 0), "G, E"),
        (tlm.open_word(1, 4, 2, 3), "G, E"),
        (tlm.open_word(1, 4, 63, 2), "G, E"),
        (tlm.open_word(1, 4, 62, 3), "G, E"),
    ]


def test_open_rejections(bench):
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 3, 2, 1))
    for word, reason in open_rules():
        assert bench.model.open_outcomes(word) == {False}, reason
        bench.write(tlm.OEC_OPEN, word, slverr=True)
        assert bench.model.last_rejection == reason
    for word in (tlm.open_word(1, 4, 62, 2), tlm.open_word(2, 5, 63, 1), tlm.open_word(0, 3, 1, 2),
                 tlm.open_word(3, 0x7FFF, 1, 1)):
        assert bench.model.open_outcomes(word) == {True}
        bench.write(tlm.OEC_OPEN, word)
    # reopening the same context for its own group is allowed, and clears it
    assert not bench.read(tlm.ctx_status(0), 3 | 1 << 15 | 1 << 16 | 2 << 22)


def test_rebuild_rejections(bench):
    rng = np.random.default_rng(17)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 3, 4, 2))
    write_group(bench, 3, 4, 2, payloads(rng, 4), skip=(1, 2))
    bench.write(tlm.JOB_PUSH, tlm.push_word(150))
    cases = [
        (tlm.rebuild_word(1, 70, 1), "context open"),
        (tlm.rebuild_word(0, 70, 4, 1), "a < G"),
        (tlm.rebuild_word(0, 70, 0, 1), "a in bitmap"),
        (tlm.rebuild_word(0, 70, 1, 1), "b differs"),
        (tlm.rebuild_word(0, 70, 1, 6), "b < G + E"),
        (tlm.rebuild_word(0, 70, 1, 3), "b in bitmap"),
        (tlm.rebuild_word(0, 70, 1), "count"),
        (tlm.rebuild_word(0, 150, 1, 2), "tag in use"),
    ]
    for word, reason in cases:
        assert bench.model.rebuild_outcomes(word) == {False}, reason
        bench.write(tlm.OEC_REBUILD, word, slverr=True)
        assert bench.model.last_rejection == reason

    # E = 1 with b named, and a count short by one
    bench.write(tlm.OEC_OPEN, tlm.open_word(1, 8, 3, 1))
    write_group(bench, 8, 3, 1, payloads(rng, 3), skip=(0, 2), base_tag=20)
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(1, 71, 0, 2), slverr=True)
    assert bench.model.last_rejection == "E = 2"
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(1, 71, 0), slverr=True)
    assert bench.model.last_rejection == "count"

    # one rebuild at a time, and none into a context it freezes
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 72, 1, 2))
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 73, 2, 1), slverr=True)
    assert bench.model.last_rejection == "rebuild in progress"
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 11, 2, 1), slverr=True)
    assert bench.model.last_rejection == "rebuild in progress"
    bench.write(tlm.JOB_PUSH, tlm.push_word(72), slverr=True)
    bench.rebuilt(72)
    bench.settle()
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 73, 2, 1))


def test_members_not_collected(bench):
    rng = np.random.default_rng(18)
    data = payloads(rng, 3)
    members = data + outer.parity(data, 1)
    bench.write(tlm.IRQ_ENABLE, tlm.IRQ_MASK)

    # group not open: MEMBER_DROP alone
    bench.member(1, 40, 0, members[0])
    bench.deliver(1)
    bench.settle()
    assert bench.model.member_outcome(1) == {"not_open"}
    assert not bench.read(tlm.IRQ_STATUS, tlm.IRQ_RECORD | tlm.IRQ_MEMBER_DROP)
    bench.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)

    bench.write(tlm.OEC_OPEN, tlm.open_word(3, 40, 3, 1))
    for tag, index, payload, outcome in ((2, 0, members[0], "collected"), (3, 0, members[0], "duplicate"),
                                         (4, 5, members[1], "out_of_range")):
        bench.member(tag, 40, index, payload)
        bench.deliver(tag)
        bench.settle()
        assert bench.model.member_outcome(tag) == {outcome}
    assert not bench.read(tlm.ctx_flags(3), tlm.CTX_NOT_COLLECTED)
    assert not bench.read(tlm.IRQ_STATUS, tlm.IRQ_RECORD | tlm.IRQ_MEMBER_DROP)
    assert bench.read(tlm.IRQ_STATUS, tlm.IRQ_RECORD)

    # a member of another status is ignored
    bench.member(5, 40, 1, members[1], status=FAILED)
    bench.deliver(5)
    bench.settle()
    assert bench.model.member_outcome(5) == {"ignored"}
    assert bench.model.context(3).count == 1

    # frozen by a rebuild: a re-decoded member of the index being rebuilt is not collected
    for tag, index in ((6, 1), (7, 3)):
        bench.member(tag, 40, index, members[index])
        bench.deliver(tag)
    bench.settle()
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(3, 80, 2))
    bench.member(8, 40, 2, members[2])
    bench.deliver(8)
    assert bench.model.member_outcome(8) == {"frozen"}
    status, dataword = bench.rebuilt(80)
    assert (status, dataword[:PAYLOAD]) == (RECOVERED, members[2])
    assert bench.model.counters["ABORTED"] == [0, 0]


def test_broken_by_an_abort(bench):
    rng = np.random.default_rng(19)
    data = payloads(rng, 2)
    members = data + outer.parity(data, 1)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 2, 2, 1))
    bench.member(1, 2, 0, members[0])
    bench.deliver(1, cut_at=40)
    bench.settle()
    assert bench.model.member_outcome(1) == {"broken"}
    assert not bench.read(tlm.ctx_flags(0), tlm.CTX_BROKEN)
    assert not bench.read(tlm.IRQ_STATUS, tlm.IRQ_RECORD | tlm.IRQ_GROUP_BROKEN)
    bench.member(2, 2, 1, members[1])
    bench.deliver(2)
    bench.settle()
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 60, 0), slverr=True)
    assert bench.model.last_rejection == "not broken"

    # opening the context again clears it
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 2, 2, 1))
    assert not bench.read(tlm.ctx_flags(0), 0)
    assert not bench.read(tlm.ctx_bitmap_lo(0), 0)


def test_recovery_keeps_membership(bench):
    rng = np.random.default_rng(20)
    data = payloads(rng, 2)
    members = data + outer.parity(data, 1)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 6, 2, 1))
    sector = bench.member(1, 6, 1, members[1], status=FAILED, hold=True)
    bench.deliver(1)
    assert 1 in bench.model.held
    bench.write(tlm.RECOVER, 1 | 9 << 8)
    recovery = bench.model.expected[9]
    assert recovery.job.member == (6, 1)
    recovery.result = SectorResult(GOOD, 1, 0, 0, sector.result.dataword, True)
    bench.deliver(9)
    bench.settle()
    assert bench.model.member_outcome(9) == {"collected"}
    assert bench.model.context(0).bitmap == 0b10


@pytest.mark.parametrize("when", ["before_offer", "in_packet"])
def test_kill(bench, when):
    rng = np.random.default_rng(21)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 6, 2, 2))
    write_group(bench, 6, 2, 2, payloads(rng, 2), skip=(0,))
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 33, 0))
    sector = bench.model.expected[33]
    result = bench.model.outer.rebuild_results()[0]
    sector.result = bench.model.rebuild_result(result)
    if when == "before_offer":
        bench.step(40)
        bench.write(tlm.ABORT, 33)
        first = bench.step()
        bench.model.packet_started(first, 33)
        found = bench.model.packet(tlm.Packet([0], [tlm.make_tuser(33, ABORTED, 1, 0, 0, 0)], [tlm.KEEP_ALL],
                                              [first]))
    else:
        bench.step(40)
        beats, users = bench.deliver(33, cut_at=10)
        found = []
    assert not found, found
    # a second ABORT is unknown, the next rebuild is taken
    assert bench.model.records[-1].status == ABORTED
    assert bench.model.counters["ABORTED"][0] == 1
    bench.write(tlm.ABORT, 33)
    assert bench.model.irq_status & tlm.IRQ_ABORT_UNKNOWN
    bench.settle()
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 34, 0))
    assert bench.rebuilt(34)[0] == RECOVERED


def test_kill_before_offer_rejects_a_data_packet(bench):
    rng = np.random.default_rng(22)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 6, 1, 1))
    write_group(bench, 6, 1, 1, payloads(rng, 1), skip=(0,))
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(0, 33, 0))
    bench.step(40)
    bench.write(tlm.ABORT, 33)
    bench.step(100)
    sector = bench.model.expected[33]
    user = bench.model.expected_tuser(sector)
    beats = [int.from_bytes(sector.result.dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
    first = bench.step()
    bench.model.packet_started(first, 33)
    found = bench.model.packet(tlm.Packet(beats, [user] * tlm.OUT_BEATS, [tlm.KEEP_ALL] * tlm.OUT_BEATS,
                                          list(range(first, first + tlm.OUT_BEATS))))
    assert found


def test_open_meeting_a_first_beat(bench):
    rng = np.random.default_rng(23)
    data = payloads(rng, 2)
    members = data + outer.parity(data, 1)

    # the first beat three cycles before the open of its group: either outcome, decided by a later read
    for collected in (True, False):
        model = tlm.TopModel(code=bench.model.code)
        bench.model = model
        bench.member(1, 12, 0, members[0])
        first = bench.step()
        model.packet_started(first, 1)
        model.packet_first_beat(first, 1, model.expected_tuser(model.expected[1]))
        assert not model.apb(first + 3, tlm.OEC_OPEN, True, tlm.open_word(0, 12, 2, 1), 0, False)
        bench.cycle = first + 3
        bench.deliver(1, gap=300)
        bench.settle()
        assert bench.model.member_outcome(1) == {"collected", "not_open"}
        assert not bench.read(tlm.ctx_bitmap_lo(0), 1 if collected else 0)
        assert bench.model.member_outcome(1) == {"collected" if collected else "not_open"}
        assert bench.read(tlm.ctx_bitmap_lo(0), 0 if collected else 1)

    # forty cycles later the open comes after the first beat, so the packet is not collected
    bench.model = tlm.TopModel(code=bench.model.code)
    bench.member(2, 12, 0, members[0])
    bench.deliver(2)
    bench.step(40)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 12, 2, 1))
    bench.settle()
    assert bench.model.member_outcome(2) == {"not_open"}
    assert bench.read(tlm.ctx_bitmap_lo(0), 1)


def test_rebuild_meeting_a_first_beat(bench):
    rng = np.random.default_rng(24)
    data = payloads(rng, 2)
    members = data + outer.parity(data, 1)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 12, 2, 1))
    for index in (0, 2):
        bench.member(index, 12, index, members[index])
        bench.deliver(index)
    bench.settle()

    # the missing member, decoded after all, two cycles before the command: either order
    bench.member(5, 12, 1, members[1])
    first = bench.step()
    bench.model.packet_started(first, 5)
    bench.model.packet_first_beat(first, 5, bench.model.expected_tuser(bench.model.expected[5]))
    word = tlm.rebuild_word(0, 81, 1)
    assert bench.model.rebuild_outcomes(word, first + 3) == {True, False}
    assert not bench.model.apb(first + 3, tlm.OEC_REBUILD, True, word, 0, False)


def test_reset_closes_everything(bench):
    rng = np.random.default_rng(25)
    bench.write(tlm.OEC_OPEN, tlm.open_word(2, 12, 1, 1))
    write_group(bench, 12, 1, 1, payloads(rng, 1), skip=(0,))
    bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(2, 81, 0))
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(3, 1))
    bench.model.reset(bench.step())
    assert not bench.read(tlm.ctx_status(2), 0)
    assert not bench.read(tlm.OEC_STATUS, 0)
    assert bench.model.read_value(tlm.ENC_GROUP) == 0
    assert 81 not in bench.model.expected


def test_register_map():
    assert tlm.register_access(tlm.ENC_GROUP) == tlm.RW
    assert tlm.register_access(tlm.OEC_OPEN) == tlm.WO
    assert tlm.register_access(tlm.OEC_REBUILD) == tlm.WO
    assert tlm.register_access(tlm.OEC_STATUS) == tlm.RO
    for context in range(4):
        for addr in (tlm.ctx_status(context), tlm.ctx_flags(context), tlm.ctx_bitmap_lo(context),
                     tlm.ctx_bitmap_hi(context)):
            assert tlm.register_access(addr) == tlm.RO
    assert tlm.register_access(0x168) == tlm.register_access(0x16C) == tlm.RO
    for addr in (0x2FC, 0x350, 0x170, 0x178):
        assert tlm.register_access(addr) is None
    assert tlm.COUNTER_NAMES[10:] == ("RECOVERED", "RECOVERY_MISMATCH")
    assert tlm.push_word(5, group=0x7FFF, index=63) == 5 | 1 << 10 | 63 << 11 | 0x7FFF << 17


# encoder group mode

class EncoderBench:
    def __init__(self, code):
        self.model = tlm.TopModel(code=code)
        self.cycle = 10
        self.rng = np.random.default_rng(31)

    def write(self, word, slverr=False):
        self.cycle += 2
        found = self.model.apb(self.cycle, tlm.ENC_GROUP, True, word, 0, slverr)
        self.cycle += 10
        return found

    def payload(self, beats=tlm.ENC_PAYLOAD_BEATS):
        payload = self.rng.integers(0, 256, PAYLOAD, dtype=np.uint8).tobytes()
        data = payload + bytes(4)
        words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(tlm.ENC_PAYLOAD_BEATS)]
        words = words[:beats]
        for index, word in enumerate(words):
            self.cycle += 1
            last = index == len(words) - 1
            keep = tlm.ENC_LAST_KEEP if last and beats == tlm.ENC_PAYLOAD_BEATS else tlm.ENC_KEEP_ALL
            assert not self.model.enc_beat(self.cycle, word, keep, int(last))
        return payload

    def drain(self):
        """Every expected codeword leaves as the model predicts; returns [(payload, tuser)]."""
        out = []
        for data, user in self.model.enc_pending():
            words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(tlm.ENC_CODEWORD_BEATS)]
            cycles = list(range(self.cycle + 1, self.cycle + 1 + len(words)))
            self.cycle = cycles[-1]
            found = self.model.enc_codeword(tlm.Codeword(words, [tlm.ENC_KEEP_ALL] * len(words), cycles,
                                                         [user] * len(words)))
            assert not found, found
            out.append((data[:PAYLOAD], user))
        return out


@pytest.mark.parametrize("G,E", [(1, 1), (1, 2), (3, 2), (4, 1)])
def test_encoder_groups(code, G, E):
    bench = EncoderBench(code)
    assert not bench.write(tlm.enc_group_word(G, E))
    assert bench.model.read_value(tlm.ENC_GROUP) == tlm.enc_group_word(G, E)
    written = []
    out = []
    for _ in range(2):
        written += [bench.payload() for _ in range(G)]
        out += bench.drain()
    assert [user for _, user in out] == ([0] * G + [1] * (E - 1) + [3]) * 2
    for group in range(2):
        members = [payload for payload, _ in out[group * (G + E):(group + 1) * (G + E)]]
        assert members[:G] == written[group * G:(group + 1) * G]
        assert outer_code.outer_check(members, G, E)


def test_encoder_length_error_does_not_count(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(2, 1))
    first = bench.payload()
    bench.payload(beats=100)
    second = bench.payload()
    out = bench.drain()
    assert [user for _, user in out] == [0, 0, 3]
    assert outer_code.outer_check([first, second, out[2][0]], 2, 1)
    assert bench.model.irq_status & tlm.IRQ_ENC_ERROR


def test_encoder_write_drops_a_partial_group(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(3, 1))
    bench.payload()
    bench.payload()
    # between payloads: the partial group is dropped, the next payload is index 0
    bench.write(tlm.enc_group_word(2, 2))
    data = [bench.payload(), bench.payload()]
    out = bench.drain()
    assert [user for _, user in out] == [0, 0, 0, 0, 1, 3]
    assert outer_code.outer_check(data + [out[4][0], out[5][0]], 2, 2)


def test_encoder_write_after_the_last_data_payload(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(2, 2))
    data = [bench.payload(), bench.payload()]
    bench.write(tlm.enc_group_word(0, 0, enable=False))
    out = bench.drain()
    plain = bench.payload()
    out += bench.drain()
    assert [user for _, user in out] == [0, 0, 1, 3, 0]
    assert out[4][0] == plain
    assert outer_code.outer_check(data + [out[2][0], out[3][0]], 2, 2)


def test_encoder_write_mid_payload_waits_for_its_tlast(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(2, 1))
    bench.payload()
    # the write lands while the second payload is half taken, so that payload still completes the group
    payload = bench.rng.integers(0, 256, PAYLOAD, dtype=np.uint8).tobytes() + bytes(4)
    words = [int.from_bytes(payload[8 * i:8 * i + 8], "little") for i in range(tlm.ENC_PAYLOAD_BEATS)]
    for index, word in enumerate(words):
        bench.cycle += 1
        if index == 200:
            bench.cycle += 1
            assert not bench.model.apb(bench.cycle, tlm.ENC_GROUP, True, tlm.enc_group_word(1, 1), 0, False)
        last = index == len(words) - 1
        bench.model.enc_beat(bench.cycle, word, tlm.ENC_LAST_KEEP if last else tlm.ENC_KEEP_ALL, int(last))
    out = bench.drain()
    bench.payload()
    out += bench.drain()
    assert [user for _, user in out] == [0, 0, 3, 0, 3]


def test_encoder_rejections(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(5, 2))
    for word in (tlm.enc_group_word(0, 1), tlm.enc_group_word(4, 0), tlm.enc_group_word(4, 3),
                 tlm.enc_group_word(63, 2), tlm.enc_group_word(62, 3)):
        assert bench.model.enc_group_outcomes(word) == {False}
        assert not bench.write(word, slverr=True)
    assert bench.model.read_value(tlm.ENC_GROUP) == tlm.enc_group_word(5, 2)
    assert bench.write(tlm.enc_group_word(0, 1), slverr=False)
    # ENABLE clear takes any fields, and only the named bits (CODE in bit 24) read back
    assert not bench.write(0xFFFEFFFF)
    assert bench.model.read_value(tlm.ENC_GROUP) == 0x100033F
    assert not bench.write(tlm.enc_group_word(62, 2))
    assert not bench.write(tlm.enc_group_word(63, 1))


def test_encoder_input_held_for_parity(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(1, 1))
    bench.payload()
    bench.cycle += 1
    found = bench.model.enc_beat(bench.cycle, 0, tlm.ENC_KEEP_ALL, 0)
    assert found and "parity" in found[0]


def test_wrong_sideband_is_an_error(code):
    bench = EncoderBench(code)
    bench.write(tlm.enc_group_word(1, 1))
    bench.payload()
    data, user = bench.model.enc_pending()[0]
    words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(tlm.ENC_CODEWORD_BEATS)]
    found = bench.model.enc_codeword(tlm.Codeword(words, [tlm.ENC_KEEP_ALL] * len(words),
                                                  list(range(len(words))), [1] * len(words)))
    assert found and "m_axis_enc_tuser" in found[0]


def test_rebuild_meeting_a_last_beat(bench):
    rng = np.random.default_rng(26)
    data = payloads(rng, 2)
    members = data + outer.parity(data, 1)
    for accepted in (True, False):
        bench.model = tlm.TopModel(code=bench.model.code)
        bench.write(tlm.OEC_OPEN, tlm.open_word(0, 12, 2, 1))
        bench.member(0, 12, 0, members[0])
        bench.deliver(0)
        bench.settle()
        bench.member(2, 12, 2, members[2])
        bench.deliver(2)
        last = bench.cycle
        word = tlm.rebuild_word(0, 81, 1)
        assert bench.model.rebuild_outcomes(word, last + 3) == {True, False}
        assert not bench.model.apb(last + 1, tlm.CTX_BASE + 8, False, 0, 0b001, False)
        found = bench.model.apb(last + 3, tlm.OEC_REBUILD, True, word, 0, not accepted)
        assert not found, found
        bench.cycle = last + 3
        if accepted:
            assert bench.rebuilt(81) == (RECOVERED, members[1] + crc_bytes(members[1]))
        # long after the last beat the bit is set for every reader
        bench.settle()
        assert not bench.read(tlm.ctx_bitmap_lo(0), 0b101)
        assert bench.read(tlm.ctx_bitmap_lo(0), 0b001)


def test_unexplained_rejection_is_reported(bench):
    rng = np.random.default_rng(27)
    data = payloads(rng, 2)
    members = data + outer.parity(data, 1)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 12, 2, 1))
    for index in (0, 2):
        bench.member(index, 12, index, members[index])
        bench.deliver(index)
    bench.settle()

    # a member still queued could explain a rejection, if its first beat came within the window
    bench.write(tlm.JOB_PUSH, tlm.push_word(9, group=12, index=1))
    word = tlm.rebuild_word(0, 81, 1)
    assert bench.model.rebuild_outcomes(word) == {True, False}
    bench.write(tlm.OEC_REBUILD, word, slverr=True)
    bench.step(40)
    found = bench.model.outer.advance(bench.cycle)
    assert found and "rejected" in found[0]


def test_code_b_group_sums():
    rng = np.random.default_rng(34)
    data = [rng.integers(0, 256, 4124, dtype=np.uint8).tobytes() for _ in range(5)]
    first, second = outer.parity(data, 2)
    assert len(first) == len(second) == 4124
    group = [np.frombuffer(p, dtype=np.uint8) for p in data + [first, second]]
    total = np.zeros(4124, dtype=np.uint8)
    weighted = np.zeros(4124, dtype=np.uint8)
    for index, payload in enumerate(group):
        total ^= payload
        weighted ^= outer.scale(outer.power(index), payload)
    assert not total.any() and not weighted.any()
    with pytest.raises(ValueError):
        outer.parity(data[:2] + [bytes(4220)], 1)
