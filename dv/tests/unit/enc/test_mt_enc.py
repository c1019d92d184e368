import os
import random
import zlib

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout

from mtmodel import code_tables
from mtmodel.code import Code, bytes_from_bits

CLOCK_PS = 2084
PAYLOAD_BYTES = 4220
PAYLOAD_BEATS = 528
CODEWORD_BYTES = 4608
CODEWORD_BEATS = 576
BEAT_BYTES = 8
KEEP_FULL = 0xFF
KEEP_LAST = 0x0F
Z = 256

# payload length and base matrix of each code
PAYLOAD_BYTES_OF = {"A": 4220, "B": 4124}
BASE_OF = {"A": code_tables.BASE, "B": code_tables.BASE_B}

# payloads of the longer run, a handful otherwise
PAYLOADS = int(os.environ.get("ENC_PAYLOADS", "4"))

_codes = {}
_checks = {}


def code_of(payload: bytes) -> str:
    return "B" if len(payload) == PAYLOAD_BYTES_OF["B"] else "A"


def reference_code(name="A"):
    if name not in _codes:
        _codes[name] = Code(name)
    return _codes[name]


def check_index(name="A"):
    """Bit index of every edge, row by row, from the base matrix alone."""
    if name not in _checks:
        base = np.array(BASE_OF[name], dtype=np.int64)
        lanes = np.arange(Z)
        rows = []
        for row in range(base.shape[0]):
            columns = np.flatnonzero(base[row] >= 0)
            bits = columns[:, None] * Z + (lanes[None, :] + base[row, columns][:, None]) % Z
            rows.append(bits)
        _checks[name] = rows
    return _checks[name]


def unsatisfied_checks(codeword: bytes, name="A") -> int:
    bits = np.unpackbits(np.frombuffer(codeword, dtype=np.uint8), bitorder="little")
    count = 0
    for bits_of_row in check_index(name):
        count += int(np.bitwise_xor.reduce(bits[bits_of_row], axis=0).sum())
    return count


def expected_codeword(payload: bytes) -> bytes:
    bits, _ = reference_code(code_of(payload)).encode_payload(payload)
    return bytes_from_bits(bits)


def payload_beats(payload: bytes, rng: random.Random):
    """Beats of a good payload, with junk in the unused bytes of the last beat."""
    beats = []
    for beat in range((len(payload) + BEAT_BYTES - 1) // BEAT_BYTES):
        chunk = payload[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
        if len(chunk) < BEAT_BYTES:
            chunk = chunk + rng.randbytes(BEAT_BYTES - len(chunk))
            beats.append((int.from_bytes(chunk, "little"), KEEP_LAST, 1))
        else:
            beats.append((int.from_bytes(chunk, "little"), KEEP_FULL, 0))
    return beats


class EncBench:
    def __init__(self, dut, rng: random.Random, gap=0.0, stall=0.0):
        self.dut = dut
        self.rng = rng
        self.gap = gap
        self.stall = stall
        self.beats = []
        self.valid = 0
        self.ready = 0
        self.in_transfer = False
        self.accepted = 0
        self.received = []
        self.partial = []
        self.users = []
        self.partial_users = []
        self.last_accepts = []
        self.first_accepts = []
        self.at_start = True
        self.cut = 0
        self.errors = 0
        self.out_cycles = []
        self.cycle = 0
        self.expected = []

    def start(self):
        # Reset and clock go low at once, so no check samples the random start
        # state at a clock edge with reset released.
        self.dut.rst_n.value = Immediate(0)
        self.dut.clk.value = Immediate(0)
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        self.dut.s_axis_enc_tvalid.value = 0
        self.dut.s_axis_enc_tdata.value = 0
        self.dut.s_axis_enc_tkeep.value = 0
        self.dut.s_axis_enc_tlast.value = 0
        self.dut.m_axis_enc_tready.value = 0
        self.dut.cfg_enc_group.value = 0
        self.dut.cfg_enc_group_write.value = 0
        cocotb.start_soon(self._run())

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1

    def send_good(self, payload: bytes):
        self.beats.extend(payload_beats(payload, self.rng))
        self.expected.append(expected_codeword(payload))

    def send_raw(self, beats):
        self.beats.extend(beats)

    def drop_input(self):
        self.beats.clear()
        self.at_start = True
        self.valid = 0
        self.in_transfer = False
        self.dut.s_axis_enc_tvalid.value = 0

    def _drive_input(self):
        if self.in_transfer:
            if self.at_start:
                self.first_accepts.append(self.cycle)
            self.at_start = bool(self.beats.pop(0)[2])
            if self.at_start:
                self.last_accepts.append(self.cycle)
            self.accepted += 1
            self.valid = 0
        # a bare number in the beat list idles the input for that many cycles
        if not self.valid and self.beats and isinstance(self.beats[0], int):
            self.beats[0] -= 1
            if self.beats[0] <= 0:
                self.beats.pop(0)
        elif not self.valid and self.beats and self.rng.random() >= self.gap:
            data, keep, last = self.beats[0]
            self.dut.s_axis_enc_tdata.value = data
            self.dut.s_axis_enc_tkeep.value = keep
            self.dut.s_axis_enc_tlast.value = last
            self.valid = 1
        self.dut.s_axis_enc_tvalid.value = self.valid

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self._drive_input()
            self.ready = 0 if self.rng.random() < self.stall else 1
            dut.m_axis_enc_tready.value = self.ready
            await ReadOnly()
            if dut.rst_n.value != 1:
                self.in_transfer = False
                if self.partial:
                    self.cut += 1
                    self.partial = []
                    self.partial_users = []
                continue
            self.in_transfer = bool(self.valid and dut.s_axis_enc_tready.value == 1)
            if dut.enc_error.value == 1:
                self.errors += 1
            if self.ready and dut.m_axis_enc_tvalid.value == 1:
                self.out_cycles.append(self.cycle)
                self.partial.append(dut.m_axis_enc_tdata.value.to_unsigned().to_bytes(BEAT_BYTES, "little"))
                self.partial_users.append(dut.m_axis_enc_tuser.value.to_unsigned())
                if dut.m_axis_enc_tlast.value == 1:
                    self.received.append(b"".join(self.partial))
                    self.users.append(self.partial_users)
                    self.partial = []
                    self.partial_users = []

    async def wait_codewords(self, count):
        while len(self.received) < count:
            await RisingEdge(self.dut.clk)

    async def wait_input_done(self):
        while self.beats:
            await RisingEdge(self.dut.clk)

    def check_codeword(self, index, codeword, expected, payload=None, name="A"):
        """A codeword against the model's, with its payload, CRC and H c = 0
        checked apart from the model."""
        assert len(codeword) == CODEWORD_BYTES, f"codeword {index}: {len(codeword)} bytes"
        if payload is not None:
            name = code_of(payload)
            length = len(payload)
            assert codeword[:length] == payload, f"codeword {index}: payload bytes differ"
            crc = int.from_bytes(codeword[length:length + 4], "little")
            assert crc == zlib.crc32(payload), f"codeword {index}: crc {crc:08x}"
        unsatisfied = unsatisfied_checks(codeword, name)
        assert unsatisfied == 0, f"codeword {index}: {unsatisfied} unsatisfied checks of code {name}"
        if codeword != expected:
            first = next(i for i in range(CODEWORD_BYTES) if codeword[i] != expected[i])
            raise AssertionError(f"codeword {index}: first difference at byte {first}")


async def watchdog(coroutine, cycles):
    await with_timeout(coroutine, cycles * CLOCK_PS, "ps")


def bench(dut, gap=0.0, stall=0.0):
    seed = cocotb.RANDOM_SEED
    return EncBench(dut, random.Random(seed), gap=gap, stall=stall)


@cocotb.test()
async def test_back_to_back(dut):
    """Random payloads with random TVALID gaps and TREADY stalls."""
    tb = bench(dut, gap=0.2, stall=0.3)
    tb.start()
    payloads = [tb.rng.randbytes(PAYLOAD_BYTES) for _ in range(PAYLOADS)]

    async def body():
        await tb.reset()
        for payload in payloads:
            tb.send_good(payload)
        await tb.wait_codewords(len(payloads))
        await ClockCycles(dut.clk, 20)

    await watchdog(body(), 1200 * (len(payloads) + 2))
    assert len(tb.received) == len(payloads)
    assert tb.errors == 0, f"{tb.errors} error pulses"
    for index, payload in enumerate(payloads):
        tb.check_codeword(index, tb.received[index], tb.expected[index], payload)


@cocotb.test()
async def test_throughput(dut):
    """Back-to-back payloads with no gaps keep both streams near one beat a cycle."""
    tb = bench(dut)
    tb.start()
    payloads = [tb.rng.randbytes(PAYLOAD_BYTES) for _ in range(4)]

    async def body():
        await tb.reset()
        for payload in payloads:
            tb.send_good(payload)
        await tb.wait_codewords(len(payloads))

    await watchdog(body(), 1000 * (len(payloads) + 2))
    for index, payload in enumerate(payloads):
        tb.check_codeword(index, tb.received[index], tb.expected[index], payload)

    # steady state: from the first beat of the second codeword to the end
    start = tb.out_cycles[CODEWORD_BEATS]
    beats = len(tb.out_cycles) - CODEWORD_BEATS
    cycles = tb.out_cycles[-1] - start + 1
    rate = beats / cycles
    dut._log.info(f"output {beats} beats in {cycles} cycles ({rate:.3f} a cycle)")
    assert rate >= 0.97, f"output rate {rate:.3f} beats a cycle"


def short_payload(rng):
    length = rng.randrange(1, PAYLOAD_BEATS)
    beats = [(rng.getrandbits(64), KEEP_FULL, 0) for _ in range(length)]
    beats[-1] = (beats[-1][0], rng.choice([KEEP_FULL, KEEP_LAST]), 1)
    return beats


def long_payload(rng):
    beats = payload_beats(rng.randbytes(PAYLOAD_BYTES), rng)
    beats[-1] = (beats[-1][0], KEEP_LAST, 0)
    extra = [(rng.getrandbits(64), KEEP_FULL, 0) for _ in range(rng.randrange(1, 40))]
    extra[-1] = (extra[-1][0], KEEP_FULL, 1)
    return beats + extra


def wrong_last_keep(rng):
    beats = payload_beats(rng.randbytes(PAYLOAD_BYTES), rng)
    keep = rng.choice([KEEP_FULL, 0x07, 0x1F, 0x00, 0xF0])
    beats[-1] = (beats[-1][0], keep, 1)
    return beats


def wrong_middle_keep(rng):
    beats = payload_beats(rng.randbytes(PAYLOAD_BYTES), rng)
    position = rng.randrange(0, PAYLOAD_BEATS - 1)
    beats[position] = (beats[position][0], 0x7F, 0)
    return beats


@cocotb.test()
async def test_wrong_length(dut):
    """Every malformed payload pulses enc_error once and leaves no codeword."""
    tb = bench(dut, gap=0.1, stall=0.2)
    tb.start()
    bad = [
        [(tb.rng.getrandbits(64), KEEP_FULL, 1)],
        short_payload(tb.rng),
        long_payload(tb.rng),
        wrong_last_keep(tb.rng),
        wrong_middle_keep(tb.rng),
    ]
    payloads = [tb.rng.randbytes(PAYLOAD_BYTES) for _ in bad]

    async def body():
        await tb.reset()
        for beats, payload in zip(bad, payloads):
            tb.send_raw(beats)
            tb.send_good(payload)
        await tb.wait_codewords(len(payloads))
        await ClockCycles(dut.clk, 50)

    await watchdog(body(), 1400 * (len(payloads) + 2))
    assert tb.errors == len(bad), f"{tb.errors} error pulses for {len(bad)} bad payloads"
    assert len(tb.received) == len(payloads), f"{len(tb.received)} codewords"
    for index, payload in enumerate(payloads):
        tb.check_codeword(index, tb.received[index], tb.expected[index], payload)


@cocotb.test()
async def test_reset_mid_frame(dut):
    """A reset cuts off both streams, and the encoder starts clean."""
    tb = bench(dut, gap=0.1, stall=0.2)
    tb.start()
    first = [tb.rng.randbytes(PAYLOAD_BYTES) for _ in range(3)]
    after = [tb.rng.randbytes(PAYLOAD_BYTES) for _ in range(2)]

    async def body():
        await tb.reset()
        for payload in first:
            tb.send_good(payload)
        # reset with the third payload half in and the first codeword half out
        while tb.accepted < 2 * PAYLOAD_BEATS + PAYLOAD_BEATS // 2 or not tb.partial:
            await RisingEdge(dut.clk)
        before = len(tb.received)
        tb.drop_input()
        await tb.reset(cycles=4)
        assert tb.cut == 1, "the codeword in progress was not cut off"
        tb.expected = tb.expected[:before]
        for payload in after:
            tb.send_good(payload)
        await tb.wait_codewords(before + len(after))
        await ClockCycles(dut.clk, 20)
        return before

    before = await with_timeout(body(), 1200 * 8 * CLOCK_PS, "ps")
    assert tb.errors == 0
    assert len(tb.received) == before + len(after)
    for index in range(before):
        tb.check_codeword(index, tb.received[index], tb.expected[index], first[index])
    for offset, payload in enumerate(after):
        index = before + offset
        tb.check_codeword(index, tb.received[index], tb.expected[index], payload)


@cocotb.test()
async def test_beat_after_reset(dut):
    """A beat presented in the first cycle after reset is taken normally."""
    tb = bench(dut, stall=0.1)
    tb.start()
    payload = tb.rng.randbytes(PAYLOAD_BYTES)

    async def body():
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await RisingEdge(dut.clk)
        tb.send_good(payload)
        tb._drive_input()
        dut.rst_n.value = 1
        await tb.wait_codewords(1)
        await ClockCycles(dut.clk, 20)

    await watchdog(body(), 2000)
    assert tb.errors == 0
    assert len(tb.received) == 1
    tb.check_codeword(0, tb.received[0], tb.expected[0], payload)
