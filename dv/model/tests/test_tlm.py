import numpy as np
import pytest

from mtmodel import tlm
from mtmodel.params import RESET_READER1_REGS, ParamSet
from mtmodel.sector import FAILED, run_sector

N = 36864


class Bench:
    # drives the model's entry points the way the top-level testbench does
    def __init__(self, code):
        self.model = tlm.TopModel(code=code)
        self.cycle = 10

    def step(self, cycles=2):
        self.cycle += cycles
        return self.cycle

    def write(self, addr, value, slverr=False):
        found = self.model.apb(self.step(), addr, True, value, 0, slverr)
        assert not found, found

    def read(self, addr, rdata, slverr=False):
        return self.model.apb(self.step(), addr, False, 0, rdata, slverr)

    def value(self, addr):
        return self.model.read_value(addr)

    def sector(self, tag, samples, erased, samples1=None, erased1=None, hold=False):
        self.write(tlm.JOB_PUSH, tag | (int(hold) << 9))
        self.step(20)
        data, flags = tlm.pack_beats(samples, erased, samples1, erased1)
        for index, (word, user) in enumerate(zip(data, flags)):
            start = 1 << 8 if index == 0 else 0
            self.model.beat(self.step(1), word, user | start, tag, index == len(data) - 1)
        return self.model.expected[tag]

    def deliver(self, tag):
        sector = self.model.expected[tag]
        user = self.model.expected_tuser(sector)
        dataword = self.model.result(sector).dataword
        beats = [int.from_bytes(dataword[16 * i:16 * (i + 1)], "little") for i in range(tlm.OUT_BEATS)]
        first = self.step()
        packet = tlm.Packet(beats, [user] * tlm.OUT_BEATS, [tlm.KEEP_ALL] * tlm.OUT_BEATS,
                            list(range(first, first + tlm.OUT_BEATS)))
        self.cycle = first + tlm.OUT_BEATS
        found = self.model.packet(packet)
        assert not found, found


@pytest.fixture
def bench(code):
    return Bench(code)


def _noiseless(bits, taps):
    x = 1 - 2 * np.asarray(bits, dtype=np.int64)
    return np.clip(np.convolve(x, np.array(taps, dtype=np.int64))[:N], -32, 31)


def test_new_register_map(bench):
    assert tlm.register_access(tlm.CAPS) == tlm.RO
    assert tlm.register_access(tlm.EW_READERS) == tlm.RW
    for base, access in ((0x200, tlm.RW), (0x220, tlm.RW), (0x240, tlm.RO), (0x260, tlm.RO)):
        assert all(tlm.register_access(base + 4 * i) == access for i in range(8))
    for addr in (0x020, 0x03C, 0x0C4, 0x134, 0x13C, 0x170, 0x180, 0x1FC, 0x280, 0x2FC, 0x350, 0xFFC, 0x202):
        assert tlm.register_access(addr) is None

    assert bench.value(tlm.ID) == 0x4D540100
    assert bench.value(tlm.CAPS) == 0x12
    assert not bench.read(tlm.CAPS, 0x12)
    assert bench.read(tlm.CAPS, 2)
    assert bench.read(tlm.CAPS, 0)
    assert bench.value(tlm.EW_READERS) == 0
    for base in (0x200, 0x220, 0x240, 0x260):
        assert [bench.value(base + 4 * i) for i in range(8)] == list(RESET_READER1_REGS)

    # writable fields only, and the active blocks are read-only
    bench.write(tlm.EW_READERS, 0xFFFFFFFF)
    assert bench.value(tlm.EW_READERS) == 0xF
    for index in range(8):
        bench.write(0x220 + 4 * index, 0xFFFFFFFF)
    assert [bench.value(0x220 + 4 * i) for i in range(8)] == list(tlm.READER1_MASKS)
    bench.write(0x240, 0, slverr=True)
    assert bench.model.apb(bench.step(), 0x260, True, 0, 0, False)


def test_clock_ctrl_register(bench, code):
    assert tlm.register_access(tlm.CLOCK_CTRL) == tlm.RW
    assert tlm.register_access(tlm.CLOCK_CTRL + 0xC) is None
    assert bench.value(tlm.CLOCK_CTRL) == 0
    assert not bench.read(tlm.CLOCK_CTRL, 0)
    assert bench.read(tlm.CLOCK_CTRL, 1)

    # ENGINE_CLOCKS_ON alone, the reserved bits read zero
    bench.write(tlm.CLOCK_CTRL, 0xFFFFFFFF)
    assert bench.value(tlm.CLOCK_CTRL) == 1
    assert not bench.read(tlm.CLOCK_CTRL, 1)
    assert bench.read(tlm.CLOCK_CTRL, 0x80000001)
    assert bench.read(tlm.CLOCK_CTRL, 0)
    bench.write(tlm.CLOCK_CTRL, 0xFFFFFFFE)
    assert bench.value(tlm.CLOCK_CTRL) == 0

    # outside the parameter sets, so APPLY leaves it alone, and reset clears it
    bench.write(tlm.CLOCK_CTRL, 1)
    bench.write(tlm.APPLY, 3)
    assert bench.value(tlm.CLOCK_CTRL) == 1
    assert all(bench.value(tlm.STAGING_NORMAL + 4 * i) == bench.value(tlm.ACTIVE_NORMAL + 4 * i) for i in range(8))
    bench.model.reset(bench.step())
    assert bench.value(tlm.CLOCK_CTRL) == 0


def test_clock_ctrl_leaves_results_alone(code):
    rng = np.random.default_rng(7)
    bits = np.zeros(N, dtype=np.uint8)
    bits[rng.choice(N, 40, replace=False)] = 1
    samples = _noiseless(bits, [8, 14, 4, -2, 1]) + rng.integers(-3, 4, N)
    erased = np.zeros(N, dtype=bool)
    outcomes = []
    for value in (0, 1, 0):
        bench = Bench(code)
        bench.write(tlm.CLOCK_CTRL, value)
        sector = bench.sector(5, samples, erased)
        outcomes.append((bench.model.expected_tuser(sector), bytes(bench.model.result(sector).dataword)))
        bench.write(tlm.CLOCK_CTRL, 1 - value)
        bench.deliver(5)
        assert bench.model.counters["GOOD"][0] + bench.model.counters["FAILED"][0] \
            + bench.model.counters["MISCORRECTED"][0] == 1
    assert outcomes[0] == outcomes[1] == outcomes[2]


def test_apply_copies_reader1_blocks(bench):
    normal = ParamSet(mode=2, taps1=[8, 14, 4, -2, 1], np1=[[1, -1]] * 8, dshift1=5)
    recovery = ParamSet(mode=1, taps1=[-8, 3, 0, 0, 0], dshift1=0)
    for index, value in enumerate(normal.reader1_regs()):
        bench.write(tlm.READER1_STAGING_NORMAL + 4 * index, value)
    for index, value in enumerate(recovery.reader1_regs()):
        bench.write(tlm.READER1_STAGING_RECOVERY + 4 * index, value)
    assert bench.value(tlm.READER1_ACTIVE_NORMAL + 0x1C) == 0

    bench.write(tlm.APPLY, 1)
    assert [bench.value(0x240 + 4 * i) for i in range(8)] == normal.reader1_regs()
    assert [bench.value(0x260 + 4 * i) for i in range(8)] == list(RESET_READER1_REGS)
    assert bench.model.active_params(bench.step()) == ParamSet.from_regs(bench.model.active[0], normal.reader1_regs())
    bench.write(tlm.APPLY, 2)
    assert [bench.value(0x260 + 4 * i) for i in range(8)] == recovery.reader1_regs()

    # mode 3 reads back as written
    bench.write(tlm.READER1_STAGING_NORMAL + 0x1C, 3)
    bench.write(tlm.APPLY, 1)
    assert bench.value(tlm.READER1_ACTIVE_NORMAL + 0x1C) == 3


def test_wide_beats_round_trip():
    rng = np.random.default_rng(70)
    samples0, samples1 = rng.integers(-32, 32, (2, N))
    erased0, erased1 = rng.integers(0, 2, (2, N)).astype(bool)
    data, flags = tlm.pack_beats(samples0, erased0, samples1, erased1)
    assert len(data) == tlm.SECTOR_BEATS
    assert max(data) < 1 << 96 and max(data) >= 1 << 95
    assert max(flags) < 1 << 17 and not any(f >> 8 & 1 for f in flags)
    for reader, (samples, erased) in enumerate(((samples0, erased0), (samples1, erased1))):
        got_samples, got_erased = tlm.unpack_beats(data, flags, reader)
        assert np.array_equal(got_samples, samples) and np.array_equal(got_erased, erased)
    assert data[0] & 0x3F == samples0[0] & 0x3F and data[0] >> 48 & 0x3F == samples1[0] & 0x3F
    assert flags[0] & 1 == erased0[0] and flags[0] >> 9 & 1 == erased1[0]
    low, low_flags = tlm.pack_beats(samples0, erased0)
    assert low == [d & ((1 << 48) - 1) for d in data] and low_flags == [f & 0xFF for f in flags]


def test_reader0_mode_ignores_random_reader1_lanes(bench, code):
    rng = np.random.default_rng(71)
    codeword, dataword = code.encode_payload(rng.bytes(4220))
    p = ParamSet.reset()
    samples = np.clip(_noiseless(codeword, p.taps) + rng.integers(-6, 7, N), -32, 31)
    erased = rng.random(N) < 0.01
    sector = bench.sector(5, samples, erased, rng.integers(-32, 32, N), rng.random(N) < 0.5)
    result = bench.model.result(sector)
    alone = run_sector(samples, erased, p, keep_debug=False)
    assert (result.status, result.passes, result.iterations, result.unsat) == \
        (alone.status, alone.passes, alone.iterations, alone.unsat)
    assert result.dataword == alone.dataword == dataword


def test_shadow_keeps_mode_for_every_pass(bench, code):
    rng = np.random.default_rng(72)
    codeword, _ = code.encode_payload(rng.bytes(4220))
    samples0 = rng.integers(-32, 32, N)
    samples1 = np.clip(_noiseless(codeword, [10, 12, 2, 0, 0]) + rng.integers(-3, 4, N), -32, 31)
    erased = np.zeros(N, bool)

    # reader 1 alone decodes, reader 0 is noise
    bench.write(tlm.READER1_STAGING_NORMAL + 0x1C, 1)
    bench.write(tlm.APPLY, 1)
    sector = bench.sector(6, samples0, erased, samples1, erased)
    bench.write(tlm.READER1_STAGING_NORMAL + 0x1C, 0)
    bench.write(tlm.APPLY, 1)
    assert sector.params.mode == 1
    assert bench.model.result(sector).status == 0
    other = bench.sector(7, samples0, erased, samples1, erased)
    assert other.params.mode == 0


def test_recovery_job_captures_reader_fields(bench, code):
    rng = np.random.default_rng(73)
    codeword, dataword = code.encode_payload(rng.bytes(4220))
    clean = np.clip(_noiseless(codeword, [10, 12, 2, 0, 0]) + rng.integers(-3, 4, N), -32, 31)
    samples0 = clean.copy()
    samples0[12000:20000] = rng.integers(-32, 32, 8000)
    erased = np.zeros(N, bool)

    # one pass of one iteration in joint mode fails on reader 0's burst
    cheap = ParamSet(pass_cap=1, iter_cap=1, budget=1, mode=2)
    for index, value in enumerate(cheap.to_regs()):
        bench.write(tlm.STAGING_NORMAL + 4 * index, value)
    for index, value in enumerate(cheap.reader1_regs()):
        bench.write(tlm.READER1_STAGING_NORMAL + 4 * index, value)
    bench.write(tlm.APPLY, 1)
    bench.sector(8, samples0, erased, clean, erased, hold=True)
    assert bench.model.result(bench.model.expected[8]).status == FAILED
    bench.deliver(8)
    assert 8 in bench.model.held

    # joint recovery with reader 0 erased over the burst, then everything changes after RECOVER
    joint = ParamSet(mode=2)
    for index, value in enumerate(joint.reader1_regs()):
        bench.write(tlm.READER1_STAGING_RECOVERY + 4 * index, value)
    bench.write(tlm.APPLY, 2)
    bench.write(tlm.EW0, 12000 | (19999 << 16))
    bench.write(tlm.EW1, 100 | (200 << 16))
    bench.write(tlm.EW_CTRL, 3)
    bench.write(tlm.EW_READERS, 1 | (2 << 2))
    bench.write(tlm.RECOVER, 8 | (9 << 8))
    bench.write(tlm.READER1_STAGING_RECOVERY + 0x1C, 0)
    bench.write(tlm.APPLY, 2)
    bench.write(tlm.EW_READERS, 0)
    bench.write(tlm.EW_CTRL, 0)

    job = bench.model.expected[9]
    assert job.params.mode == 2 and job.recovery
    assert job.windows == ((12000, 19999, 1), (100, 200, 2))
    result = bench.model.result(job)
    assert result.status == 0 and result.dataword == dataword

    # the same job under the later settings would have run reader 0 alone without windows
    samples, flags = tlm.unpack_beats(job.data, job.user)
    later = ParamSet.from_regs(bench.model.active[1], bench.model.active1[1])
    assert later.mode == 0
    assert run_sector(samples, flags, later, keep_debug=False).status == FAILED
