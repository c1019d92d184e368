import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout

from mtmodel import outer
from test_mt_enc import (
    BEAT_BYTES,
    CLOCK_PS,
    CODEWORD_BEATS,
    KEEP_FULL,
    KEEP_LAST,
    PAYLOAD_BYTES_OF,
    PAYLOADS,
    bench,
    payload_beats,
)
from test_mt_enc_group import (
    USER_LAST_PARITY,
    USER_PARITY,
    Stream,
    check_stream,
    parity_payloads,
    send,
    write_group,
)

PAYLOAD_BYTES_A = PAYLOAD_BYTES_OF["A"]
PAYLOAD_BYTES_B = PAYLOAD_BYTES_OF["B"]
PAYLOAD_BEATS_B = (PAYLOAD_BYTES_B + BEAT_BYTES - 1) // BEAT_BYTES
RANDOM_PAYLOADS = 200


async def watchdog(coroutine, codewords):
    await with_timeout(coroutine, 1500 * (codewords + 4) * CLOCK_PS, "ps")


async def set_code(tb, stream, code):
    """A write of the code alone, with groups off."""
    await write_group(tb, 0, 0, enable=False, code=code)
    stream.setting(0, 0, enable=False, code=code)


def random_payload(tb, code):
    return tb.rng.randbytes(PAYLOAD_BYTES_OF[code])


def beats_of_length(tb, length, last_keep):
    """Beats of a payload of length bytes with the given TKEEP on the last."""
    count = (length + BEAT_BYTES - 1) // BEAT_BYTES
    beats = [(tb.rng.getrandbits(64), KEEP_FULL, 0) for _ in range(count)]
    beats[-1] = (beats[-1][0], last_keep, 1)
    return beats


async def wait_paused(tb):
    """Until every beat ahead of the next pause in the beat list has been
    taken, after the end of a pause already waited for."""
    while tb.beats and isinstance(tb.beats[0], int):
        await RisingEdge(tb.dut.clk)
    while not (tb.beats and isinstance(tb.beats[0], int)):
        await RisingEdge(tb.dut.clk)


@cocotb.test()
async def test_code_b_back_to_back(dut):
    """Code-B payloads with TVALID gaps and TREADY stalls, bit for bit."""
    tb = bench(dut, gap=0.2, stall=0.3)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await set_code(tb, stream, "B")
        for _ in range(PAYLOADS):
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 20)

    await watchdog(body(), 2 * PAYLOADS)
    assert tb.errors == 0, f"{tb.errors} error pulses"
    check_stream(tb, stream)


@cocotb.test()
async def test_code_b_random(dut):
    """200 random code-B payloads, each codeword equal to the model's and
    H c = 0 from the base matrix alone."""
    tb = bench(dut, gap=0.02, stall=0.05)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await set_code(tb, stream, "B")
        for _ in range(RANDOM_PAYLOADS):
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 20)

    await watchdog(body(), RANDOM_PAYLOADS)
    assert tb.errors == 0, f"{tb.errors} error pulses"
    assert len(tb.received) == RANDOM_PAYLOADS, f"{len(tb.received)} codewords"
    check_stream(tb, stream)


@cocotb.test()
async def test_code_b_length(dut):
    """A payload of the wrong length for the code in force pulses enc_error
    once and leaves no codeword."""
    tb = bench(dut, gap=0.1, stall=0.2)
    tb.start()
    stream = Stream()
    bad_b = [
        payload_beats(random_payload(tb, "A"), tb.rng),
        beats_of_length(tb, PAYLOAD_BYTES_B, KEEP_FULL),
        beats_of_length(tb, PAYLOAD_BYTES_B + BEAT_BYTES, KEEP_LAST),
        beats_of_length(tb, PAYLOAD_BYTES_B - BEAT_BYTES, KEEP_LAST),
    ]
    bad_a = [payload_beats(random_payload(tb, "B"), tb.rng)]

    async def body():
        await tb.reset()
        await set_code(tb, stream, "B")
        for beats in bad_b:
            tb.send_raw(beats)
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_input_done()
        await set_code(tb, stream, "A")
        for beats in bad_a:
            tb.send_raw(beats)
            send(tb, stream, random_payload(tb, "A"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 12)
    assert tb.errors == len(bad_b) + len(bad_a), f"{tb.errors} error pulses for {len(bad_b) + len(bad_a)} bad payloads"
    check_stream(tb, stream)


@cocotb.test()
async def test_code_change_in_payload(dut):
    """A code written while a payload is partly taken applies from the next
    payload, which follows at once. The output keeps its rate over the mix."""
    tb = bench(dut)
    tb.start()
    stream = Stream()
    codes = ["A", "B", "B", "A", "B", "A", "A", "B", "A", "B"]

    async def body():
        await tb.reset()
        await set_code(tb, stream, codes[0])
        send(tb, stream, random_payload(tb, codes[0]))
        taken = 0
        for position, code in enumerate(codes[1:]):
            # a third of the way into the payload before
            start = taken
            taken += (len(stream.codewords[position][0]) + BEAT_BYTES - 1) // BEAT_BYTES
            while tb.accepted < start + (taken - start) // 3:
                await RisingEdge(dut.clk)
            assert tb.accepted < taken, "the payload before was taken before the write"
            await write_group(tb, 0, 0, enable=False, code=code)
            payload = random_payload(tb, code)
            tb.send_raw(payload_beats(payload, tb.rng))
            stream.setting(0, 0, enable=False, code=code)
            stream.payload(payload)
        await tb.wait_codewords(len(stream.codewords))

    await watchdog(body(), len(codes))
    assert tb.errors == 0, f"{tb.errors} error pulses"
    check_stream(tb, stream)

    start = tb.out_cycles[CODEWORD_BEATS]
    beats = len(tb.out_cycles) - CODEWORD_BEATS
    cycles = tb.out_cycles[-1] - start + 1
    rate = beats / cycles
    dut._log.info(f"output {beats} beats in {cycles} cycles ({rate:.3f} a cycle)")
    assert rate >= 0.97, f"output rate {rate:.3f} beats a cycle"


@cocotb.test()
async def test_code_change_paused(dut):
    """A code written while the input pauses inside a payload, also one with
    a length error, leaves that payload in its own code."""
    tb = bench(dut, gap=0.05, stall=0.2)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        send(tb, stream, random_payload(tb, "A"))
        payload = random_payload(tb, "A")
        beats = payload_beats(payload, tb.rng)
        beats.insert(len(beats) // 2, 30)
        tb.send_raw(beats)
        await wait_paused(tb)
        await write_group(tb, 0, 0, enable=False, code="B")
        stream.payload(payload)
        stream.setting(0, 0, enable=False, code="B")
        send(tb, stream, random_payload(tb, "B"))

        # a code-A length inside a code-B payload, then the code back to A
        beats = beats_of_length(tb, PAYLOAD_BYTES_A, KEEP_LAST)
        beats.insert(PAYLOAD_BEATS_B + 4, 30)
        tb.send_raw(beats)
        await wait_paused(tb)
        await write_group(tb, 0, 0, enable=False, code="A")
        stream.setting(0, 0, enable=False, code="A")
        send(tb, stream, random_payload(tb, "A"))

        payload = random_payload(tb, "A")
        beats = payload_beats(payload, tb.rng)
        beats.insert(10, 30)
        tb.send_raw(beats)
        await wait_paused(tb)
        await write_group(tb, 0, 0, enable=False, code="B")
        stream.payload(payload)
        stream.setting(0, 0, enable=False, code="B")
        for _ in range(2):
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 10)
    assert tb.errors == 1, f"{tb.errors} error pulses for 1 bad payload"
    check_stream(tb, stream)


def check_parity_codewords(tb, stream, model_parity):
    """The parity payloads on the output against those of the given encoder."""
    checked = 0
    for positions, parity_count in stream.groups:
        data = [stream.codewords[p][0] for p in positions[:-parity_count]]
        expected = model_parity(data, parity_count)
        for number, position in enumerate(positions[-parity_count:]):
            received = tb.received[position][:len(data[0])]
            assert received == expected[number], f"parity payload {number} of the group at codeword {positions[0]}"
            checked += 1
    return checked


@cocotb.test()
async def test_code_b_group(dut):
    """Two code-B groups of G = 16 and E = 2, with gaps and stalls."""
    tb = bench(dut, gap=0.05, stall=0.1)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 16, 2, code="B")
        stream.setting(16, 2, code="B")
        for _ in range(2 * 16):
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 2 * 18)
    assert tb.errors == 0
    check_stream(tb, stream)
    users = [beat_users[0] for beat_users in tb.users]
    assert users.count(USER_PARITY) == 2 and users.count(USER_PARITY | USER_LAST_PARITY) == 2, \
        f"sidebands {users}"
    assert check_parity_codewords(tb, stream, parity_payloads) == 4


@cocotb.test()
async def test_code_b_group_model(dut):
    """A code-B group of G = 16 and E = 2 against the model's outer encoder."""
    tb = bench(dut)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 16, 2, code="B")
        stream.setting(16, 2, code="B")
        for _ in range(16):
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 18)
    assert tb.errors == 0
    assert check_parity_codewords(tb, stream, outer.parity) == 2
    check_stream(tb, stream)


@cocotb.test()
async def test_code_write_drops_group(dut):
    """A code write before the G-th payload drops the partial group, between
    payloads and in the middle of one, and a write while the parity leaves
    keeps the group's code for both parity codewords."""
    tb = bench(dut, gap=0.05, stall=0.2)
    tb.start()
    stream = Stream()

    async def body():
        await tb.reset()
        await write_group(tb, 4, 1, code="B")
        stream.setting(4, 1, code="B")
        for _ in range(2):
            send(tb, stream, random_payload(tb, "B"))
        await tb.wait_input_done()
        await write_group(tb, 4, 1, code="A")
        stream.setting(4, 1, code="A")
        for _ in range(4):
            send(tb, stream, random_payload(tb, "A"))

        # the payload in progress still counts in the old group
        await tb.wait_input_done()
        await write_group(tb, 3, 2, code="B")
        stream.setting(3, 2, code="B")
        send(tb, stream, random_payload(tb, "B"))
        payload = random_payload(tb, "B")
        beats = payload_beats(payload, tb.rng)
        beats.insert(len(beats) // 2, 20)
        tb.send_raw(beats)
        await wait_paused(tb)
        await write_group(tb, 2, 1, code="A")
        stream.payload(payload)
        stream.setting(2, 1, code="A")
        for _ in range(4):
            send(tb, stream, random_payload(tb, "A"))

        # a write while the first parity codeword leaves
        await tb.wait_input_done()
        await write_group(tb, 1, 2, code="B")
        stream.setting(1, 2, code="B")
        send(tb, stream, random_payload(tb, "B"))
        while not (tb.partial_users and tb.partial_users[0] == USER_PARITY
                   and len(tb.received) == len(stream.codewords) - 2):
            await RisingEdge(dut.clk)
        await write_group(tb, 1, 1, code="A")
        stream.setting(1, 1, code="A")
        for _ in range(2):
            send(tb, stream, random_payload(tb, "A"))
        await tb.wait_codewords(len(stream.codewords))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 24)
    assert tb.errors == 0
    check_stream(tb, stream)
    assert len(stream.groups) == 6, f"{len(stream.groups)} groups in the expected stream"
