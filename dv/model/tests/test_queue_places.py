import numpy as np
import pytest

from mtmodel import tlm
from mtmodel.sector import ABORTED

FIRST = list(range(0x40, 0x40 + tlm.QUEUE_DEPTH))
LATER = list(range(0x60, 0x70))
ABORTED_JOBS = 12
SETTLE = tlm.ABORT_STORE * tlm.TAKE_DELAY + 2


class Bench:
    # one APB access every two cycles, as in back-to-back accesses
    def __init__(self):
        self.model = tlm.TopModel()
        self.cycle = 10

    def step(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def access(self, addr, write, value, rdata=0, slverr=False):
        setup = self.step()
        return self.model.apb(self.step(), addr, write, value, rdata, slverr, setup)

    def push(self, tag, slverr=False):
        return self.access(tlm.JOB_PUSH, True, tag, slverr=slverr)

    def abort(self, tag):
        found = self.access(tlm.ABORT, True, tag)
        assert not found, found

    def status(self, queued):
        return self.access(tlm.STATUS, False, 0, rdata=queued)

    def places(self):
        return self.model.queue_places(self.cycle + 1)

    def fill_and_abort(self, count=ABORTED_JOBS, tags=FIRST):
        for tag in tags:
            assert not self.push(tag)
        for tag in tags[:count]:
            self.abort(tag)

    def leave(self, tag):
        user = tlm.make_tuser(tag, ABORTED, 1, 0, 0, 0)
        packet = tlm.Packet([0], [user], [tlm.KEEP_ALL], [self.step()])
        return self.model.packet(packet)


@pytest.fixture
def bench():
    return Bench()


def test_full_queue_shows_sixteen(bench):
    for tag in FIRST:
        assert not bench.push(tag)
    assert bench.places() == (16, 16)
    assert not bench.status(16)
    assert bench.status(15)
    assert bench.push(LATER[0])
    assert not bench.push(LATER[0], slverr=True)


def test_stalled_output_holds_seven(bench):
    bench.fill_and_abort()

    # each take may wait 16 cycles, so either count is allowed for a while
    least, most = bench.places()
    assert least == tlm.QUEUE_DEPTH - ABORTED_JOBS + ABORTED_JOBS - tlm.ABORT_STORE == 9
    assert most > least
    assert not bench.status(most)

    bench.step(SETTLE)
    assert bench.places() == (9, 9)
    assert not bench.status(9)
    assert bench.status(4)
    assert bench.status(16)

    # a push is rejected exactly when STATUS shows 16
    for index, tag in enumerate(LATER[:7]):
        assert not bench.status(9 + index)
        assert not bench.push(tag)
    assert not bench.status(16)
    found = bench.push(LATER[7])
    assert found and "queue full" in found[0]
    assert not bench.push(LATER[8], slverr=True)
    assert bench.model.irq_status & tlm.IRQ_JOB_REJECT


def test_wrongly_freed_places_are_reported(bench):
    bench.fill_and_abort()
    bench.step(SETTLE)

    # a block that frees every place at the abort
    found = bench.status(4)
    assert found and "expected queued 9" in found[0]
    for tag in LATER[:7]:
        assert not bench.push(tag)
    found = bench.push(LATER[7])
    assert found and "PSLVERR 0, expected 1" in found[0]


def test_kept_place_frees_after_a_packet_leaves(bench):
    bench.fill_and_abort()
    bench.step(SETTLE)
    assert bench.places() == (9, 9)

    assert not bench.leave(FIRST[0])
    assert bench.places() == (8, 9)
    bench.step(tlm.TAKE_DELAY)
    assert bench.places() == (8, 8)
    assert bench.status(9)
    assert not bench.status(8)

    # every packet out, every place free
    for tag in FIRST[1:ABORTED_JOBS]:
        assert not bench.leave(tag)
    bench.step(tlm.TAKE_DELAY + 1)
    assert bench.places() == (4, 4)
    assert not bench.status(4)


@pytest.mark.parametrize("count", [1, tlm.ABORT_STORE, tlm.ABORT_STORE + 1, tlm.QUEUE_DEPTH])
def test_places_kept_beyond_seven(bench, count):
    bench.fill_and_abort(count=count)
    bench.step(SETTLE)
    places = tlm.QUEUE_DEPTH - count + max(0, count - tlm.ABORT_STORE)
    assert bench.places() == (places, places)
    for tag in LATER[:tlm.QUEUE_DEPTH - places]:
        assert not bench.push(tag)
    assert bench.push(0x70)


def test_packet_on_offer_takes_a_place(bench):
    # a bound sector whose packet is on offer while m_axis is stalled
    rng = np.random.default_rng(5)
    data, user = tlm.pack_beats(rng.integers(-32, 32, 36864), np.zeros(36864, bool))
    bound = 0x30
    assert not bench.push(bound)
    bench.step(tlm.PUSH_SETUP + 4)
    for index in range(tlm.SECTOR_BEATS):
        start = 1 << tlm.START_BIT if index == 0 else 0
        bench.model.beat(bench.step(), data[index], user[index] | start, bound, index == tlm.SECTOR_BEATS - 1)
    bench.step(tlm.MEET_WINDOW + 1)
    bench.model.packet_started(bench.step(), bound)

    bench.fill_and_abort(tags=FIRST[:15])
    bench.step(SETTLE)
    live = 15 - ABORTED_JOBS
    assert bench.places() == (live + ABORTED_JOBS - (tlm.ABORT_STORE - 1),) * 2
    assert not bench.status(9)
    assert bench.status(8)


def test_open_output_flush(bench):
    bench.fill_and_abort(count=tlm.QUEUE_DEPTH)
    for tag in reversed(FIRST):
        assert not bench.leave(tag)
        bench.step(2)
    bench.step(tlm.TAKE_DELAY)
    assert bench.places() == (0, 0)
    assert not bench.status(0)
    for tag in LATER:
        assert not bench.push(tag)
    assert bench.push(0x70)
