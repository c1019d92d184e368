import numpy as np
import pytest

from mtmodel import tlm
from mtmodel.params import ParamSet
from mtmodel.sector import ABORTED, FAILED

N = 36864


class Bench:
    # drives the model the way the top-level testbench does, one cycle a step
    def __init__(self, code):
        self.model = tlm.TopModel(code=code)
        self.cycle = 10
        rng = np.random.default_rng(91)
        self.data, self.user = tlm.pack_beats(rng.integers(-32, 32, N), np.zeros(N, bool))

        # one pass of one iteration keeps the decoding short, and noise fails it
        cheap = ParamSet(pass_cap=1, iter_cap=1, budget=1)
        for index, value in enumerate(cheap.to_regs()):
            self.write(tlm.STAGING_NORMAL + 4 * index, value)
        self.write(tlm.APPLY, 1)

    def step(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, addr, value, slverr=False):
        found = self.model.apb(self.step(2), addr, True, value, 0, slverr)
        assert not found, found
        return self.cycle

    def abort(self, tag):
        return self.write(tlm.ABORT, tag)

    def push(self, tag, hold=False):
        self.write(tlm.JOB_PUSH, tag | int(hold) << 9)
        self.step(tlm.PUSH_SETUP + 4)

    def beats(self, tag, first, last):
        for index in range(first, last):
            start = 1 << tlm.START_BIT if index == 0 else 0
            self.model.beat(self.step(), self.data[index], self.user[index] | start, tag,
                            index == tlm.SECTOR_BEATS - 1)

    def sector(self, tag, hold=False):
        self.push(tag, hold)
        self.beats(tag, 0, tlm.SECTOR_BEATS)
        self.step(10)

    def send(self, data, user, cycles):
        packet = tlm.Packet(list(data), list(user), [tlm.KEEP_ALL] * len(data), list(cycles))
        self.cycle = max(self.cycle, cycles[-1])
        return self.model.packet(packet)

    def status_only(self, tag):
        user = tlm.make_tuser(tag, ABORTED, 1, 0, 0, 0)
        return self.send([0], [user], [self.step()])

    def data_beats(self, tag):
        sector = self.model.expected[tag]
        dataword = self.model.result(sector).dataword
        beats = [int.from_bytes(dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
        return beats, self.model.expected_tuser(sector)

    def counters(self):
        return {name: list(value) for name, value in self.model.counters.items()}

    def unknown(self):
        return bool(self.model.irq_status & tlm.IRQ_ABORT_UNKNOWN)

    def clear_irq(self):
        self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)

    def first_abort(self, tag):
        self.clear_irq()
        self.abort(tag)
        assert not self.unknown(), "the first ABORT of a tag in use set ABORT_UNKNOWN"

    def second_abort(self, tag):
        """A further ABORT sets ABORT_UNKNOWN and changes no counter."""
        before = self.counters()
        self.clear_irq()
        self.abort(tag)
        assert self.unknown()
        assert self.counters() == before

    def left_once(self, tag):
        """No second packet is expected, and nothing is left waiting."""
        assert tag not in self.model.expected
        assert self.status_only(tag), "a second packet of the tag was accepted"
        self.model.errors.clear()
        assert not self.model.finish()


@pytest.fixture
def bench(code):
    return Bench(code)


def test_second_abort_while_arriving(bench):
    bench.push(20)
    bench.beats(20, 0, 100)
    bench.first_abort(20)
    bench.beats(20, 100, 200)
    bench.second_abort(20)
    bench.beats(20, 200, tlm.SECTOR_BEATS)
    bench.second_abort(20)

    assert not bench.status_only(20)
    assert bench.counters()["SECTORS"] == [1, 1]
    assert bench.counters()["ABORTED"] == [1, 1]
    assert bench.counters()["UNKNOWN"] == [0, 0]
    assert bench.counters()["FORMAT_ERROR"] == [0, 0]
    bench.second_abort(20)
    bench.left_once(20)


def test_second_abort_meeting_the_binding(bench):
    bench.push(21)
    bench.beats(21, 0, 1)
    bench.first_abort(21)
    assert bench.cycle - bench.model.expected[21].start_cycle <= tlm.ABORT_MEET
    bench.second_abort(21)
    bench.beats(21, 1, tlm.SECTOR_BEATS)

    # the binding may count the sector or not, the second ABORT changes nothing
    assert bench.counters()["SECTORS"] == [0, 1]
    assert not bench.status_only(21)
    assert bench.counters()["ABORTED"] == [1, 1]
    bench.left_once(21)


def test_second_abort_in_detector_or_decoder(bench):
    bench.sector(22)
    bench.first_abort(22)
    bench.step(30)
    bench.second_abort(22)
    bench.step(300)
    bench.second_abort(22)

    assert not bench.status_only(22)
    assert bench.counters()["ABORTED"] == [1, 1]
    assert bench.counters()["FAILED"] == [0, 0]
    bench.left_once(22)


def test_second_abort_completed_packet_not_started(bench):
    bench.sector(23)
    assert bench.model.mark_completed(23)
    bench.first_abort(23)
    bench.second_abort(23)

    assert not bench.status_only(23)
    assert bench.counters()["ABORTED"] == [1, 1]
    bench.left_once(23)


def test_second_abort_packet_in_progress(bench):
    bench.sector(24)
    beats, user = bench.data_beats(24)
    first = bench.step()
    bench.model.packet_started(first, 24)
    bench.cycle = first + 20
    bench.first_abort(24)
    bench.second_abort(24)
    abort = bench.cycle

    # 20 data beats, then the cut beat with TLAST and status ABORTED
    cut = (user & ~0x700) | ABORTED << 8
    cycles = list(range(first, first + 20)) + [abort + 2]
    assert not bench.send(beats[:20] + [beats[20]], [user] * 20 + [cut], cycles)
    assert bench.counters()["ABORTED"] == [1, 1]
    assert sum(bench.counters()[name][0] for name in ("GOOD", "FAILED", "MISCORRECTED")) == 0
    bench.second_abort(24)
    bench.left_once(24)


def test_second_abort_of_held_tag(bench):
    bench.sector(25, hold=True)
    assert bench.model.result(bench.model.expected[25]).status == FAILED
    beats, user = bench.data_beats(25)
    first = bench.step()
    assert not bench.send(beats, [user] * tlm.OUT_BEATS, range(first, first + tlm.OUT_BEATS))
    assert 25 in bench.model.held

    # the first ABORT releases the slot with no packet
    bench.first_abort(25)
    assert 25 not in bench.model.held
    bench.second_abort(25)
    bench.write(tlm.RELEASE, 25, slverr=True)
    assert bench.counters()["ABORTED"] == [0, 0]
    assert bench.counters()["FAILED"] == [1, 1]
    bench.left_once(25)


def test_second_abort_after_packet_left(bench):
    bench.sector(26)
    bench.first_abort(26)
    assert not bench.status_only(26)
    bench.step(tlm.TAG_FREE_DELAY + 10)
    bench.second_abort(26)
    assert bench.counters()["ABORTED"] == [1, 1]
    bench.left_once(26)


def test_second_abort_in_free_window(bench):
    bench.sector(27)
    bench.first_abort(27)
    assert not bench.status_only(27)
    last = bench.cycle
    bench.second_abort(27)
    assert bench.cycle - last <= tlm.TAG_FREE_DELAY
    assert bench.counters()["ABORTED"] == [1, 1]
    bench.left_once(27)


def test_second_abort_of_queued_tag(bench):
    bench.push(28)
    bench.first_abort(28)
    bench.second_abort(28)
    bench.write(tlm.JOB_PUSH, 28, slverr=True)

    assert not bench.status_only(28)
    bench.second_abort(28)
    bench.write(tlm.JOB_PUSH, 28, slverr=True)
    assert bench.counters()["ABORTED"] == [1, 1]
    bench.left_once(28)


def test_abort_meeting_last_beat_of_held_sector(bench):
    bench.sector(29, hold=True)
    beats, user = bench.data_beats(29)
    assert user >> 8 & 7 == FAILED
    first = bench.step()
    bench.model.packet_started(first, 29)

    # the ABORT takes effect with the last beat on offer, the whole FAILED packet leaves, and the
    # ABORT took the held row
    bench.cycle = first + tlm.OUT_BEATS - 5
    bench.first_abort(29)
    assert not bench.send(beats, [user] * tlm.OUT_BEATS, range(first, first + tlm.OUT_BEATS))
    assert 29 not in bench.model.held
    assert not bench.model.records[-1].held

    bench.second_abort(29)
    bench.write(tlm.RELEASE, 29, slverr=True)
    assert bench.counters()["FAILED"] == [1, 1]
    assert bench.counters()["ABORTED"] == [0, 0]
    bench.left_once(29)
    bench.step(tlm.TAG_FREE_DELAY + 10)
    bench.write(tlm.JOB_PUSH, 29)


def cut_packet(bench, tag, before, after):
    """A packet of tag with before data beats ahead of the abort edge, after data beats from it on and the cut beat.

    Every beat transfers in the cycle it is offered.
    """
    bench.sector(tag)
    beats, user = bench.data_beats(tag)
    first = bench.step()
    bench.model.packet_started(first, tag)
    bench.cycle = first + before - 4
    bench.first_abort(tag)
    assert bench.cycle == first + before
    cut = (user & ~0x700) | ABORTED << 8
    cycles = list(range(first, first + before + after + 1))
    packet = tlm.Packet(beats[:before + after] + [0], [user] * (before + after) + [cut],
                        [tlm.KEEP_ALL] * (before + after + 1), cycles, cycles)
    bench.cycle = max(bench.cycle, cycles[-1])
    return bench.model.packet(packet)


def test_cut_keeps_the_beat_on_offer(bench):
    # 104 beats before the abort edge and the 105th on offer in the cycle that ends at it
    assert not cut_packet(bench, 30, 104, 1)
    assert bench.counters()["ABORTED"] == [1, 1]
    bench.left_once(30)


@pytest.mark.parametrize("after", [2, 7])
def test_cut_past_the_beat_on_offer(bench, after):
    found = cut_packet(bench, 31, 104, after)
    assert len(found) == 1 and f"{104 + after} data beats, 104 before the abort" in found[0]


def test_cut_with_nothing_on_offer(bench):
    # the beat after the abort edge was offered only after it, so it must already be the ABORTED one
    bench.sector(33)
    beats, user = bench.data_beats(33)
    first = bench.step()
    bench.model.packet_started(first, 33)
    bench.cycle = first + 100 - 4
    bench.first_abort(33)
    abort = bench.cycle
    cut = (user & ~0x700) | ABORTED << 8
    cycles = list(range(first, first + 100)) + [abort + 3, abort + 4]
    offers = list(range(first, first + 100)) + [abort + 1, abort + 4]
    packet = tlm.Packet(beats[:101] + [0], [user] * 101 + [cut], [tlm.KEEP_ALL] * 102, cycles, offers)
    bench.cycle = cycles[-1]
    found = bench.model.packet(packet)
    assert len(found) == 1 and "101 data beats, 100 before the abort" in found[0] and "no beat on offer" in found[0]


def test_whole_packet_past_the_beat_on_offer(bench):
    bench.sector(32)
    beats, user = bench.data_beats(32)
    first = bench.step()
    bench.model.packet_started(first, 32)

    # with four beats offered after the abort edge the packet must be cut, not left whole
    bench.cycle = first + tlm.OUT_BEATS - 9
    bench.first_abort(32)
    found = bench.send(beats, [user] * tlm.OUT_BEATS, range(first, first + tlm.OUT_BEATS))
    assert len(found) == 1 and f"whole packet delivered, {tlm.OUT_BEATS - 5} beats before the abort" in found[0]
