from dataclasses import dataclass, field
from typing import Optional

from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverPoint
from pyuvm import uvm_subscriber

from mtmodel import outer, tlm
from mtmodel.code import bits_from_bytes, default_code
from mtmodel.crc import crc_bytes
from outer_code import outer_check, outer_solve
from stimulus import join_readers
from stream import SectorItem
from timing import cycle_now

COUNTER_RECOVERED = tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("RECOVERED")
COUNTER_RECOVERY_MISMATCH = tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("RECOVERY_MISMATCH")
CONTEXTS = 4
GROUP_MASK = (1 << 15) - 1

# first beat of a rebuilt packet, from the accepting edge, with the output idle
REBUILD_LATENCY = 600

# meeting windows of the interface's meeting table, in cycles
MEET_CYCLES = 8

OEC_COVER_BINS = {
    "oec_open": ["accepted", "rebuild_in_progress", "same_group", "zero_size", "parity_count", "too_large",
                 "largest", "reopen_same_group"],
    "oec_rebuild": ["accepted", "not_open", "broken", "in_progress", "collecting", "a_not_data", "a_collected",
                    "b_equal", "b_range", "b_collected", "b_with_one_parity", "count_two", "count_one",
                    "tag_in_use"],
    "oec_rebuild_kind": ["one_e1", "one_e2", "two_data", "two_with_parity"],
    "oec_rebuilt_status": ["RECOVERED", "RECOVERY_MISMATCH", "ABORTED"],
    "oec_not_collected": ["group_not_open", "index_range", "duplicate", "frozen", "frozen_same_index",
                          "old_group"],
    "oec_member": ["collected", "not_good", "cut", "bitmap_high"],
    "oec_rebuild_abort": ["check", "ready", "first_offered", "packet", "second_abort"],
    "oec_meeting": ["open_mid_packet", "open_same_group_mid_packet", "open_first_collected",
                    "open_first_dropped", "rebuild_first_rejected", "rebuild_first_accepted",
                    "rebuild_last_rejected", "rebuild_last_accepted"],
    "oec_reset": ["collection", "check", "rebuilt_packet"],
    "oec_after_reset": ["status", "open"],
    "oec_irq": ["member_drop", "group_broken"],
}


def _make_sampler():
    def sample(kind, value):
        pass

    for kind, bins in OEC_COVER_BINS.items():
        sample = CoverPoint(f"top.{kind}", xf=lambda k, v, name=kind: v if k == name else None,
                            bins=bins)(sample)
    return sample


cover_oec = _make_sampler()


# register views

@dataclass
class ContextView:
    """One context as its four registers show it."""
    group: int
    open: bool
    size: int
    parity: int
    count: int
    flags: int
    bitmap: int

    @classmethod
    def from_registers(cls, status, flags, low, high):
        return cls(status & GROUP_MASK, bool(status >> 15 & 1), status >> 16 & 0x3F, status >> 22 & 0x3,
                   status >> 24 & 0x7F, flags & 0xF, low | high << 32)

    def __str__(self):
        state = "open" if self.open else "closed"
        return (f"{state} group {self.group} G {self.size} E {self.parity} count {self.count} "
                f"flags 0x{self.flags:X} bitmap 0x{self.bitmap:016X}")


def bitmap_of(indices):
    value = 0
    for index in indices:
        value |= 1 << index
    return value


# expected packets

def dataword_of(payload):
    return bytes(payload) + crc_bytes(payload)


def beats_of(dataword):
    return [int.from_bytes(dataword[tlm.BYTES_PER_BEAT * index:tlm.BYTES_PER_BEAT * (index + 1)], "little")
            for index in range(len(dataword) // tlm.BYTES_PER_BEAT)]


def group_parity(data, parity):
    """Parity payloads of a group from the model, for stimulus; tests check them with group_check."""
    return outer.parity(data, parity)


def group_check(payloads, size, parity):
    return outer_check(payloads, size, parity)


def expected_rebuild(known, size, parity, a, b=None):
    """d_a from the members in known (None where missing), by the independent check's solver."""
    missing = [index for index, payload in enumerate(known) if payload is None]
    if sorted(missing) != sorted(index for index in (a, b) if index is not None):
        raise ValueError(f"missing indices {missing} do not match the rebuild of {a} and {b}")
    return outer_solve(known, size, parity)[a]


def codeword_bytes(codeword):
    """Bytes of a codeword that left m_axis_enc."""
    return b"".join(word.to_bytes(tlm.ENC_BYTES_PER_BEAT, "little") for word in codeword.data)


# stimulus

class MemberStimulus:
    """Sectors that carry given payloads or codewords through the stimulus' channel model."""

    def __init__(self, stim):
        self.stim = stim
        self.code = default_code()

    def payload(self, code=tlm.CODE_A):
        return self.stim.rng.integers(0, 256, tlm.PAYLOAD_OF[code], dtype="uint8").tobytes()

    def codeword_bits(self, payload):
        code = tlm.payload_code(payload)
        return (self.code if code == tlm.CODE_A else self.stim.code_of(code)).encode_payload(payload)[0]

    def sector(self, tag, payload=None, codeword=None, snr_db=None, asperity=None, label="member"):
        bits = bits_from_bytes(codeword) if codeword is not None else self.codeword_bits(payload)
        samples, erased = self.stim.channel_at(snr_db).make_samples(bits, asperity)
        data, flags = tlm.pack_beats(samples, erased)
        data, flags = join_readers((data, flags), self.stim.junk_beats(len(data)))
        return SectorItem("sector", tag, data, flags, True, len(data) - 1, label)


# monitors

class PacketLog(uvm_subscriber):
    """Every packet that left m_axis, by tag, in order."""

    def build_phase(self):
        self.packets = []

    def write(self, packet):
        self.packets.append(packet)

    def of(self, tag):
        return [packet for packet in self.packets if packet.user[0] & 0xFF == tag]


class StartLog(uvm_subscriber):
    """The cycle at which each packet's first beat was first offered."""

    def build_phase(self):
        self.starts = []

    def write(self, start):
        self.starts.append(start)

    def first_offered(self, tag, after=0):
        cycles = [cycle for cycle, started in self.starts if started == tag and cycle > after]
        return cycles[0] if cycles else None


class CodewordLog(uvm_subscriber):
    def build_phase(self):
        self.codewords = []

    def write(self, codeword):
        self.codewords.append(codeword)


@dataclass
class GapCount:
    packets: int = 0
    beats: int = 0
    gaps: int = 0
    gap_cycles: list = field(default_factory=list)


class OutputGaps:
    """Counts the cycles inside a packet with m_axis_tready high and no beat offered, split by a tag filter."""

    def __init__(self, dut, member_tags):
        self.dut = dut
        self.member_tags = member_tags
        self.counts = {True: GapCount(), False: GapCount()}
        self.running = True
        self.tag: Optional[int] = None

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                self.tag = None
                continue
            valid = dut.m_axis_tvalid.value == 1
            ready = dut.m_axis_tready.value == 1
            if self.tag is not None and ready and not valid:
                count = self.counts[self.tag in self.member_tags]
                count.gaps += 1
                if len(count.gap_cycles) < 16:
                    count.gap_cycles.append(cycle_now())
            if valid and ready:
                if self.tag is None:
                    self.tag = dut.m_axis_tuser.value.to_unsigned() & 0xFF
                    self.counts[self.tag in self.member_tags].packets += 1
                self.counts[self.tag in self.member_tags].beats += 1
                if dut.m_axis_tlast.value == 1:
                    self.tag = None
