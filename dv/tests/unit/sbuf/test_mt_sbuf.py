import random
import re
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from mtmodel.tlm import pack_beats

# channel layouts of the interface and micro-architecture documents
NUM_SLOTS = 6
NUM_BANKS = 8
BLOCKS = 144
INFO_BLOCKS = 132
LANES = 256
GROUP_LANES = 32
SECTOR_BEATS = 4608
SECTOR_SAMPLES = 8 * SECTOR_BEATS
LINE_RATE_CYCLES = 7373

READERS = 2
SMP_READER_W = 224
SMP_WORD_W = READERS * SMP_READER_W
START_BIT = 8
READER1_FLAGS_LSB = 9
READER1_DATA_LSB = 48
LLR_WORD_W = 192
HD_WORD_W = 256


def header_value(name):
    """A plain integer localparam of the channel layout header."""
    text = (Path(__file__).resolve().parents[4] / "rtl" / "include" / "mt_params.vh").read_text()
    return int(re.search(rf"^\s*localparam\s+{name}\s*=\s*(\d+);", text, re.M).group(1))


# the parameter set grows with its fields, so its width comes from the header
PSET_W = header_value("PSET_W")

BA_SLOT_LSB = 0
BA_EN_LSB = 3
BA_BLOCKS_LSB = 11
BA_REQ_W = 75
HD_SLOT_LSB = 0
HD_BLOCK_LSB = 3
HD_REQ_W = 11

SEV_START = 0
SEV_FILLED = 1
SEV_PSET_LSB = 14
SEV_VERSION_LSB = SEV_PSET_LSB + PSET_W
VERSION_W = 8

LSR_SLOT_LSB = 0
LSR_BLOCK_LSB = 3
LSR_GROUP_LSB = 11

CLOCK_NS = 2

# handshakes of every port but the training reads
TRACED = ("s_axis_tready", "sch_grant_stop", "sbf_sev_valid", "sch_kill_sbf_stop",
          "det_srd_req_stop", "sbf_srd_rsp_valid", "det_lrd_req_stop", "sbf_dlrd_rsp_valid",
          "det_lwr_stop", "dec_lrd_req_stop", "sbf_clrd_rsp_valid", "dec_lwr_stop",
          "dec_hwr_stop", "out_hrd_req_stop", "sbf_hrd_rsp_valid")


_driven = {}


def put(handle, value):
    """Drive a signal, skipping the write when it already holds the value."""
    key = id(handle)
    if _driven.get(key) != value:
        handle.value = value
        _driven[key] = value


def ba_request(slot, enables, blocks):
    value = (slot << BA_SLOT_LSB) | (enables << BA_EN_LSB)
    for bank, block in enumerate(blocks):
        value |= block << (BA_BLOCKS_LSB + 8 * bank)
    return value


def bank_words(value, width):
    mask = (1 << width) - 1
    return [(value >> (bank * width)) & mask for bank in range(NUM_BANKS)]


def read_wide(handle, width):
    """Words per bank of a response, None for a bank with unknown bits."""
    text = str(handle.value)
    if text.count("0") + text.count("1") == len(text):
        return bank_words(int(text, 2), width)
    words = []
    for bank in range(NUM_BANKS):
        chunk = text[len(text) - (bank + 1) * width:len(text) - bank * width]
        words.append(int(chunk, 2) if chunk.count("0") + chunk.count("1") == width else None)
    return words


class Sector:
    """Samples and erasure flags of one sector for both readers, with their
    packed forms. Reader 0 draws first, so its values do not depend on
    reader 1's. Readers can be given as arrays of samples and flags."""

    def __init__(self, rng, tag, readers=None):
        self.tag = tag
        generator = np.random.default_rng(rng.getrandbits(32))
        if readers is None:
            readers = []
            for _ in range(READERS):
                samples = generator.integers(0, 64, SECTOR_SAMPLES, dtype=np.int64)
                erased = (generator.random(SECTOR_SAMPLES) < 0.05).astype(np.int64)
                readers.append((samples, erased))
        self.samples, self.erased = readers[0]
        shifts = np.arange(8, dtype=np.int64)
        self.data = [0] * SECTOR_BEATS
        self.flags = [0] * SECTOR_BEATS
        self._lanes = []
        for reader, (samples, erased) in enumerate(readers):
            per_beat_samples = samples.reshape(SECTOR_BEATS, 8)
            per_beat_erased = erased.reshape(SECTOR_BEATS, 8)
            data = (per_beat_samples << (6 * shifts)).sum(axis=1)
            flags = (per_beat_erased << shifts).sum(axis=1)
            data_shift = reader * READER1_DATA_LSB
            flag_shift = reader * READER1_FLAGS_LSB
            self.data = [old | int(v) << data_shift for old, v in zip(self.data, data)]
            self.flags = [old | int(v) << flag_shift for old, v in zip(self.flags, flags)]
            self._lanes.append([int(v) for v in (erased << 6) | samples])

    def reader_word(self, reader, block, group):
        first = block * LANES + group * GROUP_LANES
        value = 0
        for lane in range(GROUP_LANES):
            value |= self._lanes[reader][first + lane] << (7 * lane)
        return value

    def word(self, block, group):
        value = 0
        for reader in range(READERS):
            value |= self.reader_word(reader, block, group) << (reader * SMP_READER_W)
        return value

    def beats(self, count=SECTOR_BEATS, start=True, last_at=SECTOR_BEATS - 1, offset=0):
        """Beats offset to offset + count - 1, start bit on beat 0 if asked."""
        result = []
        for index in range(offset, offset + count):
            beat_index = index % SECTOR_BEATS
            user = self.flags[beat_index]
            if index == 0 and start:
                user |= 1 << START_BIT
            result.append(
                {
                    "data": self.data[beat_index],
                    "user": user,
                    "tid": self.tag if index == 0 else 0,
                    "last": int(index == last_at),
                    "sector": self,
                    "index": index,
                }
            )
        return result


class Stream:
    """AXI4-Stream source with a beat rate in beats per cycle."""

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.beats = deque()
        self.rate = 1.0
        self.gap_chance = 0.0
        self.tokens = 0.0
        self.current = None
        self.stalls = 0
        self.first_accept = None
        self.accepted = 0
        self.start_psets = []
        self.on_accept = None

    def reset(self):
        self.tokens = 0.0

    def drive(self):
        dut = self.dut
        self.tokens = min(self.tokens + self.rate, 64.0)
        if self.current is None and self.beats and self.tokens >= 1.0:
            if self.tb.rng.random() >= self.gap_chance:
                self.current = self.beats.popleft()
                self.tokens -= 1.0
        if self.current is None:
            put(dut.s_axis_tvalid, 0)
            return
        beat = self.current
        put(dut.s_axis_tvalid, 1)
        put(dut.s_axis_tdata, beat["data"])
        put(dut.s_axis_tuser, beat["user"])
        put(dut.s_axis_tid, beat["tid"])
        put(dut.s_axis_tlast, beat["last"])

    def sample(self):
        if self.current is None:
            return
        if not self.tb.in_reset and int(self.dut.s_axis_tready.value):
            beat = self.current
            self.current = None
            self.accepted += 1
            if self.first_accept is None:
                self.first_accept = self.tb.cycle
            if beat["user"] >> START_BIT & 1:
                self.start_psets.append((beat["tid"], self.tb.pset, self.tb.version))
                self.tb.sched.unbound.append((beat["tid"], self.tb.cycle))
            beat["cycle"] = self.tb.cycle
            if self.on_accept:
                self.on_accept(beat)
        elif self.first_accept is not None and not self.tb.in_reset:
            self.stalls += 1


class Sched:
    """Grant, sector event and kill sides of the scheduler."""

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.stop_chance = 0.0
        self.kill_tags = set()
        self.late_kill_tags = set()
        self.kill_delay = 40
        self.events = []
        self.slots = NUM_SLOTS
        self.bind_stop_chance = 0.0
        self.binds = []
        self.unbound = deque()
        self.reset()

    def reset(self):
        self.free = list(range(self.slots))
        self.unbound.clear()
        self.granted = None
        self.grant_pending = None
        self.open = {}
        self.kills = deque()
        self.kill_pending = None

    def release(self, slot):
        assert slot not in self.free
        self.free.append(slot)

    def drive(self):
        dut = self.dut
        rng = self.tb.rng
        if self.grant_pending is None and self.granted is None and self.free:
            self.grant_pending = rng.choice(self.free)
        put(dut.sch_grant_valid, int(self.grant_pending is not None))
        put(dut.sch_grant_data, self.grant_pending if self.grant_pending is not None else 0)

        if self.kill_pending is None and self.kills and self.kills[0][0] <= self.tb.cycle:
            self.kill_pending = self.kills.popleft()[1]
        put(dut.sch_kill_sbf_valid, int(self.kill_pending is not None))
        put(dut.sch_kill_sbf_data, self.kill_pending if self.kill_pending is not None else 0)

        put(dut.sbf_sev_stop, int(rng.random() < self.stop_chance))
        put(dut.sbf_bind_stop, int(rng.random() < self.bind_stop_chance))

    def sample(self):
        dut = self.dut
        if self.grant_pending is not None and not int(dut.sch_grant_stop.value):
            self.free.remove(self.grant_pending)
            self.tb.stable.pop(self.grant_pending, None)
            self.granted = self.grant_pending
            self.grant_pending = None

        if self.kill_pending is not None and not int(dut.sch_kill_sbf_stop.value):
            self.kill_pending = None

        # every accepted start beat binds once, in order of acceptance
        if int(dut.sbf_bind_valid.value) and not int(dut.sbf_bind_stop.value):
            tag = int(dut.sbf_bind_data.value)
            assert self.unbound, f"binding of tag {tag:#x} without an accepted start beat"
            expected, accepted = self.unbound.popleft()
            assert tag == expected, f"binding of tag {tag:#x}, next accepted start beat has {expected:#x}"
            self.binds.append((tag, accepted, self.tb.cycle))

        if int(dut.sbf_sev_valid.value) and not int(dut.sbf_sev_stop.value):
            value = int(str(dut.sbf_sev_data.value), 2)
            kind = value & 1
            slot = (value >> 1) & 7
            if kind == SEV_START:
                tag = (value >> 4) & 0xFF
                pset = (value >> SEV_PSET_LSB) & ((1 << PSET_W) - 1)
                version = (value >> SEV_VERSION_LSB) & ((1 << VERSION_W) - 1)
                assert slot == self.granted, f"START in slot {slot}, granted {self.granted}"
                assert slot not in self.open, f"second START in slot {slot}"
                self.granted = None
                self.open[slot] = tag
                self.events.append(("start", tag, pset, version, self.tb.cycle))
                if tag in self.kill_tags:
                    self.kills.append((self.tb.cycle + self.kill_delay, slot))
            else:
                assert slot in self.open, f"FILLED in slot {slot} without a START"
                tag = self.open.pop(slot)
                length_ok = (value >> 12) & 1
                killed = (value >> 13) & 1
                assert value >> SEV_PSET_LSB == 0, f"FILLED of tag {tag:#x} carries a set or a version"
                self.events.append(("filled", tag, length_ok, killed))
                # a kill for a slot that is no longer filling must be dropped
                if tag in self.late_kill_tags:
                    self.kills.append((self.tb.cycle + 1, slot))
                self.tb.sector_filled(slot, tag, length_ok, killed)


class SampleReader:
    """Detector sample reads: at most six a 32-cycle frame."""

    FRAME = 32
    PER_FRAME = 6

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.requests = deque()
        self.random_source = None
        self.pattern = None
        self.reset()
        self.compared = 0

    def reset(self):
        self.requests.clear()
        self.pending = None
        self.expected = deque()
        self.frame = -1
        self.issued = 0
        self.frame_cycles = set()

    def readback(self, slot, sector, done):
        for block in range(BLOCKS):
            expected = [sector.word(block, (bank - block) % NUM_BANKS) for bank in range(NUM_BANKS)]
            last = done if block == BLOCKS - 1 else None
            self.requests.append((ba_request(slot, 0xFF, [block] * NUM_BANKS), expected, last))

    def drive(self):
        rng = self.tb.rng
        frame = self.tb.cycle // self.FRAME
        if frame != self.frame:
            self.frame = frame
            self.issued = 0
            self.frame_cycles = set(rng.sample(range(self.FRAME), self.PER_FRAME))
        if self.pattern is not None:
            issue = self.pattern(self.tb.cycle)
        else:
            issue = (self.tb.cycle % self.FRAME) in self.frame_cycles
        if self.pending is None and issue:
            if self.requests:
                self.pending = self.requests.popleft()
            elif self.random_source:
                self.pending = self.random_source()
        put(self.dut.det_srd_req_valid, int(self.pending is not None))
        put(self.dut.det_srd_req_data, self.pending[0] if self.pending else 0)
        put(self.dut.sbf_srd_rsp_stop, 0)

    def sample(self):
        dut = self.dut
        if self.pending is not None and not int(dut.det_srd_req_stop.value):
            self.expected.append(self.pending)
            self.pending = None
        if int(dut.sbf_srd_rsp_valid.value):
            assert self.expected, "sample response without a request"
            request, expected, done = self.expected.popleft()
            words = read_wide(dut.sbf_srd_rsp_data, SMP_WORD_W)
            enables = (request >> BA_EN_LSB) & 0xFF
            for bank in range(NUM_BANKS):
                if (enables >> bank) & 1 and expected[bank] is not None:
                    assert words[bank] == expected[bank], (
                        f"sample read slot {request & 7} bank {bank}: "
                        f"expected {expected[bank]:#x}, seen {words[bank]}"
                    )
                    self.compared += 1
            if done:
                done()

    @property
    def idle(self):
        return not self.requests and self.pending is None and not self.expected


class Meetings:
    """Accesses of one word by two requesters a few cycles apart."""

    WINDOW = 3

    def __init__(self, tb):
        self.tb = tb
        self.last_read = {}
        self.last_write = {}
        self.read_after_write = 0
        self.write_after_read = 0

    def _near(self, last, key, requester):
        seen = last.get(key)
        return seen is not None and seen[1] != requester and self.tb.cycle - seen[0] < self.WINDOW

    def read(self, key, requester):
        if self._near(self.last_write, key, requester):
            self.read_after_write += 1
        self.last_read[key] = (self.tb.cycle, requester)

    def write(self, key, requester):
        if self._near(self.last_read, key, requester):
            self.write_after_read += 1
        self.last_write[key] = (self.tb.cycle, requester)


class Memory:
    """Reference contents of the LLR and hard-decision arrays."""

    def __init__(self, tb):
        self.llr = {}
        self.llr_keys = []
        self.hd = {}
        self.hd_keys = []
        self.llr_meetings = Meetings(tb)
        self.hd_meetings = Meetings(tb)

    def write_llr(self, key, data):
        if key not in self.llr:
            self.llr_keys.append(key)
        self.llr[key] = data

    def write_hd(self, key, data):
        if key not in self.hd:
            self.hd_keys.append(key)
        self.hd[key] = data


class LlrPort:
    """One LLR requester, reads and writes with a share of the cycles."""

    def __init__(self, tb, name, memory, chance, frame_limit, whole_block):
        self.tb = tb
        self.dut = tb.dut
        self.memory = memory
        self.chance = chance
        self.frame_limit = frame_limit
        self.whole_block = whole_block
        if name == "det":
            self.read_valid, self.read_stop, self.read_data = (
                tb.dut.det_lrd_req_valid, tb.dut.det_lrd_req_stop, tb.dut.det_lrd_req_data)
            self.write_valid, self.write_stop, self.write_data = (
                tb.dut.det_lwr_valid, tb.dut.det_lwr_stop, tb.dut.det_lwr_data)
            self.rsp_valid, self.rsp_stop, self.rsp_data = (
                tb.dut.sbf_dlrd_rsp_valid, tb.dut.sbf_dlrd_rsp_stop, tb.dut.sbf_dlrd_rsp_data)
        else:
            self.read_valid, self.read_stop, self.read_data = (
                tb.dut.dec_lrd_req_valid, tb.dut.dec_lrd_req_stop, tb.dut.dec_lrd_req_data)
            self.write_valid, self.write_stop, self.write_data = (
                tb.dut.dec_lwr_valid, tb.dut.dec_lwr_stop, tb.dut.dec_lwr_data)
            self.rsp_valid, self.rsp_stop, self.rsp_data = (
                tb.dut.sbf_clrd_rsp_valid, tb.dut.sbf_clrd_rsp_stop, tb.dut.sbf_clrd_rsp_data)
        self.name = name
        self.enabled = False
        self.independent = False
        self.slots = range(NUM_SLOTS)
        self.blocks = range(BLOCKS)
        self.compared = 0
        self.reads = 0
        self.writes = 0
        self.reset()

    def reset(self):
        self.read = None
        self.write = None
        self.expected = deque()
        self.frame = -1
        self.issued = 0

    def _address(self):
        rng = self.tb.rng
        slot = rng.choice(self.slots)
        if self.whole_block:
            return slot, 0xFF, [rng.choice(self.blocks)] * NUM_BANKS
        enables = rng.randrange(1, 256)
        return slot, enables, [rng.choice(self.blocks) for _ in range(NUM_BANKS)]

    def _new_read(self):
        rng = self.tb.rng
        written = self.memory.llr_keys
        if written and rng.random() < 0.8:
            slot, bank, block = rng.choice(written)
            if self.whole_block:
                blocks = [block] * NUM_BANKS
                enables = 0xFF
            else:
                blocks = [rng.choice(self.blocks) for _ in range(NUM_BANKS)]
                blocks[bank] = block
                enables = rng.randrange(1, 256) | (1 << bank)
            return slot, enables, blocks
        return self._address()

    def _new_write(self):
        slot, enables, blocks = self._address()
        data = [self.tb.rng.getrandbits(LLR_WORD_W) for _ in range(NUM_BANKS)]
        return slot, enables, blocks, data

    def drive(self):
        rng = self.tb.rng
        frame = self.tb.cycle // 32
        if frame != self.frame:
            self.frame = frame
            self.issued = 0
        room = self.frame_limit is None or self.issued < self.frame_limit
        if self.enabled and room and rng.random() < self.chance:
            if self.independent:
                # read and write channels issue on their own, often together
                if self.read is None and rng.random() < 0.7:
                    self.read = self._new_read()
                    self.issued += 1
                if self.write is None and rng.random() < 0.7:
                    self.write = self._new_write()
                    self.issued += 1
            elif self.read is None and self.write is None:
                if rng.random() < 0.5:
                    self.read = self._new_read()
                else:
                    self.write = self._new_write()
                self.issued += 1
        put(self.read_valid, int(self.read is not None))
        if self.read is not None:
            put(self.read_data, ba_request(*self.read))
        put(self.write_valid, int(self.write is not None))
        if self.write is not None:
            slot, enables, blocks, data = self.write
            value = ba_request(slot, enables, blocks)
            for bank in range(NUM_BANKS):
                value |= data[bank] << (BA_REQ_W + LLR_WORD_W * bank)
            put(self.write_data, value)
        put(self.rsp_stop, 0)

    def accept_read(self):
        slot, enables, blocks = self.read
        expected = [
            self.memory.llr.get((slot, bank, blocks[bank])) if (enables >> bank) & 1 else None
            for bank in range(NUM_BANKS)
        ]
        for bank in range(NUM_BANKS):
            if (enables >> bank) & 1:
                self.memory.llr_meetings.read((slot, bank, blocks[bank]), self.name)
        self.expected.append((slot, expected))
        self.read = None
        self.reads += 1

    def accept_write(self):
        slot, enables, blocks, data = self.write
        for bank in range(NUM_BANKS):
            if (enables >> bank) & 1:
                self.memory.write_llr((slot, bank, blocks[bank]), data[bank])
                self.memory.llr_meetings.write((slot, bank, blocks[bank]), self.name)
        self.write = None
        self.writes += 1

    def check_response(self):
        if int(self.rsp_valid.value):
            assert self.expected, "LLR response without a request"
            slot, expected = self.expected.popleft()
            words = read_wide(self.rsp_data, LLR_WORD_W)
            for bank in range(NUM_BANKS):
                if expected[bank] is not None:
                    assert words[bank] == expected[bank], (
                        f"LLR read slot {slot} bank {bank}: expected {expected[bank]:#x}, "
                        f"seen {words[bank]}"
                    )
                    self.compared += 1

    @property
    def idle(self):
        return self.read is None and self.write is None and not self.expected


class HdPorts:
    """Decoder hard-decision writes and delivery reads."""

    def __init__(self, tb, memory):
        self.tb = tb
        self.dut = tb.dut
        self.memory = memory
        self.enabled = False
        self.write_chance = 0.3
        self.read_chance = 0.6
        self.slots = range(NUM_SLOTS)
        self.blocks = range(INFO_BLOCKS)
        self.read_keys = None
        self.compared = 0
        # unloads of whole sectors and a delivery that drains a word each
        # two cycles from a buffer of four, as the decoder and mt_out do
        self.unloads = False
        self.unload_every = 400
        self.unload_start = 200
        self.delivery_room = 4
        self.reset()

    def reset(self):
        self.write = None
        self.read = None
        self.expected = deque()
        self.plan = deque()
        self.buffered = 0
        self.unloading = None

    def unload(self, slot):
        self.unloading = slot
        for block in range(INFO_BLOCKS):
            self.plan.append((slot, block, self.tb.rng.getrandbits(HD_WORD_W)))

    def drive(self):
        rng = self.tb.rng
        dut = self.dut
        keys = self.read_keys if self.read_keys is not None else self.memory.hd_keys
        if self.write is None and self.plan:
            self.write = self.plan.popleft()
        if self.unloads:
            since = self.tb.cycle - self.unload_start
            if self.enabled and since >= 0 and since % self.unload_every == 0:
                self.unload(rng.choice(self.slots))
            if self.buffered and self.tb.cycle % 2 == 0:
                self.buffered -= 1
            # delivery reads a slot that is done, never the one unloading
            claimed = self.buffered + len(self.expected) + int(self.read is not None)
            if self.enabled and self.read is None and keys and claimed < self.delivery_room:
                key = rng.choice(keys)
                if key[0] != self.unloading:
                    self.read = key
        else:
            if self.enabled and self.write is None and rng.random() < self.write_chance:
                self.write = (rng.choice(self.slots), rng.choice(self.blocks),
                              rng.getrandbits(HD_WORD_W))
            if self.enabled and self.read is None and keys and rng.random() < self.read_chance:
                self.read = rng.choice(keys)
        put(dut.dec_hwr_valid, int(self.write is not None))
        if self.write is not None:
            slot, block, data = self.write
            put(dut.dec_hwr_data, slot | (block << HD_BLOCK_LSB) | (data << HD_REQ_W))
        put(dut.out_hrd_req_valid, int(self.read is not None))
        if self.read is not None:
            slot, block = self.read
            put(dut.out_hrd_req_data, slot | (block << HD_BLOCK_LSB))
        put(dut.sbf_hrd_rsp_stop, 0)

    def sample(self):
        dut = self.dut
        # a read accepted in the cycle of a write sees the old word
        if self.read is not None and not int(dut.out_hrd_req_stop.value):
            self.expected.append((self.read, self.memory.hd[self.read]))
            self.memory.hd_meetings.read(self.read, "out")
            self.read = None
        if self.write is not None and not int(dut.dec_hwr_stop.value):
            slot, block, data = self.write
            self.memory.write_hd((slot, block), data)
            self.memory.hd_meetings.write((slot, block), "dec")
            self.write = None
        if int(dut.sbf_hrd_rsp_valid.value):
            assert self.expected, "hard-decision response without a request"
            (slot, block), data = self.expected.popleft()
            text = str(dut.sbf_hrd_rsp_data.value)
            seen = int(text, 2) if text.count("0") + text.count("1") == len(text) else text
            assert seen == data, f"hard-decision read slot {slot} block {block}: expected {data:#x}, seen {seen}"
            self.compared += 1
            if self.unloads:
                self.buffered += 1

    @property
    def idle(self):
        return self.write is None and self.read is None and not self.expected and not self.plan


class LmsPort:
    """Training reads of the sample and hard-decision arrays. It draws from a
    generator of its own, so the other requesters see the same stimulus
    whether it runs or not. With single set it keeps one request of each
    kind open and records how long each took."""

    def __init__(self, tb, seed):
        self.tb = tb
        self.dut = tb.dut
        self.rng = random.Random(seed)
        self.enabled = False
        self.single = False
        self.stop_chance = 0.0
        self.sample_source = None
        self.decision_source = None
        self.sample_latency = []
        self.decision_latency = []
        self.sample_compared = 0
        self.decision_compared = 0
        self.reset()

    def reset(self):
        self.sample_request = None
        self.decision_request = None
        self.sample_open = deque()
        self.decision_open = deque()
        self.sample_stop = 0
        self.decision_stop = 0

    def drive(self):
        dut = self.dut
        rng = self.rng
        if self.enabled and self.sample_request is None and self.sample_source:
            if not (self.single and self.sample_open):
                self.sample_request = self.sample_source(rng)
        if self.enabled and self.decision_request is None and self.decision_source:
            if not (self.single and self.decision_open):
                self.decision_request = self.decision_source(rng)
        put(dut.lms_smp_req_valid, int(self.sample_request is not None))
        put(dut.lms_smp_req_data, self.sample_request[0] if self.sample_request else 0)
        put(dut.lms_hd_req_valid, int(self.decision_request is not None))
        put(dut.lms_hd_req_data, self.decision_request[0] if self.decision_request else 0)
        self.sample_stop = int(rng.random() < self.stop_chance)
        self.decision_stop = int(rng.random() < self.stop_chance)
        put(dut.sbf_lsmp_rsp_stop, self.sample_stop)
        put(dut.sbf_lhd_rsp_stop, self.decision_stop)

    def _response(self, handle, open_requests, name):
        text = str(handle.value)
        assert open_requests, f"training {name} word without a request"
        request, expected, cycle = open_requests.popleft()
        if expected is not None:
            seen = int(text, 2) if text.count("0") + text.count("1") == len(text) else text
            assert seen == expected, (
                f"training {name} read {request:#x}: expected {expected:#x}, seen {seen}")
        return expected is not None, self.tb.cycle - cycle

    def sample(self):
        dut = self.dut
        if self.sample_request is not None and not int(dut.lms_smp_req_stop.value):
            self.sample_open.append((*self.sample_request, self.tb.cycle))
            self.sample_request = None
        if self.decision_request is not None and not int(dut.lms_hd_req_stop.value):
            self.decision_open.append((*self.decision_request, self.tb.cycle))
            self.decision_request = None
        if int(dut.sbf_lsmp_rsp_valid.value) and not self.sample_stop:
            compared, latency = self._response(dut.sbf_lsmp_rsp_data, self.sample_open, "sample")
            self.sample_compared += compared
            self.sample_latency.append(latency)
        if int(dut.sbf_lhd_rsp_valid.value) and not self.decision_stop:
            compared, latency = self._response(dut.sbf_lhd_rsp_data, self.decision_open, "decision")
            self.decision_compared += compared
            self.decision_latency.append(latency)

    @property
    def idle(self):
        return (self.sample_request is None and self.decision_request is None and not self.sample_open
                and not self.decision_open)


def sample_request(slot, block, group):
    return (slot << LSR_SLOT_LSB) | (block << LSR_BLOCK_LSB) | (group << LSR_GROUP_LSB)


class LlrArbiterView:
    """Handshakes of both LLR requesters, with their order in one cycle."""

    def __init__(self, det, dec):
        self.det = det
        self.dec = dec

    def drive(self):
        self.det.drive()
        self.dec.drive()

    def sample(self):
        ports = (self.det, self.dec)
        reads = [p for p in ports if p.read is not None and not int(p.read_stop.value)]
        writes = [p for p in ports if p.write is not None and not int(p.write_stop.value)]
        # reads accepted in the cycle of a write see the old contents
        for port in reads:
            port.accept_read()
        for port in writes:
            port.accept_write()
        for port in ports:
            port.check_response()

    @property
    def idle(self):
        return self.det.idle and self.dec.idle


class Tb:
    def __init__(self, dut, seed, watchdog, power_up=True):
        _driven.clear()
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED * 1000 + seed)
        dut._log.info("stimulus seed %d", cocotb.RANDOM_SEED * 1000 + seed)
        self.watchdog = watchdog
        self.cycle = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.pset = 0
        self.version = 0
        self.stream = Stream(self)
        self.sched = Sched(self)
        self.reader = SampleReader(self)
        self.memory = Memory(self)
        self.det_llr = LlrPort(self, "det", self.memory, 0.5, 8, whole_block=False)
        self.dec_llr = LlrPort(self, "dec", self.memory, 0.8, None, whole_block=True)
        self.llr = LlrArbiterView(self.det_llr, self.dec_llr)
        self.hd = HdPorts(self, self.memory)
        self.lms = LmsPort(self, cocotb.RANDOM_SEED * 1000 + seed + 500)
        self.agents = [self.stream, self.sched, self.reader, self.llr, self.hd, self.lms]
        self.filled = []
        self.verified = []
        self.stable = {}
        self.expected_good = {}
        # sectors whose slots stay taken after their readback, as in training
        self.kept_tags = set()
        self.kept = {}
        self.trace = None
        if not power_up:
            # a testbench taking over a running one resets first, so that
            # dropping the valids is no retry rule broken
            put(dut.rst_n, 0)
        self.idle_inputs()
        if power_up:
            cocotb.start_soon(self.power_up())

    async def power_up(self):
        """rst_n falls before the first rising clock edge. At time zero it holds
        its random initial value and a falling edge is the only event that
        applies the asynchronous reset, so without one the first edge would
        check the random power-up state."""
        dut = self.dut
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        await Timer(CLOCK_NS // 2, unit="ns")
        put(dut.rst_n, 0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))

    def idle_inputs(self):
        dut = self.dut
        for name in ("s_axis_tvalid", "sch_grant_valid", "sch_kill_sbf_valid", "det_srd_req_valid",
                     "det_lrd_req_valid", "det_lwr_valid", "dec_lrd_req_valid", "dec_lwr_valid",
                     "dec_hwr_valid", "out_hrd_req_valid", "sbf_sev_stop", "sbf_bind_stop",
                     "sbf_srd_rsp_stop", "sbf_dlrd_rsp_stop", "sbf_clrd_rsp_stop", "sbf_hrd_rsp_stop",
                     "lms_smp_req_valid", "lms_hd_req_valid", "sbf_lsmp_rsp_stop",
                     "sbf_lhd_rsp_stop"):
            put(getattr(dut, name), 0)
        for name in ("s_axis_tdata", "s_axis_tuser", "s_axis_tid", "s_axis_tlast", "sch_grant_data",
                     "sch_kill_sbf_data", "det_srd_req_data", "det_lrd_req_data", "det_lwr_data",
                     "dec_lrd_req_data", "dec_lwr_data", "dec_hwr_data", "out_hrd_req_data",
                     "cfg_pset_normal", "cfg_lms_version", "lms_smp_req_data", "lms_hd_req_data"):
            put(getattr(dut, name), 0)

    def reset(self, cycles):
        """Assert reset from the next falling edge for this many cycles."""
        self.reset_cycles = cycles
        self.sched.events.append(("reset",))

    def sector_filled(self, slot, tag, length_ok, killed):
        self.filled.append((slot, tag, length_ok, killed))
        sector = self.expected_good.get(tag)
        if length_ok and not killed and sector is not None:
            def done(slot=slot, sector=sector):
                self.verified.append(sector.tag)
                if sector.tag in self.kept_tags:
                    self.kept[slot] = sector
                else:
                    self.stable[slot] = sector
                    self.sched.release(slot)
            self.reader.readback(slot, sector, done)
        else:
            self.sched.release(slot)

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle <= self.watchdog, f"watchdog: {self.watchdog} cycles passed"
        if self.reset_cycles:
            self.reset_cycles -= 1
            put(self.dut.rst_n, 0)
            if not self.in_reset:
                self.in_reset = True
                for agent in (self.sched, self.reader, self.det_llr, self.dec_llr, self.hd,
                              self.stream, self.lms):
                    agent.reset()
        else:
            put(self.dut.rst_n, 1)
            self.in_reset = False
        self.pset = self.rng.getrandbits(PSET_W)
        self.version = self.rng.getrandbits(VERSION_W)
        put(self.dut.cfg_pset_normal, self.pset)
        put(self.dut.cfg_lms_version, self.version)
        if self.in_reset:
            self.stream.drive()
            for name in ("sch_grant_valid", "sch_kill_sbf_valid", "det_srd_req_valid",
                         "det_lrd_req_valid", "det_lwr_valid", "dec_lrd_req_valid",
                         "dec_lwr_valid", "dec_hwr_valid", "out_hrd_req_valid",
                         "lms_smp_req_valid", "lms_hd_req_valid"):
                put(getattr(self.dut, name), 0)
        else:
            for agent in self.agents:
                agent.drive()
        await ReadOnly()
        if self.in_reset:
            assert not int(self.dut.s_axis_tready.value), "s_axis_tready high in reset"
            self.stream.sample()
        else:
            for agent in self.agents:
                agent.sample()
            if self.trace is not None:
                self.trace.append(tuple(int(getattr(self.dut, name).value) for name in TRACED))

    async def start(self, reset_cycles=4):
        self.reset_cycles = reset_cycles
        await self.step()

    async def run_until(self, predicate, extra=20):
        while not predicate():
            await self.step()
        for _ in range(extra):
            await self.step()

    def quiet(self):
        return (not self.stream.beats and self.stream.current is None and self.reader.idle
                and self.llr.idle and self.hd.idle and self.lms.idle and not self.sched.kills
                and self.sched.kill_pending is None and not self.sched.open)

    def check_events(self, expected):
        seen = []
        for event in self.sched.events:
            if event[0] == "start":
                seen.append(("start", event[1]))
            else:
                seen.append(event)
        assert seen == expected, f"sector events\nexpected {expected}\nseen     {seen}"

    def check_psets(self):
        starts = [event for event in self.sched.events if event[0] == "start"]
        assert len(starts) == len(self.stream.start_psets), (
            f"{len(starts)} START events for {len(self.stream.start_psets)} start beats")
        for event, (tag, pset, version) in zip(starts, self.stream.start_psets):
            assert event[1] == tag, f"START tag {event[1]:#x}, start beat tag {tag:#x}"
            assert event[2] == pset, f"START of tag {tag:#x} carries another parameter set"
            assert event[3] == version, (
                f"START of tag {tag:#x} carries version {event[3]}, {version} stood at its start beat")
        assert not self.sched.unbound, f"start beats {list(self.sched.unbound)} accepted and never bound"
        if self.sched.bind_stop_chance == 0.0:
            late = [(tag, bound - accepted) for tag, accepted, bound in self.sched.binds if bound - accepted > 2]
            assert not late, f"bindings later than two cycles after their start beats: {late}"


def good(expected, tb, tag):
    sector = Sector(tb.rng, tag)
    tb.expected_good[tag] = sector
    expected += [("start", tag), ("filled", tag, 1, 0)]
    return sector.beats()


async def run_framing(dut, seed, build, gap_chance=0.1, watchdog=60000):
    tb = Tb(dut, seed, watchdog)
    await tb.start()
    expected = []
    beats = build(tb, expected)
    tb.stream.gap_chance = gap_chance
    tb.sched.stop_chance = 0.2
    tb.stream.beats.extend(beats)
    await tb.run_until(tb.quiet)
    tb.check_events(expected)
    tb.check_psets()
    goods = [tag for tag in tb.expected_good]
    assert tb.verified == goods, f"verified sectors {tb.verified}, expected {goods}"
    assert tb.reader.compared == len(goods) * BLOCKS * NUM_BANKS
    return tb


@cocotb.test()
async def test_short_sector(dut):
    def build(tb, expected):
        short = Sector(tb.rng, 0x11)
        beats = short.beats(count=700, last_at=699)
        expected += [("start", 0x11), ("filled", 0x11, 0, 0)]
        beats += good(expected, tb, 0x12)
        single = Sector(tb.rng, 0x14)
        beats += single.beats(count=1, last_at=0)
        expected += [("start", 0x14), ("filled", 0x14, 0, 0)]
        beats += good(expected, tb, 0x13)
        return beats

    await run_framing(dut, 1, build)


@cocotb.test()
async def test_long_sector(dut):
    def build(tb, expected):
        long = Sector(tb.rng, 0x21)
        beats = long.beats(last_at=-1)
        extra = Sector(tb.rng, 0)
        beats += extra.beats(count=300, start=False, last_at=299)
        expected += [("start", 0x21), ("filled", 0x21, 0, 0)]
        beats += good(expected, tb, 0x22)
        beats += good(expected, tb, 0x23)
        return beats

    await run_framing(dut, 2, build)


@cocotb.test()
async def test_missing_start(dut):
    def build(tb, expected):
        stray = Sector(tb.rng, 0x31)
        beats = stray.beats(count=500, start=False, last_at=499)
        beats += good(expected, tb, 0x32)
        beats += stray.beats(count=64, start=False, last_at=-1)
        beats += good(expected, tb, 0x33)
        return beats

    await run_framing(dut, 3, build)


@cocotb.test()
async def test_bind_without_slot(dut):
    """With one slot, the next sector's start beat is accepted while the slot is busy and binds at once, long
    before its START event."""
    tb = Tb(dut, 12, 60000)
    tb.sched.slots = 1
    tb.sched.reset()
    await tb.start()
    expected = []
    beats = good(expected, tb, 0x61) + good(expected, tb, 0x62)
    tb.stream.beats.extend(beats)
    await tb.run_until(tb.quiet)
    tb.check_events(expected)
    tb.check_psets()
    starts = {event[1]: event[4] for event in tb.sched.events if event[0] == "start"}
    binds = {tag: (accepted, bound) for tag, accepted, bound in tb.sched.binds}
    accepted, bound = binds[0x62]
    assert starts[0x62] - bound > 20, (
        f"tag 0x62 accepted in cycle {accepted}, bound in {bound}, START in {starts[0x62]}: no wait for the slot")


@cocotb.test()
async def test_bind_stopped(dut):
    """A stopped binding channel holds the input back, and no start beat is lost."""
    def build(tb, expected):
        tb.sched.bind_stop_chance = 0.7
        beats = []
        for tag in range(0x71, 0x75):
            single = Sector(tb.rng, tag)
            beats += single.beats(count=1, last_at=0)
            expected += [("start", tag), ("filled", tag, 0, 0)]
        beats += good(expected, tb, 0x75)
        return beats

    await run_framing(dut, 13, build)


@cocotb.test()
async def test_extra_start(dut):
    def build(tb, expected):
        first = Sector(tb.rng, 0x41)
        beats = first.beats(count=1500, last_at=-1)
        expected += [("start", 0x41), ("filled", 0x41, 0, 0)]
        closed = Sector(tb.rng, 0x45)
        beats += closed.beats(count=1, last_at=0)
        expected += [("start", 0x45), ("filled", 0x45, 0, 0)]
        second = Sector(tb.rng, 0x46)
        beats += second.beats(count=900, last_at=-1)
        expected += [("start", 0x46), ("filled", 0x46, 0, 0)]
        beats += good(expected, tb, 0x42)
        single = Sector(tb.rng, 0x43)
        beats += single.beats(count=1, last_at=-1)
        expected += [("start", 0x43), ("filled", 0x43, 0, 0)]
        beats += good(expected, tb, 0x44)
        return beats

    await run_framing(dut, 4, build)


@cocotb.test()
async def test_unknown_tag_killed(dut):
    def build(tb, expected):
        tb.sched.kill_tags = {0x51}
        tb.sched.kill_delay = 300
        tb.sched.late_kill_tags = {0x52}
        unknown = Sector(tb.rng, 0x51)
        beats = unknown.beats()
        expected += [("start", 0x51), ("filled", 0x51, 0, 1)]
        beats += good(expected, tb, 0x52)
        beats += good(expected, tb, 0x53)
        return beats

    await run_framing(dut, 5, build)


@cocotb.test()
async def test_reset_mid_sector(dut):
    def build(tb, expected):
        cut = Sector(tb.rng, 0x61)
        beats = cut.beats()
        expected += [("start", 0x61), ("reset",)]

        def on_accept(beat):
            if beat["sector"] is cut and beat["index"] == 2000:
                tb.reset(5)

        tb.stream.on_accept = on_accept
        beats += good(expected, tb, 0x62)
        beats += good(expected, tb, 0x63)
        return beats

    tb = await run_framing(dut, 6, build)
    assert tb.stream.accepted == 3 * SECTOR_BEATS, f"{tb.stream.accepted} beats accepted"


@cocotb.test()
async def test_line_rate_with_traffic(dut):
    tb = Tb(dut, 7, watchdog=6 * LINE_RATE_CYCLES)
    await tb.start()
    expected = []
    sectors = []
    for tag in (0x71, 0x72, 0x73, 0x74):
        sectors.append(good(expected, tb, tag))
    starts = []

    def on_accept(beat):
        if beat["index"] == 0:
            starts.append(beat["cycle"])
        if beat["index"] == SECTOR_BEATS - 1:
            span = beat["cycle"] - starts[-1] + 1
            assert span <= LINE_RATE_CYCLES, f"sector {beat['sector'].tag:#x} took {span} cycles"

    def random_read():
        if not tb.stable:
            return None
        slot = tb.rng.choice(list(tb.stable))
        sector = tb.stable[slot]
        enables = tb.rng.randrange(1, 256)
        blocks = [tb.rng.randrange(BLOCKS) for _ in range(NUM_BANKS)]
        words = [sector.word(blocks[bank], (bank - blocks[bank]) % NUM_BANKS)
                 for bank in range(NUM_BANKS)]
        return ba_request(slot, enables, blocks), words, None

    tb.stream.on_accept = on_accept
    tb.stream.rate = 5 / 8
    tb.sched.stop_chance = 0.2
    tb.reader.random_source = random_read
    tb.det_llr.enabled = True
    tb.dec_llr.enabled = True
    tb.hd.enabled = True
    for beats in sectors:
        tb.stream.beats.extend(beats)

    def input_done():
        return not tb.stream.beats and tb.stream.current is None and len(tb.verified) == 4

    await tb.run_until(input_done, extra=0)
    tb.det_llr.enabled = False
    tb.dec_llr.enabled = False
    tb.hd.enabled = False
    tb.reader.random_source = None
    await tb.run_until(tb.quiet)

    tb.check_events(expected)
    tb.check_psets()
    assert tb.stream.stalls == 0, f"input stalled {tb.stream.stalls} cycles at line rate"
    assert len(starts) == 4
    dut._log.info(
        "compared words: samples %d, det LLR %d, dec LLR %d, hard decisions %d; "
        "LLR accesses det %d, dec %d",
        tb.reader.compared, tb.det_llr.compared, tb.dec_llr.compared, tb.hd.compared,
        tb.det_llr.reads + tb.det_llr.writes, tb.dec_llr.reads + tb.dec_llr.writes)
    assert tb.det_llr.compared > 100 and tb.dec_llr.compared > 1000 and tb.hd.compared > 1000
    assert tb.reader.compared > 4 * BLOCKS * NUM_BANKS


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    tb = Tb(dut, 8, watchdog=12000)
    expected = []
    beats = good(expected, tb, 0x81)
    tb.stream.gap_chance = 0.0
    tb.stream.beats.extend(beats)
    tb.reset_cycles = 3
    while tb.reset_cycles:
        await tb.step()

    # every request is presented in the first cycle out of reset
    slot, block = 3, 17
    data = [tb.rng.getrandbits(LLR_WORD_W) for _ in range(NUM_BANKS)]
    hd_word = tb.rng.getrandbits(HD_WORD_W)
    tb.det_llr.write = (slot, 0xFF, [block] * NUM_BANKS, data)
    tb.hd.write = (slot, 5, hd_word)
    await tb.step()
    assert tb.det_llr.write is None, "LLR write not accepted in the first cycle after reset"
    assert tb.hd.write is None, "hard-decision write not accepted in the first cycle after reset"
    assert tb.sched.granted is not None, "grant not taken in the first cycle after reset"
    tb.dec_llr.read = (slot, 0xFF, [block] * NUM_BANKS)
    tb.hd.read = (slot, 5)
    await tb.run_until(tb.quiet)
    tb.check_events(expected)
    tb.check_psets()
    assert tb.dec_llr.compared == NUM_BANKS and tb.hd.compared == 1
    assert tb.verified == [0x81]


@cocotb.test()
async def test_same_word_meetings(dut):
    """Reads and writes of a few words by both LLR requesters and both
    hard-decision ports, often in the same or the next cycle. A read sees
    every write taken in an earlier cycle, and none taken in its own or a
    later cycle."""
    tb = Tb(dut, 9, watchdog=20000)
    await tb.start()
    for port, chance in ((tb.det_llr, 0.25), (tb.dec_llr, 0.9)):
        port.independent = True
        port.chance = chance
        port.slots = [4]
        port.blocks = [10, 11]
        port.enabled = True
    tb.det_llr.frame_limit = 16
    tb.hd.slots = [2]
    tb.hd.blocks = [7, 8]
    tb.hd.write_chance = 0.5
    tb.hd.read_chance = 0.8
    tb.hd.enabled = True

    for _ in range(6000):
        await tb.step()
    tb.det_llr.enabled = False
    tb.dec_llr.enabled = False
    tb.hd.enabled = False
    await tb.run_until(tb.quiet)

    llr = tb.memory.llr_meetings
    hd = tb.memory.hd_meetings
    dut._log.info(
        "LLR: %d reads after a write, %d writes after a read, compared det %d, dec %d; "
        "hard decisions: %d reads after a write, %d writes after a read, compared %d",
        llr.read_after_write, llr.write_after_read, tb.det_llr.compared, tb.dec_llr.compared,
        hd.read_after_write, hd.write_after_read, tb.hd.compared)
    assert llr.read_after_write > 200 and llr.write_after_read > 200
    assert hd.read_after_write > 200 and hd.write_after_read > 200
    assert tb.det_llr.compared > 1000 and tb.dec_llr.compared > 1000 and tb.hd.compared > 1000


@cocotb.test()
async def test_two_readers(dut):
    """Each reader's samples and flags land in its own half of the sample
    word, in lane order, with the other reader's lanes at any value."""
    positions = np.arange(SECTOR_SAMPLES, dtype=np.int64)
    zeros = np.zeros(SECTOR_SAMPLES, dtype=np.int64)
    ones = np.ones(SECTOR_SAMPLES, dtype=np.int64)
    patterns = {
        0xA1: [((positions * 5 + 1) % 64, (positions % 7 == 0).astype(np.int64)),
               ((positions * 11 + 40) % 64, (positions % 5 == 3).astype(np.int64))],
        0xA2: [(zeros, zeros), (63 * ones, ones)],
        0xA3: [(63 * ones, ones), (zeros, zeros)],
    }

    def build(tb, expected):
        beats = []
        for tag, readers in patterns.items():
            sector = Sector(tb.rng, tag, readers=readers)
            tb.expected_good[tag] = sector
            expected += [("start", tag), ("filled", tag, 1, 0)]
            beats += sector.beats()
        return beats

    tb = await run_framing(dut, 10, build)

    # the beats agree with the model's packing of both readers
    for tag, ((samples0, erased0), (samples1, erased1)) in patterns.items():
        tdata, flags = pack_beats(samples0, erased0, samples1, erased1)
        sector = tb.expected_good[tag]
        assert (tdata, flags) == (sector.data, sector.flags), f"beats of tag {tag:#x} differ from the model"

    # sample 8b + i of beat b: reader 0 in tdata 6i + 5:6i, reader 1 in 48 + 6i + 5:48 + 6i
    sector = tb.expected_good[0xA1]
    for position in (0, 7, 8, 31, 32, 255, 256, 4001, SECTOR_SAMPLES - 1):
        beat, sample = divmod(position, 8)
        for reader, (samples, erased) in enumerate(patterns[0xA1]):
            data = sector.data[beat] >> (reader * READER1_DATA_LSB + 6 * sample) & 0x3F
            flag = sector.flags[beat] >> (reader * READER1_FLAGS_LSB + sample) & 1
            assert (data, flag) == (samples[position], erased[position]), f"beat packing at {position}"
            block, lane = divmod(position, LANES)
            word = sector.word(block, lane // GROUP_LANES)
            stored = word >> (reader * SMP_READER_W + 7 * (lane % GROUP_LANES)) & 0x7F
            assert stored == (erased[position] << 6 | samples[position]), f"word lane at {position}"


# Training reads wait for the detector, the input, the decoder's writes and
# the delivery reads. The detector's fetch reads all banks for at most 20
# cycles at the start of a pass and 4 a 64-cycle period after it, and a word
# of the input takes a training read's bank for one cycle at most. On the
# hard-decision array the delivery can have 2 reads queued when the decoder
# starts to unload at most 132 words in a row, then has at most 4 reads open
# and after them reads one word each two cycles. A read takes 3 cycles
# without a wait.
SAMPLE_WAIT_BOUND = 3 + 20 + 1
DECISION_WAIT_BOUND = 3 + 2 + INFO_BLOCKS + 4 + 1


def fetch_pattern(pass_cycles):
    """Detector reads as its fetch issues them: 20 at the start of a pass,
    then 4 at the start of every period."""

    def issue(cycle):
        position = cycle % pass_cycles
        return position < 20 or (position >= 64 and position % 64 < 4)

    return issue


def any_read(tb):
    slot = tb.rng.randrange(NUM_SLOTS)
    blocks = [tb.rng.randrange(BLOCKS) for _ in range(NUM_BANKS)]
    return ba_request(slot, 0xFF, blocks), [None] * NUM_BANKS, None


def kept_samples(tb):
    """Training sample reads of the sectors kept in their slots."""

    def source(rng):
        if not tb.kept:
            return None
        slot = rng.choice(sorted(tb.kept))
        block = rng.randrange(BLOCKS)
        group = rng.randrange(NUM_BANKS)
        return sample_request(slot, block, group), tb.kept[slot].word(block, group)

    return source


def any_samples(tb):
    def source(rng):
        slot = rng.randrange(NUM_SLOTS)
        block = rng.randrange(BLOCKS)
        group = rng.randrange(NUM_BANKS)
        expected = tb.kept[slot].word(block, group) if slot in tb.kept else None
        return sample_request(slot, block, group), expected

    return source


def slot_decisions(tb, slot):
    """Training decision reads of a slot once all its words are written."""

    def source(rng):
        if any((slot, block) not in tb.memory.hd for block in range(INFO_BLOCKS)):
            return None
        block = rng.randrange(INFO_BLOCKS)
        return slot | (block << HD_BLOCK_LSB), tb.memory.hd[(slot, block)]

    return source


def start_traffic(tb, lms_on):
    """Line-rate input, detector and decoder traffic on every port, and
    training reads of the kept sectors and of one slot's decisions."""
    train_slot = NUM_SLOTS - 1
    tb.stream.rate = 5 / 8
    tb.sched.stop_chance = 0.2
    tb.reader.random_source = lambda: any_read(tb)
    tb.det_llr.enabled = True
    tb.dec_llr.enabled = True
    tb.hd.slots = range(train_slot)
    tb.hd.unload(train_slot)
    tb.hd.enabled = True
    tb.lms.sample_source = kept_samples(tb)
    tb.lms.decision_source = slot_decisions(tb, train_slot)
    tb.lms.stop_chance = 0.3
    tb.lms.enabled = lms_on


def stop_traffic(tb):
    tb.det_llr.enabled = False
    tb.dec_llr.enabled = False
    tb.hd.enabled = False
    tb.lms.enabled = False
    tb.reader.random_source = None


@cocotb.test()
async def test_training_reads(dut):
    """Training reads of both arrays return the words written, in request
    order, while every other port is busy and the responses are stopped at
    random."""
    tb = Tb(dut, 11, watchdog=8 * LINE_RATE_CYCLES)
    await tb.start()
    expected = []
    tags = (0xB1, 0xB2, 0xB3, 0xB4)
    tb.kept_tags = {0xB1, 0xB2}
    for tag in tags:
        tb.stream.beats.extend(good(expected, tb, tag))
    start_traffic(tb, lms_on=True)

    def input_done():
        return not tb.stream.beats and tb.stream.current is None and len(tb.verified) == len(tags)

    await tb.run_until(input_done, extra=2000)
    stop_traffic(tb)
    await tb.run_until(tb.quiet)

    tb.check_events(expected)
    tb.check_psets()
    assert tb.stream.stalls == 0, f"input stalled {tb.stream.stalls} cycles at line rate"
    assert sorted(tb.kept) and {sector.tag for sector in tb.kept.values()} == tb.kept_tags
    dut._log.info("training words compared: samples %d, decisions %d; other ports: samples %d, "
                  "LLR det %d, dec %d, decisions %d", tb.lms.sample_compared,
                  tb.lms.decision_compared, tb.reader.compared, tb.det_llr.compared,
                  tb.dec_llr.compared, tb.hd.compared)
    assert tb.lms.sample_compared > 5000 and tb.lms.decision_compared > 2000
    assert tb.hd.compared > 1000 and tb.dec_llr.compared > 1000


async def traced_run(dut, lms_on, first):
    if not first:
        await FallingEdge(dut.clk)
    tb = Tb(dut, 12, watchdog=4 * LINE_RATE_CYCLES, power_up=first)
    await tb.start()
    expected = []
    tb.kept_tags = {0xC1}
    for tag in (0xC1, 0xC2, 0xC3):
        tb.stream.beats.extend(good(expected, tb, tag))
    start_traffic(tb, lms_on)
    tb.trace = []
    for _ in range(2 * LINE_RATE_CYCLES + 2000):
        await tb.step()
    return tb


@cocotb.test()
async def test_training_priority(dut):
    """The same stimulus with and without training reads gives every other
    port the same handshakes in every cycle, so the training reads never
    stop or delay another port."""
    quiet = await traced_run(dut, lms_on=False, first=True)
    busy = await traced_run(dut, lms_on=True, first=False)

    dut._log.info("training words: samples %d, decisions %d", len(busy.lms.sample_latency),
                  len(busy.lms.decision_latency))
    assert len(busy.lms.sample_latency) > 2000 and len(busy.lms.decision_latency) > 2000
    assert not quiet.lms.sample_latency and not quiet.lms.decision_latency
    assert quiet.stream.accepted > SECTOR_BEATS and quiet.hd.compared > 1000
    for cycle, (before, after) in enumerate(zip(quiet.trace, busy.trace)):
        if before != after:
            changed = [name for name, x, y in zip(TRACED, before, after) if x != y]
            raise AssertionError(f"cycle {cycle}: training reads changed {changed}")
    assert len(quiet.trace) == len(busy.trace)


@cocotb.test()
async def test_training_wait_bound(dut):
    """With the detector reading as its fetch does, the input at line rate and
    the decoder unloading whole sectors, every training read is answered
    within its bound. A detector that reads every bank in every cycle holds
    a training read for as long as it reads."""
    tb = Tb(dut, 13, watchdog=4 * LINE_RATE_CYCLES)
    await tb.start()
    expected = []
    for tag in (0xD1, 0xD2):
        tb.stream.beats.extend(good(expected, tb, tag))
    train_slot = NUM_SLOTS - 1
    tb.stream.rate = 5 / 8
    tb.sched.stop_chance = 0.2
    tb.reader.pattern = fetch_pattern(640)
    tb.reader.random_source = lambda: any_read(tb)
    tb.hd.unloads = True
    tb.hd.slots = range(train_slot)
    tb.hd.unload(train_slot)
    tb.hd.enabled = True
    tb.lms.single = True
    tb.lms.sample_source = any_samples(tb)
    tb.lms.decision_source = slot_decisions(tb, train_slot)
    tb.lms.enabled = True

    def input_done():
        return not tb.stream.beats and tb.stream.current is None and len(tb.verified) == 2

    await tb.run_until(input_done, extra=0)
    tb.hd.enabled = False
    tb.reader.random_source = None
    tb.lms.enabled = False
    await tb.run_until(tb.quiet)
    tb.check_events(expected)
    tb.check_psets()
    assert tb.stream.stalls == 0, f"input stalled {tb.stream.stalls} cycles at line rate"

    samples = tb.lms.sample_latency
    decisions = tb.lms.decision_latency
    dut._log.info("training reads: %d samples, longest %d cycles (bound %d); %d decisions, "
                  "longest %d cycles (bound %d)", len(samples), max(samples), SAMPLE_WAIT_BOUND,
                  len(decisions), max(decisions), DECISION_WAIT_BOUND)
    assert max(samples) <= SAMPLE_WAIT_BOUND, f"a sample read took {max(samples)} cycles"
    assert max(decisions) <= DECISION_WAIT_BOUND, f"a decision read took {max(decisions)} cycles"
    # the traffic reached the cases that make up each bound
    assert max(samples) >= 20 and max(decisions) >= INFO_BLOCKS
    assert len(samples) > 3000 and len(decisions) > 1000

    # a detector reading every bank each cycle holds the training read
    held = 300
    tb.reader.pattern = lambda cycle: True
    tb.reader.random_source = lambda: any_read(tb)
    for _ in range(10):
        await tb.step()
    answered = len(samples)
    tb.lms.sample_request = (sample_request(0, 5, 3), None)
    for _ in range(held):
        await tb.step()
    assert len(samples) == answered, "training read served while the detector read every bank"
    tb.reader.random_source = None
    await tb.run_until(tb.quiet)
    assert len(samples) == answered + 1 and samples[-1] > held
