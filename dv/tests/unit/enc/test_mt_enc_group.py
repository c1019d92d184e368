import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout

from test_mt_enc import (
    CLOCK_PS,
    CODEWORD_BEATS,
    KEEP_FULL,
    KEEP_LAST,
    PAYLOAD_BEATS,
    PAYLOAD_BYTES,
    PAYLOAD_BYTES_OF,
    bench,
    expected_codeword,
    payload_beats,
)

# ENC_GROUP fields as mt_reg exports them
G_LSB = 0
E_LSB = 6
ENABLE_LSB = 8
CODE_LSB = 9

USER_PARITY = 1
USER_LAST_PARITY = 2

# GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1 and alpha = 2, built here so that no
# table of the design is used
FIELD_POLY = 0x11D
GF_EXP = np.zeros(512, dtype=np.uint8)
GF_LOG = np.zeros(256, dtype=np.int64)
_x = 1
for _e in range(255):
    GF_EXP[_e] = _x
    GF_LOG[_x] = _e
    _x <<= 1
    if _x & 0x100:
        _x ^= FIELD_POLY
GF_EXP[255:510] = GF_EXP[0:255]


def gf_mul_scalar(scalar: int, vector: np.ndarray) -> np.ndarray:
    """Product of every byte of a vector with one field element."""
    if scalar == 0:
        return np.zeros_like(vector)
    result = GF_EXP[(GF_LOG[vector] + GF_LOG[scalar]) % 255].astype(np.uint8)
    result[vector == 0] = 0
    return result


def gf_pow_alpha(exponent: int) -> int:
    return int(GF_EXP[exponent % 255])


def gf_inverse(value: int) -> int:
    return int(GF_EXP[(255 - GF_LOG[value]) % 255])


def as_vector(payload: bytes) -> np.ndarray:
    return np.frombuffer(payload, dtype=np.uint8).copy()


def parity_payloads(data, parity_count):
    """Parity payloads of a group from its data payloads by the code's sums."""
    length = len(data[0])
    sum_a = np.zeros(length, dtype=np.uint8)
    sum_b = np.zeros(length, dtype=np.uint8)
    for index, payload in enumerate(data):
        vector = as_vector(payload)
        sum_a ^= vector
        sum_b ^= gf_mul_scalar(gf_pow_alpha(index), vector)
    if parity_count == 1:
        return [sum_a.tobytes()]
    a = len(data)
    b = a + 1
    inverse = gf_inverse(gf_pow_alpha(a) ^ gf_pow_alpha(b))
    d_a = gf_mul_scalar(inverse, sum_b ^ gf_mul_scalar(gf_pow_alpha(b), sum_a))
    d_b = sum_a ^ d_a
    return [d_a.tobytes(), d_b.tobytes()]


def check_group_sums(payloads, parity_count, label):
    """Every byte position of a whole group sums to zero, and with E = 2 its
    alpha-weighted sum too."""
    length = len(payloads[0])
    total = np.zeros(length, dtype=np.uint8)
    weighted = np.zeros(length, dtype=np.uint8)
    for index, payload in enumerate(payloads):
        assert len(payload) == length, f"{label}: payloads of {length} and {len(payload)} bytes"
        vector = as_vector(payload)
        total ^= vector
        weighted ^= gf_mul_scalar(gf_pow_alpha(index), vector)
    assert not total.any(), f"{label}: sum over the group is not zero"
    if parity_count == 2:
        assert not weighted.any(), f"{label}: weighted sum over the group is not zero"


class Stream:
    """Expected codewords of a sequence of input events, from the rules of the
    write groups: payloads, payloads with a length error, and settings that
    take effect between two payloads."""

    def __init__(self):
        self.enable = False
        self.size = 0
        self.parity_count = 0
        self.code = "A"
        self.group = []
        self.codewords = []  # (payload, sideband)
        self.groups = []  # (positions in codewords, parity count)
        self.group_start = 0

    def setting(self, size, parity_count, enable=True, code="A"):
        self.enable = enable
        self.size = size
        self.parity_count = parity_count
        self.code = code
        self.group = []

    def payload_bytes(self):
        return PAYLOAD_BYTES_OF[self.code]

    def payload(self, payload: bytes):
        assert len(payload) == self.payload_bytes(), "a payload of the other code in the expected stream"
        if not self.enable:
            self.codewords.append((payload, 0))
            return
        if not self.group:
            self.group_start = len(self.codewords)
        self.group.append(payload)
        self.codewords.append((payload, 0))
        if len(self.group) == self.size:
            parity = parity_payloads(self.group, self.parity_count)
            for number, payload_bytes in enumerate(parity):
                last = USER_LAST_PARITY if number == len(parity) - 1 else 0
                self.codewords.append((payload_bytes, USER_PARITY | last))
            self.groups.append((list(range(self.group_start, len(self.codewords))), self.parity_count))
            self.group = []


def group_word(size, parity_count, enable=True, code="A"):
    return (size << G_LSB) | (parity_count << E_LSB) | (int(enable) << ENABLE_LSB) | (int(code == "B") << CODE_LSB)


async def write_group(tb, size, parity_count, enable=True, code="A"):
    """One accepted write of ENC_GROUP: the value and a one-cycle pulse."""
    dut = tb.dut
    await RisingEdge(dut.clk)
    dut.cfg_enc_group.value = group_word(size, parity_count, enable, code)
    dut.cfg_enc_group_write.value = 1
    await RisingEdge(dut.clk)
    dut.cfg_enc_group_write.value = 0


def bad_payload(tb):
    """A payload one beat short, which produces no codeword."""
    beats = payload_beats(tb.rng.randbytes(PAYLOAD_BYTES), tb.rng)[:-1]
    beats[-1] = (beats[-1][0], KEEP_FULL, 1)
    return beats


def send(tb, stream, payload):
    tb.send_raw(payload_beats(payload, tb.rng))
    stream.payload(payload)


def check_stream(tb, stream, first=0):
    """The received codewords from position first on against the expected
    stream: payload, sideband on every beat, ordinary encoding, H c = 0, and
    the sums of every group."""
    received = tb.received[first:]
    users = tb.users[first:]
    expected = stream.codewords
    assert len(received) == len(expected), f"{len(received)} codewords, {len(expected)} expected"
    for position, ((payload, user), codeword, beat_users) in enumerate(zip(expected, received, users)):
        label = first + position
        assert len(beat_users) == CODEWORD_BEATS, f"codeword {label}: {len(beat_users)} beats"
        assert all(u == user for u in beat_users), \
            f"codeword {label}: sideband {sorted(set(beat_users))}, expected {user} on every beat"
        tb.check_codeword(label, codeword, expected_codeword(payload), payload)
    for positions, parity_count in stream.groups:
        payloads = [received[p][:len(expected[p][0])] for p in positions]
        check_group_sums(payloads, parity_count, f"group at codeword {first + positions[0]}")


async def watchdog(coroutine, codewords):
    await with_timeout(coroutine, 1500 * (codewords + 4) * CLOCK_PS, "ps")


async def run_groups(tb, stream, settings, groups):
    """Three groups in a row for every setting, each written while the input
    is between payloads."""
    for size, parity_count in settings:
        await tb.wait_input_done()
        await write_group(tb, size, parity_count)
        stream.setting(size, parity_count)
        for _ in range(groups * size):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
    await tb.wait_codewords(len(stream.codewords))
    await ClockCycles(tb.dut.clk, 50)


@cocotb.test()
async def test_groups_small(dut):
    """G = 1, 2 and 8 with E = 1 and 2, three groups each, back to back."""
    tb = bench(dut)
    tb.start()
    stream = Stream()
    settings = [(1, 1), (1, 2), (2, 1), (2, 2), (8, 1), (8, 2)]

    async def body():
        await tb.reset()
        await run_groups(tb, stream, settings, 3)

    await watchdog(body(), 100)
    assert tb.errors == 0
    check_stream(tb, stream)


@cocotb.test()
async def test_groups_large(dut):
    """G = 62, three groups, with gaps and output stalls. Odd seeds use E = 1
    and even seeds E = 2."""
    tb = bench(dut, gap=0.05, stall=0.1)
    tb.start()
    stream = Stream()
    parity_count = 1 if cocotb.RANDOM_SEED % 2 else 2

    async def body():
        await tb.reset()
        await run_groups(tb, stream, [(62, parity_count)], 3)

    await watchdog(body(), 3 * 64)
    assert tb.errors == 0
    check_stream(tb, stream)


@cocotb.test()
async def test_parity_holds_input(dut):
    """The next payload waits from the last beat of the G-th payload, whether
    it is offered at once or paused halfway, and with output stalls."""
    tb = bench(dut, stall=0.3)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        for size, parity_count in [(1, 2), (2, 1), (2, 2)]:
            await tb.wait_input_done()
            await write_group(tb, size, parity_count)
            stream.setting(size, parity_count)
            for group in range(3):
                for index in range(size):
                    payload = tb.rng.randbytes(PAYLOAD_BYTES)
                    beats = payload_beats(payload, tb.rng)
                    if group == 1 and index == 0:
                        beats.insert(PAYLOAD_BEATS // 2, 300)
                    tb.send_raw(beats)
                    stream.payload(payload)
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 40)
    assert tb.errors == 0
    check_stream(tb, stream)

    # The first beat of the payload after a group is taken only after the
    # group's last data codeword has left.
    codeword_ends = tb.out_cycles[CODEWORD_BEATS - 1::CODEWORD_BEATS]
    starts = tb.first_accepts
    position = 0
    checked = 0
    for positions, _ in stream.groups:
        data_count = sum(1 for p in positions if stream.codewords[p][1] == 0)
        following = position + data_count
        if following < len(starts):
            last_data_out = codeword_ends[positions[data_count - 1]]
            assert starts[following] > last_data_out, \
                f"payload {following} started at cycle {starts[following]}, before cycle {last_data_out}"
            checked += 1
        position += data_count
    assert checked == len(stream.groups) - 1, f"{checked} group ends checked"


@cocotb.test()
async def test_length_error_in_group(dut):
    """A payload with a length error inside a group does not count."""
    tb = bench(dut, gap=0.1, stall=0.2)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 3, 2)
        stream.setting(3, 2)
        for group in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
            tb.send_raw(bad_payload(tb))
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
            tb.send_raw(bad_payload(tb))
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 20)
    assert tb.errors == 4, f"{tb.errors} error pulses for 4 bad payloads"
    check_stream(tb, stream)


@cocotb.test()
async def test_write_before_last(dut):
    """A write before the G-th payload drops the partial group, between
    payloads and in the middle of one."""
    tb = bench(dut, gap=0.05, stall=0.2)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 8, 2)
        stream.setting(8, 2)
        for _ in range(5):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_input_done()
        await write_group(tb, 3, 1)
        stream.setting(3, 1)
        send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))

        # in the middle of the next payload, which still counts in G = 3
        payload = tb.rng.randbytes(PAYLOAD_BYTES)
        beats = payload_beats(payload, tb.rng)
        beats.insert(PAYLOAD_BEATS // 2, 20)
        tb.send_raw(beats)
        while not (tb.beats and isinstance(tb.beats[0], int)):
            await RisingEdge(dut.clk)
        await write_group(tb, 3, 2)
        stream.payload(payload)
        stream.setting(3, 2)
        for _ in range(6):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 20)
    assert tb.errors == 0
    check_stream(tb, stream)


@cocotb.test()
async def test_write_after_last(dut):
    """A write after the G-th payload, and one between the two parity
    codewords, leaves the group's parity first."""
    tb = bench(dut, stall=0.2)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 2, 2)
        stream.setting(2, 2)
        for _ in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        # just after the last beat of the G-th payload
        while len(tb.last_accepts) < 2:
            await RisingEdge(dut.clk)
        await write_group(tb, 3, 1)
        stream.setting(3, 1)
        for _ in range(3):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_input_done()
        await write_group(tb, 1, 2)
        stream.setting(1, 2)
        send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        # while the first parity codeword leaves
        while not (tb.partial_users and tb.partial_users[0] == USER_PARITY
                   and len(tb.received) == len(stream.codewords) - 2):
            await RisingEdge(dut.clk)
        await write_group(tb, 2, 1)
        stream.setting(2, 1)
        for _ in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 20)
    assert tb.errors == 0
    check_stream(tb, stream)


@cocotb.test()
async def test_disable(dut):
    """With ENABLE clear, codewords carry no sideband and no parity follows,
    also after a group was cut short."""
    tb = bench(dut, gap=0.05, stall=0.1)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        for _ in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_input_done()
        await write_group(tb, 4, 1)
        stream.setting(4, 1)
        for _ in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_input_done()
        await write_group(tb, 4, 1, enable=False)
        stream.setting(4, 1, enable=False)
        for _ in range(3):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 10)
    assert tb.errors == 0
    check_stream(tb, stream)


@cocotb.test()
async def test_reset_in_group(dut):
    """Reset in the middle of a group drops it and clears the setting."""
    tb = bench(dut, gap=0.05, stall=0.2)
    tb.start()
    stream = Stream()
    first = []

    async def body():
        await tb.reset()
        await write_group(tb, 4, 2)
        for _ in range(3):
            payload = tb.rng.randbytes(PAYLOAD_BYTES)
            first.append(payload)
            tb.send_raw(payload_beats(payload, tb.rng))
        # reset with the third payload half in
        while tb.accepted < 2 * PAYLOAD_BEATS + PAYLOAD_BEATS // 2:
            await RisingEdge(dut.clk)
        tb.drop_input()
        dut.cfg_enc_group.value = 0
        await tb.reset(cycles=4)
        before = len(tb.received)
        for _ in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_input_done()
        await write_group(tb, 2, 2)
        stream.setting(2, 2)
        for _ in range(4):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(before + len(stream.codewords))
        await ClockCycles(dut.clk, 50)
        return before

    before = await with_timeout(body(), 1500 * 16 * CLOCK_PS, "ps")
    assert tb.errors == 0
    for index in range(before):
        assert tb.users[index] == [0] * CODEWORD_BEATS, f"codeword {index} before reset has a sideband"
        tb.check_codeword(index, tb.received[index], expected_codeword(first[index]), first[index])
    check_stream(tb, stream, first=before)


@cocotb.test()
async def test_reset_in_parity(dut):
    """Reset while a parity codeword leaves cuts it off, and the next group
    starts clean."""
    tb = bench(dut, stall=0.2)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 1, 2)
        tb.send_raw(payload_beats(tb.rng.randbytes(PAYLOAD_BYTES), tb.rng))
        while not (tb.partial_users and tb.partial_users[0] == USER_PARITY and len(tb.partial) > 100):
            await RisingEdge(dut.clk)
        tb.drop_input()
        dut.cfg_enc_group.value = 0
        await tb.reset(cycles=4)
        assert tb.cut == 1, "the parity codeword in progress was not cut off"
        before = len(tb.received)
        await write_group(tb, 2, 2)
        stream.setting(2, 2)
        for _ in range(2):
            send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(before + len(stream.codewords))
        await ClockCycles(dut.clk, 50)
        return before

    before = await with_timeout(body(), 1500 * 12 * CLOCK_PS, "ps")
    assert tb.errors == 0
    assert before == 1, f"{before} codewords before the reset"
    check_stream(tb, stream, first=before)


@cocotb.test()
async def test_last_beat_keep(dut):
    """A group payload whose last beat has the wrong TKEEP is not counted."""
    tb = bench(dut)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 2, 1)
        stream.setting(2, 1)
        send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        beats = payload_beats(tb.rng.randbytes(PAYLOAD_BYTES), tb.rng)
        beats[-1] = (beats[-1][0], KEEP_FULL, 1)
        tb.send_raw(beats)
        beats = payload_beats(tb.rng.randbytes(PAYLOAD_BYTES), tb.rng)
        beats[-1] = (beats[-1][0], KEEP_LAST, 0)
        beats.append((tb.rng.getrandbits(64), KEEP_LAST, 1))
        tb.send_raw(beats)
        send(tb, stream, tb.rng.randbytes(PAYLOAD_BYTES))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 10)
    assert tb.errors == 2
    check_stream(tb, stream)
