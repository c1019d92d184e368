import pytest

from mtmodel import tlm
from mtmodel.sector import ABORTED
from test_abort_again import Bench

CODE_B_BIT = 1 << tlm.TUSER_CODE_BIT


@pytest.fixture
def bench(code):
    return Bench(code)


def push_b(bench, tag):
    bench.write(tlm.JOB_PUSH_B, tag)
    bench.step(tlm.PUSH_SETUP + 4)


def aborted_beat(bench, tag, code):
    user = tlm.make_tuser(tag, ABORTED, 1, 0, 0, 0, code)
    return bench.send([0], [user], [bench.step()])


@pytest.mark.parametrize("offset", [0, 1, tlm.ABORT_MEET])
@pytest.mark.parametrize("code", [tlm.CODE_A, tlm.CODE_B], ids=["queued_row", "bound_row"])
def test_abort_after_start_beat_in_window(bench, offset, code):
    push_b(bench, 50)
    bench.beats(50, 0, 1)
    start = bench.cycle
    bench.cycle = start + offset - 2
    bench.abort(50)
    assert bench.cycle - start == offset
    bench.beats(50, 1, tlm.SECTOR_BEATS)
    assert not aborted_beat(bench, 50, code)
    assert bench.counters()["SECTORS"] == [0, 1]


def test_abort_after_start_beat_past_window(bench):
    push_b(bench, 51)
    bench.beats(51, 0, 1)
    start = bench.cycle
    bench.cycle = start + tlm.ABORT_MEET - 1
    bench.abort(51)
    assert bench.cycle - start == tlm.ABORT_MEET + 1
    bench.beats(51, 1, tlm.SECTOR_BEATS)
    assert bench.counters()["SECTORS"] == [1, 1]
    found = aborted_beat(bench, 51, tlm.CODE_A)
    assert len(found) == 1 and "code A, expected B" in found[0]


@pytest.mark.parametrize("code", [tlm.CODE_A, tlm.CODE_B], ids=["queued_row", "bound_row"])
def test_start_beat_after_abort_in_window(bench, code):
    push_b(bench, 52)
    access = bench.abort(52)
    bench.step(tlm.ABORT_MEET - 1)
    assert bench.cycle + 1 - access == tlm.ABORT_MEET
    bench.beats(52, 0, tlm.SECTOR_BEATS)
    assert not aborted_beat(bench, 52, code)
    assert bench.counters()["SECTORS"] == [0, 1]
    assert bench.counters()["UNKNOWN"] == [0, 0]


def test_start_beat_after_abort_past_window(bench):
    push_b(bench, 53)
    access = bench.abort(53)
    bench.step(tlm.ABORT_MEET)
    assert bench.cycle + 1 - access == tlm.ABORT_MEET + 1
    bench.beats(53, 0, tlm.SECTOR_BEATS)
    assert bench.counters()["SECTORS"] == [0, 0]
    assert bench.counters()["UNKNOWN"] == [0, 0]
    found = aborted_beat(bench, 53, tlm.CODE_B)
    assert len(found) == 1 and "code B, expected A" in found[0]


def cut_after_completion(bench, tag, offer):
    """ABORT of a decoded sector whose first beat is offered offer edges after the access edge, then cut."""
    bench.sector(tag)
    beats, user = bench.data_beats(tag)
    access = bench.abort(tag)
    cut = (user & ~0x700) | ABORTED << 8
    cycles = [access + offer, access + offer + 1]
    bench.model.packet_started(cycles[0], tag)
    return bench.send(beats[:1] + [0], [user, cut], cycles)


def test_cut_meeting_completion_in_window(bench):
    assert not cut_after_completion(bench, 54, tlm.ABORT_MEET)


def test_cut_meeting_completion_past_window(bench):
    found = cut_after_completion(bench, 55, tlm.ABORT_MEET + 1)
    assert len(found) == 1 and "but the packet is 2 beats" in found[0]


def whole_with_last_on_offer(bench, tag, lag):
    """ABORT with the last beat on offer, the beat then transferring lag edges after the access edge."""
    bench.sector(tag)
    beats, user = bench.data_beats(tag)
    first = bench.step()
    bench.model.packet_started(first, tag)
    bench.cycle = first + tlm.OUT_BEATS - 3
    access = bench.abort(tag)
    assert access == first + tlm.OUT_BEATS - 1
    cycles = list(range(first, access)) + [access + lag]
    offers = cycles[:-1] + [access]
    bench.cycle = cycles[-1]
    return bench.model.packet(tlm.Packet(beats, [user] * tlm.OUT_BEATS, [tlm.KEEP_ALL] * tlm.OUT_BEATS, cycles, offers))


@pytest.mark.parametrize("lag", [0, tlm.ABORT_MEET])
def test_whole_packet_meeting_abort_leaves_unknown_free(bench, lag):
    assert not whole_with_last_on_offer(bench, 56, lag)
    assert bench.model.irq_maybe & tlm.IRQ_ABORT_UNKNOWN


def test_whole_packet_past_window_keeps_unknown_clear(bench):
    assert not whole_with_last_on_offer(bench, 57, tlm.ABORT_MEET + 1)
    assert not bench.model.irq_maybe & tlm.IRQ_ABORT_UNKNOWN
    assert not bench.unknown()


def test_push_after_release_is_exact(bench):
    bench.sector(58, hold=True)
    beats, user = bench.data_beats(58)
    first = bench.step()
    assert not bench.send(beats, [user] * tlm.OUT_BEATS, range(first, first + tlm.OUT_BEATS))
    bench.step(tlm.TAG_FREE_DELAY + 4)
    bench.write(tlm.RELEASE, 58)
    assert bench.model.tag_in_use(58, bench.cycle + 2) is False
    found = bench.model.apb(bench.step(2), tlm.JOB_PUSH, True, 58, 0, True)
    assert len(found) == 1 and "PSLVERR 1, expected 0" in found[0]


def test_push_meeting_start_beat_of_reserved_tag(bench):
    bench.push(59)
    bench.abort(59)
    assert not bench.status_only(59)
    bench.step(tlm.PUSH_SETUP)
    bench.beats(59, 0, 1)
    start = bench.cycle
    assert bench.model.tag_in_use(59, start + tlm.PUSH_SETUP) is None
    assert bench.model.tag_in_use(59, start + tlm.PUSH_SETUP + 1) is False
