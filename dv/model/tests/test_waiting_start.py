import numpy as np
import pytest

from mtmodel import tlm
from mtmodel.sector import ABORTED

N = 36864
TAG = 0xA8

# cycles between the accepted start beat and the late push or ABORT
LATE = 200


class Bench:
    # drives the model the way the top-level testbench does, one cycle a step
    def __init__(self):
        self.model = tlm.TopModel()
        self.cycle = 10
        rng = np.random.default_rng(40)
        self.data, self.user = tlm.pack_beats(rng.integers(-32, 32, N), np.zeros(N, bool))

    def step(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, addr, value):
        found = self.model.apb(self.step(2), addr, True, value, 0, False)
        assert not found, found

    def start_beat(self, tag):
        self.model.beat(self.step(), self.data[0], self.user[0] | 1 << tlm.START_BIT, tag, False)

    def status_only(self, tag, code):
        user = tlm.make_tuser(tag, ABORTED, 1, 0, 0, 0, code)
        return self.model.packet(tlm.Packet([0], [user], [tlm.KEEP_ALL], [self.step()]))


@pytest.fixture
def bench():
    return Bench()


@pytest.mark.parametrize("code", [tlm.CODE_A, tlm.CODE_B])
def test_push_after_the_start_beat_waits_for_a_later_sector(bench, code):
    bench.start_beat(TAG)
    assert bench.model.counters["UNKNOWN"] == [1, 1]
    assert bench.model.irq_status & tlm.IRQ_UNKNOWN_TAG

    bench.step(LATE)
    bench.write(tlm.push_address(code), TAG)
    assert TAG in bench.model.queue and TAG not in bench.model.expected

    bench.step(LATE)
    bench.start_beat(TAG)
    sector = bench.model.expected[TAG]
    assert sector.code == code
    assert bench.model.counters["SECTORS"] == [1, 1]
    assert bench.model.counters["UNKNOWN"] == [1, 1]


@pytest.mark.parametrize("code", [tlm.CODE_A, tlm.CODE_B])
def test_abort_of_a_waiting_start_beat_counts_the_sector(bench, code):
    bench.write(tlm.push_address(code), TAG)
    bench.step(tlm.PUSH_SETUP + 4)
    bench.start_beat(TAG)
    bench.step(LATE)
    bench.write(tlm.ABORT, TAG)
    assert bench.model.counters["SECTORS"] == [1, 1]

    # the ABORTED packet carries the job's code
    assert not bench.status_only(TAG, code)
    assert bench.model.counters["ABORTED"] == [1, 1]
    assert bench.model.tag_in_use(TAG, bench.cycle + tlm.TAG_FREE_DELAY + 1) is False


def test_abort_of_a_waiting_code_b_start_beat_needs_code_b(bench):
    bench.write(tlm.JOB_PUSH_B, TAG)
    bench.step(tlm.PUSH_SETUP + 4)
    bench.start_beat(TAG)
    bench.step(LATE)
    bench.write(tlm.ABORT, TAG)
    found = bench.status_only(TAG, tlm.CODE_A)
    assert found and "code A, expected B" in found[0]
