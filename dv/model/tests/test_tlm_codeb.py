import numpy as np
import pytest

from mtmodel import code_tables, outer, tlm
from mtmodel.crc import crc_bytes
from mtmodel.oec import RECOVERED, WRONG_CODE
from mtmodel.params import ParamSet
from mtmodel.sector import ABORTED, FAILED, FORMAT_ERROR, GOOD, SectorResult, run_sector

N = 36864
PAYLOAD_B = 4124


class Bench:
    # drives the model the way the top-level scoreboard does, with jobs of both codes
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
        self.model.quiescent = True
        return self.model.apb(self.step(), addr, False, 0, rdata, False)

    def push(self, tag, code, slverr=False, **fields):
        self.write(tlm.push_address(code), tlm.push_word(tag, **fields), slverr)

    def sector(self, tag, code, samples, erased, hold=False, beats=tlm.SECTOR_BEATS):
        self.push(tag, code, hold=hold)
        self.step(20)
        data, flags = tlm.pack_beats(samples, erased)
        data, flags = data[:beats], flags[:beats]
        for index, (word, user) in enumerate(zip(data, flags)):
            start = 1 << 8 if index == 0 else 0
            self.model.beat(self.step(1), word, user | start, tag, index == len(data) - 1)
        return self.model.expected[tag]

    def member(self, tag, code, group, index, payload):
        """A pushed member job whose sector arrived and decoded GOOD."""
        self.push(tag, code, group=group, index=index)
        job = self.model.queue.pop(tag)
        sector = tlm.Sector(tag, self.seq, job, None, self.step(20), state="filled", end_cycle=self.cycle,
                            completed=True, code=job.code)
        self.seq += 1
        sector.result = SectorResult(GOOD, 1, 0, 0, payload + crc_bytes(payload), True)
        self.model.sectors.append(sector)
        self.model.expected[tag] = sector
        return sector

    def packet(self, tag, beats=None, user=None, member=False):
        sector = self.model.expected[tag]
        user = self.model.expected_tuser(sector) if user is None else user
        if beats is None:
            dataword = self.model.result(sector).dataword
            beats = [int.from_bytes(dataword[16 * i:16 * (i + 1)], "little") for i in range(sector.out_beats)]
        first = self.step()
        self.model.packet_started(first, tag)
        if member:
            self.model.packet_first_beat(first, tag, user)
        packet = tlm.Packet(beats, [user] * len(beats), [tlm.KEEP_ALL] * len(beats),
                            list(range(first, first + len(beats))))
        self.cycle = first + len(beats)
        return self.model.packet(packet)

    def deliver(self, tag, member=False):
        found = self.packet(tag, member=member)
        assert not found, found

    def settle(self):
        self.step(4 * 8)
        self.model.outer.advance(self.cycle)


@pytest.fixture
def bench(code):
    return Bench(code)


@pytest.fixture(scope="module")
def parity_check_b():
    # H of code B expanded from its base matrix, apart from the model's encoder
    base = np.array(code_tables.BASE_B)
    rows, cols = np.nonzero(base >= 0)
    shifts = base[rows, cols]
    lanes = np.arange(256)
    check = (rows[:, None] * 256 + lanes[None, :]).ravel()
    bit = (cols[:, None] * 256 + (lanes[None, :] + shifts[:, None]) % 256).ravel()

    class Check:
        @staticmethod
        def syndrome(bits):
            return np.bincount(check, weights=np.asarray(bits)[bit], minlength=base.shape[0] * 256).astype(np.int64) % 2

    return Check()


def random_bits(rng, count):
    return rng.integers(0, 2, count, dtype=np.uint8)


def noiseless(bits, taps=(10, 12, 2, 0, 0)):
    x = 1 - 2 * np.asarray(bits, dtype=np.int64)
    return np.clip(np.convolve(x, np.array(taps, dtype=np.int64))[:N], -32, 31)


def code_b_sector(model, rng, noise=0.0):
    """Samples of a random code-B codeword, and its payload."""
    payload = rng.integers(0, 256, PAYLOAD_B, dtype=np.uint8).tobytes()
    bits, _ = model.code_of(tlm.CODE_B).encode_payload(payload)
    samples = noiseless(bits).astype(np.float64) + noise * rng.standard_normal(N)
    return np.clip(np.round(samples), -32, 31).astype(np.int64), np.zeros(N, dtype=bool), payload


# registers

def test_register_map(bench):
    assert tlm.register_access(tlm.JOB_PUSH_B) == tlm.WO
    assert tlm.register_access(0x134) is None
    assert bench.model.read_value(tlm.CAPS) == 0x12
    assert bench.read(tlm.CAPS, 0x02)
    assert bench.read(tlm.JOB_PUSH_B, 0)

    # DEC_CTRL carries OFFSET_B in 6:4 of every set, and APPLY copies it
    for base in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY, tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY):
        assert not bench.read(base + 0x1C, 0x0A280621)
    bench.write(tlm.STAGING_NORMAL + 0x1C, 0xFFFFFFFF)
    assert not bench.read(tlm.STAGING_NORMAL + 0x1C, 0x3F3F0777)
    assert not bench.read(tlm.ACTIVE_NORMAL + 0x1C, 0x0A280621)
    bench.write(tlm.APPLY, 1)
    assert not bench.read(tlm.ACTIVE_NORMAL + 0x1C, 0x3F3F0777)
    assert not bench.read(tlm.ACTIVE_RECOVERY + 0x1C, 0x0A280621)

    # ENC_GROUP keeps CODE in bit 24 whether ENABLE is set or not
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(2, 1, enable=False, code=tlm.CODE_B))
    assert bench.model.read_value(tlm.ENC_GROUP) == 2 | 1 << 8 | 1 << 24
    bench.write(tlm.ENC_GROUP, 0xFFFFFFFF, slverr=True)
    bench.write(tlm.ENC_GROUP, 0xFFFEFFFF)
    assert bench.model.read_value(tlm.ENC_GROUP) == 0x100033F


def test_pushes_of_both_codes_share_the_queue(bench):
    bench.push(1, tlm.CODE_B)
    bench.push(2, tlm.CODE_A)
    bench.push(3, tlm.CODE_B, in_order=True, hold=True)
    assert [(job.tag, job.code, job.in_order, job.hold) for job in bench.model.queue.values()] == \
        [(1, 1, False, False), (2, 0, False, False), (3, 1, True, True)]

    # a tag in use is rejected by either register
    for code in (tlm.CODE_A, tlm.CODE_B):
        for tag in (1, 2):
            bench.push(tag, code, slverr=True)
    found = bench.model.apb(bench.step(), tlm.JOB_PUSH_B, True, 2, 0, False)
    assert found and "push B of tag 2" in found[0]
    assert bench.model.irq_status & tlm.IRQ_JOB_REJECT

    # the queue holds sixteen jobs whatever their codes
    for tag in range(4, 17):
        bench.push(tag, tag & 1)
    assert len(bench.model.queue) == 16
    bench.step(tlm.MEET_WINDOW + 1)
    bench.push(40, tlm.CODE_B, slverr=True)
    bench.push(41, tlm.CODE_A, slverr=True)


def test_queued_abort_has_code_a(bench):
    bench.push(7, tlm.CODE_B)
    bench.step(40)
    bench.write(tlm.ABORT, 7)
    sector = bench.model.expected[7]
    user = tlm.make_tuser(7, ABORTED, 1, 0, 0, 0)
    assert not bench.packet(7, beats=[0], user=user)
    assert bench.model.records[-1].code == tlm.CODE_A
    assert sector.code == tlm.CODE_A

    bench.push(8, tlm.CODE_B)
    bench.step(40)
    bench.write(tlm.ABORT, 8)
    found = bench.packet(8, beats=[0], user=user & ~0xFF | 8 | 1 << tlm.TUSER_CODE_BIT)
    assert found and "code B, expected A" in found[0]


def test_format_error_keeps_the_code(bench):
    rng = np.random.default_rng(1)
    samples = rng.integers(-32, 32, N)
    sector = bench.sector(9, tlm.CODE_B, samples, np.zeros(N, dtype=bool), beats=100)
    assert sector.state == "format"
    user = bench.model.expected_tuser(sector)
    assert user == tlm.make_tuser(9, FORMAT_ERROR, 1, 0, 0, 0, tlm.CODE_B)
    assert tlm.tuser_fields(user)["code"] == 1 and tlm.tuser_fields(user)["reserved"] == 0
    assert not bench.packet(9, beats=[0], user=user)
    record = bench.model.records[-1]
    assert record.code == tlm.CODE_B
    expected = 1 << 31 | 9 | FORMAT_ERROR << 8 | 1 << 25
    assert not bench.read(tlm.REC0, expected)
    assert bench.read(tlm.REC0, expected & ~(1 << 25))


# outer code

def test_open_code_and_context_status(bench):
    bench.write(tlm.OEC_OPEN, tlm.open_word(2, 0x55, 4, 2, code=tlm.CODE_B))
    bench.write(tlm.OEC_OPEN, tlm.open_word(1, 0x66, 3, 1))
    assert bench.model.context_code(2) == tlm.CODE_B
    assert bench.model.context_code(1) == tlm.CODE_A
    status = 0x55 | 1 << 15 | 4 << 16 | 2 << 22
    assert not bench.read(tlm.ctx_status(2), status | 1 << 31)
    assert bench.read(tlm.ctx_status(2), status)
    assert not bench.read(tlm.ctx_status(1), 0x66 | 1 << 15 | 3 << 16 | 1 << 22)

    # reopened with code A, the context reports code A
    bench.write(tlm.OEC_OPEN, tlm.open_word(2, 0x55, 4, 2))
    bench.step(16)
    assert not bench.read(tlm.ctx_status(2), status)


def test_member_of_the_other_code_is_not_collected(bench):
    rng = np.random.default_rng(2)
    bench.write(tlm.OEC_OPEN, tlm.open_word(0, 12, 2, 1, code=tlm.CODE_B))
    payload_a = rng.integers(0, 256, 4220, dtype=np.uint8).tobytes()
    bench.member(20, tlm.CODE_A, 12, 0, payload_a)
    bench.deliver(20, member=True)
    bench.settle()
    assert bench.model.member_outcome(20) == {WRONG_CODE}
    view = bench.model.context(0)
    assert (view.not_collected, view.bitmap) == (True, 0)
    assert bench.model.outer.irq_allowed() == {tlm.IRQ_MEMBER_DROP}
    assert not bench.read(tlm.ctx_flags(0), tlm.CTX_NOT_COLLECTED)

    # a member of the context's code is collected
    payload_b = rng.integers(0, 256, PAYLOAD_B, dtype=np.uint8).tobytes()
    bench.member(21, tlm.CODE_B, 12, 0, payload_b)
    bench.deliver(21, member=True)
    bench.settle()
    assert bench.model.member_outcome(21) == {"collected"}
    assert bench.model.context(0).bitmap == 1

    # and a code-A context drops a code-B member
    bench.write(tlm.OEC_OPEN, tlm.open_word(1, 13, 2, 1))
    bench.member(22, tlm.CODE_B, 13, 1, payload_b)
    bench.deliver(22, member=True)
    bench.settle()
    assert bench.model.member_outcome(22) == {WRONG_CODE}
    assert bench.model.context(1).not_collected


def test_code_b_group_rebuilt(bench):
    rng = np.random.default_rng(3)
    data = [rng.integers(0, 256, PAYLOAD_B, dtype=np.uint8).tobytes() for _ in range(4)]
    padded = [payload + bytes(4220 - PAYLOAD_B) for payload in data]
    members = data + [member[:PAYLOAD_B] for member in outer.parity(padded, 2)]
    bench.write(tlm.OEC_OPEN, tlm.open_word(3, 99, 4, 2, code=tlm.CODE_B))
    for index, payload in enumerate(members):
        if index in (1, 2):
            continue
        bench.member(30 + index, tlm.CODE_B, 99, index, payload)
        bench.deliver(30 + index, member=True)
    bench.settle()
    assert bench.model.context(3).bitmap == 0b111001

    for tag, (a, b) in ((60, (1, 2)), (61, (2, 1))):
        bench.write(tlm.OEC_REBUILD, tlm.rebuild_word(3, tag, a, b))
        sector = bench.model.expected[tag]
        assert sector.code == tlm.CODE_B and sector.out_beats == 258
        assert sector.result.status == RECOVERED
        assert sector.result.dataword == members[a] + crc_bytes(members[a])
        assert bench.model.expected_tuser(sector) >> tlm.TUSER_CODE_BIT & 1
        assert bench.model.predict_rebuild(3, a, b).payload == members[a]

        # a packet of code A's length is an error
        short = bench.packet(tag, beats=[0] * 264)
        assert any("264 beats, expected 258" in text for text in short)
        bench.model.errors.clear()
        bench.settle()


# encoder

def encoder_beats(payload):
    data = payload + bytes(8)
    count = (len(payload) + 7) // 8
    return [(int.from_bytes(data[8 * i:8 * i + 8], "little"), tlm.ENC_LAST_KEEP if i == count - 1 else tlm.ENC_KEEP_ALL)
            for i in range(count)]


def send_payload(bench, beats):
    for index, (word, keep) in enumerate(beats):
        assert not bench.model.enc_beat(bench.step(1), word, keep, int(index == len(beats) - 1))


def drain(bench):
    """Every expected codeword leaves as the model predicts; returns the codes the scoreboard would check."""
    codes = []
    for data, user in list(bench.model.enc_pending()):
        words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(tlm.ENC_CODEWORD_BEATS)]
        cycles = list(range(bench.cycle + 1, bench.cycle + 1 + len(words)))
        bench.cycle = cycles[-1]
        found = bench.model.enc_codeword(tlm.Codeword(words, [tlm.ENC_KEEP_ALL] * len(words), cycles,
                                                      [user] * len(words)))
        assert not found, found
        codes.append(bench.model.last_codeword_code)
    return codes


def test_encoder_lengths_follow_the_code(bench):
    rng = np.random.default_rng(4)
    payload_a = rng.integers(0, 256, 4220, dtype=np.uint8).tobytes()
    payload_b = rng.integers(0, 256, PAYLOAD_B, dtype=np.uint8).tobytes()
    assert len(encoder_beats(payload_b)) == 516 and len(encoder_beats(payload_a)) == 528

    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(0, 0, enable=False, code=tlm.CODE_B))
    bench.step(8)
    send_payload(bench, encoder_beats(payload_a))
    assert bench.model.irq_status & tlm.IRQ_ENC_ERROR and bench.model.enc_errors == 1
    full_last = encoder_beats(payload_b)
    full_last[-1] = (full_last[-1][0], tlm.ENC_KEEP_ALL)
    send_payload(bench, full_last)
    assert bench.model.enc_errors == 2
    assert not bench.model.enc_pending()

    bench.write(tlm.ENC_GROUP, 0)
    bench.step(8)
    send_payload(bench, encoder_beats(payload_b))
    assert bench.model.enc_errors == 3


def test_encoder_code_b_group(bench, parity_check_b):
    rng = np.random.default_rng(5)
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(3, 2, code=tlm.CODE_B))
    bench.step(8)
    data = [rng.integers(0, 256, PAYLOAD_B, dtype=np.uint8).tobytes() for _ in range(3)]
    for payload in data:
        send_payload(bench, encoder_beats(payload))
    assert bench.model.enc_errors == 0
    pending = bench.model.enc_pending()
    assert [user for _, user in pending] == [0, 0, 0, 1, 3]
    G, E, members = bench.model.enc_groups[-1]
    assert (G, E) == (3, 2) and members[:3] == data
    assert all(len(member) == PAYLOAD_B for member in members)
    padded = [member + bytes(4220 - PAYLOAD_B) for member in members]
    sums = outer.Sums()
    for index, member in enumerate(padded):
        sums.add(index, member)
    assert not sums.a.any() and not sums.b.any()
    for (codeword, _), member in zip(pending, members):
        bits = np.unpackbits(np.frombuffer(codeword, dtype=np.uint8), bitorder="little")
        assert not parity_check_b.syndrome(bits).any()
        assert bits[:8 * (PAYLOAD_B + 4)].tobytes() == np.unpackbits(
            np.frombuffer(member + crc_bytes(member), dtype=np.uint8), bitorder="little").tobytes()

    assert drain(bench) == [tlm.CODE_B] * 5

    # a write before the G-th payload drops the partial group and switches code at the boundary
    send_payload(bench, encoder_beats(data[0]))
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(2, 1))
    bench.step(8)
    payload_a = rng.integers(0, 256, 4220, dtype=np.uint8).tobytes()
    send_payload(bench, encoder_beats(payload_a))
    send_payload(bench, encoder_beats(payload_a))
    assert bench.model.enc_errors == 0
    assert [user for _, user in bench.model.enc_pending()] == [0, 0, 0, 3]
    assert len(bench.model.enc_groups[-1][2][0]) == 4220
    assert drain(bench) == [tlm.CODE_B, tlm.CODE_A, tlm.CODE_A, tlm.CODE_A]


# read path with code B

def test_code_b_sector_decodes_with_offset_b(bench):
    rng = np.random.default_rng(6)
    samples, erased, payload = code_b_sector(bench.model, rng, noise=3.0)
    regs = ParamSet().to_regs()
    bench.write(tlm.STAGING_NORMAL + 0x1C, regs[7] & ~7 | 7 | 2 << 4)
    bench.write(tlm.APPLY, 1)
    sector = bench.sector(10, tlm.CODE_B, samples, erased)
    assert (sector.code, sector.offset_b, sector.params.offset) == (tlm.CODE_B, 2, 7)
    result = bench.model.result(sector)
    params = ParamSet.from_regs(bench.model.active[0])
    params.offset = 2
    expected = run_sector(samples, erased, params, code=bench.model.code_of(tlm.CODE_B), keep_debug=False)
    assert (result.status, result.iterations, result.dataword) == (expected.status, expected.iterations,
                                                                  expected.dataword)
    assert result.status == GOOD and result.dataword[:PAYLOAD_B] == payload
    assert len(result.dataword) == PAYLOAD_B + 4
    bench.deliver(10)
    record = bench.model.records[-1]
    assert (record.code, record.status) == (tlm.CODE_B, GOOD)

    # a packet of code A's length, or without CODE, is an error
    sector = bench.sector(11, tlm.CODE_B, samples, erased)
    found = bench.packet(11, user=bench.model.expected_tuser(sector) & ~(1 << tlm.TUSER_CODE_BIT))
    assert any("code A, expected B" in text for text in found)


def test_offset_b_taken_at_the_start_beat(bench):
    rng = np.random.default_rng(7)
    samples, erased, _ = code_b_sector(bench.model, rng, noise=3.0)
    bench.write(tlm.STAGING_NORMAL + 0x1C, 0x0A280601 | 3 << 4)
    bench.push(12, tlm.CODE_B)
    bench.step(20)
    data, flags = tlm.pack_beats(samples, erased)
    for index, (word, user) in enumerate(zip(data, flags)):
        if index == 100:
            bench.write(tlm.APPLY, 1)
        start = 1 << 8 if index == 0 else 0
        bench.model.beat(bench.step(1), word, user | start, 12, index == len(data) - 1)
    assert bench.model.expected[12].offset_b == tlm.OFFSET_B_RESET
    bench.push(13, tlm.CODE_B)
    bench.step(20)
    for index, (word, user) in enumerate(zip(data, flags)):
        bench.model.beat(bench.step(1), word, user | (1 << 8 if index == 0 else 0), 13, index == len(data) - 1)
    assert bench.model.expected[13].offset_b == 3
    # the recovery set has its own OFFSET_B
    bench.write(tlm.STAGING_RECOVERY + 0x1C, 0x0A280601 | 5 << 4)
    bench.write(tlm.APPLY, 2)
    assert bench.model.active[1][7] >> 4 & 7 == 5


def test_recover_keeps_code_b(bench):
    rng = np.random.default_rng(8)
    samples, erased, _ = code_b_sector(bench.model, rng, noise=5.0)
    fast = ParamSet(pass_cap=1, iter_cap=1, budget=1)
    bench.write(tlm.STAGING_NORMAL + 0x1C, fast.to_regs()[7])
    bench.write(tlm.APPLY, 1)
    sector = bench.sector(14, tlm.CODE_B, samples, erased, hold=True)
    assert bench.model.result(sector).status == FAILED
    bench.deliver(14)
    assert 14 in bench.model.held
    bench.write(tlm.STAGING_RECOVERY + 0x1C, 0x0A280601 | 4 << 4)
    bench.write(tlm.APPLY, 2)
    bench.write(tlm.RECOVER, 14 | 15 << 8)
    recovery = bench.model.expected[15]
    assert (recovery.code, recovery.offset_b, recovery.recovery) == (tlm.CODE_B, 4, True)
    result = bench.model.result(recovery)
    assert result.status == GOOD and len(result.dataword) == PAYLOAD_B + 4
    bench.deliver(15)
    assert bench.model.records[-1].code == tlm.CODE_B


def test_code_b_training_takes_129_blocks(bench):
    rng = np.random.default_rng(9)
    samples, erased, _ = code_b_sector(bench.model, rng, noise=2.0)
    bench.write(tlm.LMS_CTRL, 1 | 3 << tlm.LMS_MU_LSB)
    sector = bench.sector(16, tlm.CODE_B, samples, erased)
    bench.deliver(16)
    assert bench.model.records[-1].trained is True
    stats = bench.model.lms_updates[-1].stats[0]

    # the statistics over bits 4 to 33,023, computed here from the decided bits and the samples
    bits = np.unpackbits(np.frombuffer(bench.model.result(sector).dataword, dtype=np.uint8), bitorder="little")
    x = 1 - 2 * bits[:129 * 256].astype(np.int64)
    r = samples[:129 * 256].astype(np.int64)
    taps = sector.params.taps
    e0 = r[4:] - sum(taps[i] * x[4 - i:len(x) - i] for i in range(5))
    e1 = r[3:-1] - sum(taps[i] * x[3 - i:len(x) - 1 - i] for i in range(4))
    e2 = r[2:-2] - sum(taps[i] * x[2 - i:len(x) - 2 - i] for i in range(3))
    sets = bits[4:129 * 256] + 2 * bits[3:129 * 256 - 1] + 4 * bits[2:129 * 256 - 2]
    for j in range(8):
        pick = sets == j
        assert stats[j].r1 == int(e0[pick] @ e1[pick]) and stats[j].s22 == int(e2[pick] @ e2[pick])


def test_length_error_in_every_world(bench):
    rng = np.random.default_rng(10)
    payload = rng.integers(0, 256, 4220, dtype=np.uint8).tobytes()
    beats = encoder_beats(payload)[:300]
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(3, 2))
    bench.step(8)

    # a write that meets the first beat leaves two encoder states, both of code A
    assert not bench.model.enc_beat(bench.step(1), beats[0][0], beats[0][1], 0)
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(2, 1))
    assert len(bench.model.groups.worlds) == 2
    for index, (word, keep) in enumerate(beats[1:], 1):
        assert not bench.model.enc_beat(bench.step(1), word, keep, int(index == len(beats) - 1))
    assert bench.model.enc_errors == 1 and bench.model.irq_status & tlm.IRQ_ENC_ERROR

    # with the code free, the flag is too
    bench.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
    beats = encoder_beats(rng.integers(0, 256, PAYLOAD_B, dtype=np.uint8).tobytes())
    assert not bench.model.enc_beat(bench.step(1), beats[0][0], beats[0][1], 0)
    bench.write(tlm.ENC_GROUP, tlm.enc_group_word(2, 1, code=tlm.CODE_B))
    for index, (word, keep) in enumerate(beats[1:], 1):
        assert not bench.model.enc_beat(bench.step(1), word, keep, int(index == len(beats) - 1))
    assert bench.model.enc_errors == 1 and not bench.model.irq_status & tlm.IRQ_ENC_ERROR
    assert bench.model.irq_maybe & tlm.IRQ_ENC_ERROR
