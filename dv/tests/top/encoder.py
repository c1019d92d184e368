import random

import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import (ConfigDB, uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer)

from mtmodel import code_tables
from mtmodel.tlm import (CODE_A, ENC_BYTES_PER_BEAT, ENC_KEEP_ALL, ENC_LAST_KEEP, ENC_PAYLOAD_BEATS_OF, PAYLOAD_OF,
                         Codeword, payload_code)
from timing import cycle_now

# framing faults of a payload
GOOD = "good"
SHORT = "short"
LONG = "long"
LAST_KEEP = "last_keep"
MIDDLE_KEEP = "middle_keep"
FULL_LAST = "full_last"


class PayloadItem(uvm_sequence_item):
    """Beats (data, keep, last) of one payload, well formed or with a framing fault."""

    def __init__(self, name="payload", beats=(), label=GOOD):
        super().__init__(name)
        self.beats = list(beats)
        self.label = label
        self.first_cycle = None
        self.last_cycle = None
        self.cut = False

    def __str__(self):
        return f"payload {self.label} {len(self.beats)} beats"


def payload_beats(payload, fault=GOOD, rng=None):
    """Splits a payload of either code into 64-bit beats; bytes outside TKEEP carry random junk."""
    rng = rng or random.Random(0)
    data = bytes(payload) + bytes(rng.getrandbits(8) for _ in range(4))
    count = ENC_PAYLOAD_BEATS_OF[payload_code(payload)]
    beats = []
    for index in range(count):
        word = int.from_bytes(data[ENC_BYTES_PER_BEAT * index:ENC_BYTES_PER_BEAT * (index + 1)], "little")
        keep = ENC_LAST_KEEP if index == count - 1 else ENC_KEEP_ALL
        beats.append([word, keep, 0])
    if fault == SHORT:
        beats = beats[:rng.randint(1, count - 1)]
    elif fault == LONG:
        beats = beats[:-1] + [[rng.getrandbits(64), ENC_KEEP_ALL, 0] for _ in range(rng.randint(1, 4))] + beats[-1:]
    elif fault == LAST_KEEP:
        beats[-1][1] = rng.choice((0x07, 0x1F, 0x01, 0x00))
    elif fault == MIDDLE_KEEP:
        beats[rng.randint(0, count - 2)][1] = rng.choice((0x7F, 0x0F, 0xFE))
    elif fault == FULL_LAST:
        beats[-1][1] = ENC_KEEP_ALL
    beats[-1][2] = 1
    return [tuple(beat) for beat in beats]


def random_payload(rng, code=CODE_A):
    return bytes(rng.getrandbits(8) for _ in range(PAYLOAD_OF[code]))


class PayloadSequence(uvm_sequence):
    def __init__(self, name="payloads", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class EncoderSource(uvm_driver):
    """Drives s_axis_enc with random idle cycles; a reset abandons the payload in progress."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.gap_probability = 0.1
        self.busy = False

    def idle(self):
        dut = self.dut
        dut.s_axis_enc_tvalid.value = 0
        dut.s_axis_enc_tdata.value = 0
        dut.s_axis_enc_tkeep.value = 0
        dut.s_axis_enc_tlast.value = 0

    async def run_phase(self):
        dut = self.dut
        self.idle()
        while True:
            item = await self.seq_item_port.get_next_item()
            self.busy = True
            for index, (data, keep, last) in enumerate(item.beats):
                while random.random() < self.gap_probability:
                    dut.s_axis_enc_tvalid.value = 0
                    await RisingEdge(dut.clk)
                dut.s_axis_enc_tdata.value = data
                dut.s_axis_enc_tkeep.value = keep
                dut.s_axis_enc_tlast.value = last
                dut.s_axis_enc_tvalid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    if dut.rst_n.value != 1:
                        item.cut = True
                        break
                    if dut.s_axis_enc_tready.value == 1:
                        break
                if item.cut:
                    break
                if index == 0:
                    item.first_cycle = cycle_now()
            item.last_cycle = cycle_now()
            self.idle()
            self.busy = False
            self.seq_item_port.item_done()


class EncoderSink(uvm_driver):
    """Drives m_axis_enc_tready high with a set probability."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ready_probability = 0.7

    async def run_phase(self):
        dut = self.dut
        dut.m_axis_enc_tready.value = 0
        while True:
            if self.ready_probability in (0.0, 1.0):
                await ClockCycles(dut.clk, 16)
            elif dut.m_axis_enc_tvalid.value != 1:
                await RisingEdge(dut.m_axis_enc_tvalid)
            else:
                await RisingEdge(dut.clk)
            dut.m_axis_enc_tready.value = int(random.random() < self.ready_probability)


class EncoderInputMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ap = uvm_analysis_port("ap", self)
        self.beats = 0

    async def run_phase(self):
        dut = self.dut
        while True:
            if dut.s_axis_enc_tvalid.value != 1:
                await RisingEdge(dut.s_axis_enc_tvalid)
            await RisingEdge(dut.clk)
            if dut.s_axis_enc_tvalid.value == 1 and dut.s_axis_enc_tready.value == 1 and dut.rst_n.value == 1:
                self.beats += 1
                self.ap.write((cycle_now(), dut.s_axis_enc_tdata.value.to_unsigned(),
                               dut.s_axis_enc_tkeep.value.to_unsigned(), int(dut.s_axis_enc_tlast.value)))


class EncoderOutputMonitor(uvm_monitor):
    """Assembles codewords, drops one cut by reset, and checks that TVALID and the payload hold."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ap = uvm_analysis_port("ap", self)
        self.protocol_errors = []
        self.beats = 0
        self.dropped = 0

    def protocol(self, text):
        self.protocol_errors.append(f"cycle {cycle_now()}: {text}")
        self.logger.error(self.protocol_errors[-1])

    async def run_phase(self):
        dut = self.dut
        # a top without the sideband port leaves user at None, and the scoreboard fails every codeword
        sideband = getattr(dut, "m_axis_enc_tuser", None)
        if sideband is None:
            self.protocol("m_axis_enc_tuser is not a port of the top")
        data, keep, user, cycles = [], [], [], []
        held = None
        while True:
            if not data and held is None and dut.m_axis_enc_tvalid.value != 1:
                await RisingEdge(dut.m_axis_enc_tvalid)
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                if data:
                    self.dropped += 1
                data, keep, user, cycles = [], [], [], []
                held = None
                continue
            valid = dut.m_axis_enc_tvalid.value == 1
            beat = None
            if valid:
                beat = (dut.m_axis_enc_tdata.value.to_unsigned(), dut.m_axis_enc_tkeep.value.to_unsigned(),
                        int(dut.m_axis_enc_tlast.value),
                        None if sideband is None else sideband.value.to_unsigned())
            if held is not None:
                if not valid:
                    self.protocol("m_axis_enc_tvalid dropped before the transfer")
                elif beat != held:
                    self.protocol("m_axis_enc payload changed before the transfer")
                held = None
            if not valid:
                continue
            if dut.m_axis_enc_tready.value != 1:
                held = beat
                continue
            self.beats += 1
            data.append(beat[0])
            keep.append(beat[1])
            user.append(beat[3])
            cycles.append(cycle_now())
            if beat[2]:
                self.ap.write(Codeword(data, keep, cycles, None if sideband is None else user))
                data, keep, user, cycles = [], [], [], []


class EncoderAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.source = EncoderSource("source", self)
        self.sink = EncoderSink("sink", self)
        self.input_monitor = EncoderInputMonitor("input_monitor", self)
        self.output_monitor = EncoderOutputMonitor("output_monitor", self)

    def connect_phase(self):
        self.source.seq_item_port.connect(self.sequencer.seq_item_export)

    async def send(self, items):
        await PayloadSequence("payloads", items).start(self.sequencer)


class ParityCheck:
    """H c over GF(2) with H expanded from the base matrix of a code, apart from the code model."""

    def __init__(self, code=CODE_A):
        base = np.array(code_tables.BASE if code == CODE_A else code_tables.BASE_B, dtype=np.int64)
        z = code_tables.Z
        rows, cols = np.nonzero(base >= 0)
        shifts = base[rows, cols]
        lanes = np.arange(z)
        # check z r + j is connected to bit z c + (j + s) mod z
        self.checks = (rows[:, None] * z + lanes[None, :]).ravel()
        self.bits = (cols[:, None] * z + (lanes[None, :] + shifts[:, None]) % z).ravel()
        self.rows = base.shape[0] * z
        self.length = base.shape[1] * z

    def unsatisfied(self, codeword_bytes):
        bits = np.unpackbits(np.frombuffer(bytes(codeword_bytes), dtype=np.uint8), bitorder="little")
        if len(bits) != self.length:
            return None
        counts = np.bincount(self.checks, weights=bits[self.bits], minlength=self.rows)
        return int(np.count_nonzero(counts.astype(np.int64) & 1))
