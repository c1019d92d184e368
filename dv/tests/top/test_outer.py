import random
from dataclasses import dataclass
from typing import Optional

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from encoder import GOOD as GOOD_PAYLOAD
from encoder import PayloadItem, payload_beats
from env import save_metrics
from mtmodel import tlm
from mtmodel.channel import ThermalAsperity
from mtmodel.oec import OEC_DRAIN
from mtmodel.sector import ABORTED, FAILED, GOOD, RECOVERED, RECOVERY_MISMATCH
from mtmodel.sector import MISCORRECTED as MISCORRECTED_STATUS
from outer_read import (CONTEXTS, COUNTER_RECOVERED, COUNTER_RECOVERY_MISMATCH, MEET_CYCLES, REBUILD_LATENCY,
                        CodewordLog, ContextView, MemberStimulus, OutputGaps, PacketLog, StartLog, beats_of,
                        bitmap_of, codeword_bytes, cover_oec, dataword_of, expected_rebuild, group_check,
                        group_parity)
from stimulus import MISCORRECTED
from stream import FULL, LINE
from stream_sweep import JITTER as STREAM_JITTER
from stream_sweep import SECTORS as STREAM_SECTORS
from test_top import HARD_SNR_DB, LINE_CYCLES_PER_SECTOR, PUSH_LEAD, SectorTest
from timing import cycle_now

# a thermal asperity that only an erasure window over it lets the sector decode
ASPERITY_FIRST = 20000
ASPERITY_LENGTH = 2000

# cycles to wait for a rebuilt packet, well past the latency target and 264 beats
REBUILD_WAIT = 20_000

# cycles after an aborted rebuild's packet within which the next rebuild is retried
NEXT_REBUILD_LIMIT = 5000


@dataclass
class Member:
    tag: int
    group: Optional[int]
    index: int
    item: object
    hold: bool = False
    good: bool = True
    in_order: bool = False


class OuterTest(SectorTest):
    snr_db = 12.0

    def build_phase(self):
        super().build_phase()
        self.packet_log = PacketLog("packet_log", self)
        self.start_log = StartLog("start_log", self)
        self.codeword_log = CodewordLog("codeword_log", self)

    def connect_phase(self):
        self.env.output.monitor.ap.connect(self.packet_log.analysis_export)
        self.env.output.monitor.started.connect(self.start_log.analysis_export)
        self.env.encoder.output_monitor.ap.connect(self.codeword_log.analysis_export)

    def end_of_elaboration_phase(self):
        super().end_of_elaboration_phase()

        # A rebuilt packet's sector has no parameter set, and the scoreboard's reader cover reads one, so it
        # skips such packets here.
        scoreboard = self.env.scoreboard
        cover_readers = scoreboard.cover_readers
        scoreboard.cover_readers = lambda sector: cover_readers(sector) if sector.params is not None else None

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.members = MemberStimulus(self.stim)
        self.latencies = {}
        self.next_rebuild_tag = 200

    # parameters and stimulus

    def normal(self):
        """Caps low enough that a hard sector fails fast, high enough that every 12 dB sector decodes."""
        return self.stim.capped_params(2, 8, 4)

    async def setup_outer(self):
        await self.set_params(self.normal())

    def group(self, size, parity):
        """Random data payloads and their parity, checked apart from the model."""
        data = [self.members.payload() for _ in range(size)]
        payloads = data + group_parity(data, parity)
        self.require(group_check(payloads, size, parity), f"group with G = {size} and E = {parity} fails the check")
        return payloads

    def member(self, tag, group, index, payload, hold=False, snr_db=None, asperity=None, good=True):
        item = self.members.sector(tag, payload, snr_db=snr_db, asperity=asperity, label=f"member {index}")
        return Member(tag, group, index, item, hold, good)

    def rebuild_tag(self):
        tag = self.next_rebuild_tag
        self.next_rebuild_tag = 200 + (self.next_rebuild_tag - 199) % 50
        return tag

    # commands

    async def push_member(self, member, expect=True):
        word = tlm.push_word(member.tag, member.in_order, member.hold, member.group, member.index)
        item = await self.write(tlm.JOB_PUSH, word)
        self.expect(bool(item.slverr) != expect, f"push of member tag {member.tag} "
                                                 f"{'rejected' if item.slverr else 'accepted'}")
        return item

    async def read_members(self, members, pacing=FULL):
        """Pushes the jobs, sends the sectors, and pushes the jobs past the queue's depth as it drains."""
        self.source.pacing = pacing
        first = members[:tlm.QUEUE_DEPTH]
        for member in first:
            await self.push_member(member)
        await self.cycles(PUSH_LEAD)
        sender = self.start_send([member.item for member in members])
        for member in members[tlm.QUEUE_DEPTH:]:
            await self.wait_for(lambda: len(self.model.queue) < tlm.QUEUE_DEPTH - 2, step=16)
            await self.push_member(member)
        await sender

    def check_statuses(self, members):
        """The model's status of every member must be the one the stimulus was built for."""
        for member in members:
            status = self.status_of(member.tag)
            if member.good:
                self.require(status == GOOD, f"member tag {member.tag} index {member.index} is {status}, "
                                             f"expected GOOD")
            else:
                self.require(status not in (GOOD, None), f"member tag {member.tag} index {member.index} is "
                                                         f"{status}, expected a failure")

    def status_of(self, tag):
        sectors = [sector for sector in self.model.sectors if sector.tag == tag and sector.data]
        if not sectors or sectors[-1].state != "filled":
            return None
        return self.model.result(sectors[-1]).status

    async def open_context(self, context, group, size, parity, expect=True, reason=None):
        item = await self.write(tlm.OEC_OPEN, tlm.open_word(context, group, size, parity))
        accepted = not item.slverr
        self.expect(accepted == expect, f"OEC_OPEN of context {context} group {group} G {size} E {parity} "
                                        f"{'accepted' if accepted else 'rejected'}")
        if accepted == expect:
            cover_oec("oec_open", "accepted" if accepted and reason is None else reason)
        return item

    async def rebuild(self, context, tag, a, b=None, expect=True, reason=None):
        item = await self.write(tlm.OEC_REBUILD, tlm.rebuild_word(context, tag, a, b))
        accepted = not item.slverr
        if expect is not None:
            self.expect(accepted == expect, f"OEC_REBUILD of context {context} a {a} b {b} tag {tag} "
                                            f"{'accepted' if accepted else 'rejected'}, expected "
                                            f"{'accepted' if expect else 'rejected'}")
            if accepted == expect:
                cover_oec("oec_rebuild", "accepted" if accepted else reason)
        return item

    async def context(self, context):
        """The four registers of a context, LO before HI so the bitmap is one."""
        values = []
        for address in (tlm.ctx_status(context), tlm.ctx_flags(context), tlm.ctx_bitmap_lo(context),
                        tlm.ctx_bitmap_hi(context)):
            values.append((await self.read(address)).rdata)
        return ContextView.from_registers(*values)

    async def expect_context(self, context, group, size, parity, collected, flags=0, opened=True):
        view = await self.context(context)
        expected = ContextView(group, opened, size, parity, len(collected), flags, bitmap_of(collected))
        self.expect(view == expected, f"context {context}: {view}, expected {expected}")
        return view

    async def expect_closed(self, context):
        view = await self.context(context)
        self.expect(view == ContextView(0, False, 0, 0, 0, 0, 0), f"context {context} after reset: {view}")

    async def expect_irq_bits(self, bits, mask=tlm.IRQ_MEMBER_DROP | tlm.IRQ_GROUP_BROKEN, when=""):
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(item.rdata & mask == bits, f"IRQ_STATUS 0x{item.rdata:02X} {when}, expected bits "
                                               f"0x{bits:02X} of 0x{mask:02X}")
        for bit, name in ((tlm.IRQ_MEMBER_DROP, "member_drop"), (tlm.IRQ_GROUP_BROKEN, "group_broken")):
            if bits & bit and item.rdata & bit:
                cover_oec("oec_irq", name)
        await self.write(tlm.IRQ_STATUS, mask)

    # rebuilt packets

    def packet_after(self, tag, cycle):
        packets = [packet for packet in self.packet_log.of(tag) if packet.last_cycle > cycle]
        return packets[0] if packets else None

    async def wait_packet(self, tag, after, limit=REBUILD_WAIT):
        await self.wait_for(lambda: self.packet_after(tag, after) is not None, limit, 4)
        return self.packet_after(tag, after)

    async def expect_rebuilt(self, item, tag, payload, status=RECOVERED, kind=None):
        """The whole rebuilt packet of an accepted command: payload, CRC-32, tag and status on every beat."""
        accepted = item.cycle - 1
        packet = await self.wait_packet(tag, accepted)
        if packet is None:
            return None
        expected_user = tlm.make_tuser(tag, status, 0, 0, 0, 0)
        self.expect(len(packet.data) == tlm.OUT_BEATS, f"rebuilt tag {tag}: {len(packet.data)} beats")
        wrong = [index for index, user in enumerate(packet.user) if user != expected_user]
        self.expect(not wrong, f"rebuilt tag {tag}: beat {wrong[0] if wrong else 0} TUSER "
                               f"0x{packet.user[wrong[0]] if wrong else 0:09X}, expected 0x{expected_user:09X}")
        expected = beats_of(dataword_of(payload))
        wrong = [index for index, (seen, want) in enumerate(zip(packet.data, expected)) if seen != want]
        self.expect(not wrong, f"rebuilt tag {tag}: {len(wrong)} beats differ from the payload and its CRC, "
                               f"first beat {wrong[0] if wrong else 0}")
        cover_oec("oec_rebuilt_status", "RECOVERED" if status == RECOVERED else "RECOVERY_MISMATCH")
        if kind is not None:
            cover_oec("oec_rebuild_kind", kind)
        return packet

    def check_latency(self, item, tag, kind):
        """Cycles from the accepting edge to the first edge at which the first beat is offered."""
        accepted = item.cycle - 1
        offered = self.start_log.first_offered(tag, after=accepted)
        if offered is None:
            self.expect(False, f"rebuilt tag {tag}: first beat never offered")
            return None
        latency = offered - accepted
        self.latencies.setdefault(kind, []).append(latency)
        self.expect(latency <= REBUILD_LATENCY, f"rebuilt tag {tag} ({kind}): first beat offered {latency} cycles "
                                                f"after the accepting edge, the target is {REBUILD_LATENCY}")
        return latency

    def save_latencies(self):
        if self.latencies:
            figures = {f"rebuild_latency_{kind}": max(values) for kind, values in self.latencies.items()}
            save_metrics(type(self).__name__, figures)
            self.logger.info(f"rebuild latency, largest of each kind: {figures}")

    async def rebuild_and_check(self, context, a, b, payload, status=RECOVERED, kind=None, latency=True):
        tag = self.rebuild_tag()
        item = await self.rebuild(context, tag, a, b, expect=True)
        if item.slverr:
            return None
        await self.expect_rebuilt(item, tag, payload, status, kind)
        if latency and kind is not None:
            self.check_latency(item, tag, kind)
        await self.cycles(tlm.TAG_FREE_DELAY + 4)
        return item

    # output control

    def hold_output(self):
        self.env.output.sink.ready_probability = 0.0
        self.dut.m_axis_tready.value = 0

    def release_output(self, probability=1.0):
        self.env.output.sink.ready_probability = probability
        self.dut.m_axis_tready.value = 1

    async def wait_offered(self, tag, after=0, limit=200_000):
        await self.wait_for(lambda: self.start_log.first_offered(tag, after) is not None, limit, 1)
        return self.start_log.first_offered(tag, after)

    async def pass_beats(self, count):
        """With the output held, lets count beats transfer one at a time, then holds it again."""
        dut = self.dut
        passed = 0
        while passed < count:
            dut.m_axis_tready.value = 1
            await RisingEdge(dut.clk)
            if dut.m_axis_tvalid.value == 1:
                passed += 1
                if dut.m_axis_tlast.value == 1:
                    break
        dut.m_axis_tready.value = 0
        return passed

    async def finish_packet(self):
        """Lets the packet in progress leave and holds the output again on the edge of its last beat."""
        dut = self.dut
        dut.m_axis_tready.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axis_tvalid.value == 1 and dut.m_axis_tlast.value == 1:
                break
        dut.m_axis_tready.value = 0

    async def finish(self):
        self.save_latencies()
        await super().finish()


@pyuvm.test()
class OecRebuild(OuterTest):
    """A group written in the encoder's group mode and read back with two data sectors that fail; both rebuilt."""

    async def write_group(self, payloads, parity):
        size = len(payloads)
        await self.write(tlm.ENC_GROUP, tlm.enc_group_word(size, parity))
        before = len(self.codeword_log.codewords)
        await self.encoder.send([PayloadItem("payload", payload_beats(payload, GOOD_PAYLOAD, random), GOOD_PAYLOAD)
                                 for payload in payloads])
        await self.wait_for(lambda: len(self.codeword_log.codewords) >= before + size + parity, 100_000, 16)
        await self.write(tlm.ENC_GROUP, 0)
        codewords = [codeword_bytes(codeword) for codeword in self.codeword_log.codewords[before:]]
        written = [codeword[:len(payloads[0])] for codeword in codewords]
        self.expect(len(codewords) == size + parity and written[:size] == payloads,
                    f"{len(codewords)} codewords, data payloads {'equal' if written[:size] == payloads else 'differ'}")
        self.expect(group_check(written, size, parity), "written group fails the outer code check")
        return codewords

    async def body(self):
        size, failing = (16, (3, 11)) if self.long else (4, (1, 2))
        parity = 2
        group = 0x2A5C
        context = 1
        await self.setup_outer()
        self.encoder.sink.ready_probability = 1.0
        payloads = [self.members.payload() for _ in range(size)]
        codewords = await self.write_group(payloads, parity)
        if len(codewords) != size + parity:
            return

        await self.open_context(context, group, size, parity)
        members = []
        for index, codeword in enumerate(codewords):
            hard = index in failing
            item = self.members.sector(10 + index, codeword=codeword, snr_db=HARD_SNR_DB if hard else None,
                                       label=f"member {index}")
            members.append(Member(10 + index, group, index, item, good=not hard))
        self.env.output.sink.ready_probability = 1.0
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        collected = [member.index for member in members if member.good]
        await self.expect_context(context, group, size, parity, collected)

        first, second = failing
        await self.rebuild_and_check(context, first, second, payloads[first], kind="two_data")
        await self.rebuild_and_check(context, second, first, payloads[second], kind="two_data")
        await self.expect_context(context, group, size, parity, collected)
        item = await self.read(COUNTER_RECOVERED)
        self.expect(item.rdata == 2, f"RECOVERED counter {item.rdata}, expected 2")
        item = await self.read(tlm.OEC_STATUS)
        self.expect(item.rdata == 0, f"OEC_STATUS 0x{item.rdata:08X} with no rebuild in progress")


def missing_sets(size, parity):
    """Every set of missing indices that a rebuild can name: one data index, or with E = 2 a pair with one."""
    sets = [(a,) for a in range(size)]
    if parity == 2:
        sets += [(a, b) for a in range(size + parity) for b in range(a + 1, size + parity) if a < size]
    return sets


def rebuild_kind(missing, size, parity):
    if len(missing) == 1:
        return "one_e1" if parity == 1 else "one_e2"
    return "two_data" if max(missing) < size else "two_with_parity"


@pyuvm.test()
class OecMissingSets(OuterTest):
    """Every set of one or two missing indices of small groups, each rebuilt with the output idle."""

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        shapes = [(2, 1), (2, 2)] + ([(3, 1), (3, 2), (4, 1), (4, 2)] if self.long else [])
        cases = []
        for size, parity in shapes:
            payloads = self.group(size, parity)
            cases += [(size, parity, payloads, missing) for missing in missing_sets(size, parity)]

        # up to four contexts and sixteen jobs a batch
        batches = [[]]
        for case in cases:
            jobs = sum(case[0] + case[1] - len(case[3]) for case in batches[-1])
            if len(batches[-1]) == CONTEXTS or jobs + case[0] + case[1] - len(case[3]) > tlm.QUEUE_DEPTH:
                batches.append([])
            batches[-1].append(case)

        group = 0x100
        for batch in batches:
            tag = 1
            members = []
            groups = []
            for context, (size, parity, payloads, missing) in enumerate(batch):
                group += 1
                groups.append(group)
                await self.open_context(context, group, size, parity)
                for index in range(size + parity):
                    if index not in missing:
                        members.append(self.member(tag, group, index, payloads[index]))
                        tag += 1
            await self.read_members(members)
            await self.quiesce()
            self.check_statuses(members)

            for context, (size, parity, payloads, missing) in enumerate(batch):
                collected = [index for index in range(size + parity) if index not in missing]
                await self.expect_context(context, groups[context], size, parity, collected)
                kind = rebuild_kind(missing, size, parity)
                for a in missing:
                    if a >= size:
                        continue
                    others = [b for b in missing if b != a]
                    await self.rebuild_and_check(context, a, others[0] if others else None, payloads[a], kind=kind)
        self.logger.info(f"{len(cases)} sets of missing indices over groups {shapes}")


@pyuvm.test()
class OecMismatch(OuterTest):
    """A member replaced after encoding: the check fails with E = 2, and E = 1 or two missing rebuild without it."""

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        payloads = self.group(2, 2)
        other = self.members.payload()
        small = self.group(1, 1)
        other_small = self.members.payload()
        await self.open_context(0, 0x300, 2, 2)
        await self.open_context(1, 0x301, 1, 1)
        await self.open_context(2, 0x302, 2, 2)
        members = [self.member(1, 0x300, 1, other), self.member(2, 0x300, 2, payloads[2]),
                   self.member(3, 0x300, 3, payloads[3]), self.member(4, 0x301, 1, other_small),
                   self.member(5, 0x302, 1, other), self.member(6, 0x302, 3, payloads[3])]
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)

        # one missing with E = 2: the check fails on the replaced member
        known = [None, other, payloads[2], payloads[3]]
        rebuilt = expected_rebuild(known, 2, 2, 0)
        self.require(not group_check([rebuilt] + known[1:], 2, 2), "the replaced member still passes the check")
        for _ in range(2):
            await self.rebuild_and_check(0, 0, None, rebuilt, RECOVERY_MISMATCH, kind="one_e2")

        # E = 1 has no check
        await self.rebuild_and_check(1, 0, None, expected_rebuild([None, other_small], 1, 1, 0), kind="one_e1")

        # two missing leave no redundancy to check
        known = [None, other, None, payloads[3]]
        await self.rebuild_and_check(2, 0, 2, expected_rebuild(known, 2, 2, 0, 2), kind="two_with_parity")
        for address, expected in ((COUNTER_RECOVERED, 2), (COUNTER_RECOVERY_MISMATCH, 2)):
            item = await self.read(address)
            self.expect(item.rdata == expected, f"counter 0x{address:03X} is {item.rdata}, expected {expected}")


@pyuvm.test()
class OecCounterWrap(OuterTest):
    """RECOVERED and RECOVERY_MISMATCH started at 0xFFFFFFFF in the simulator and counted past the wrap."""

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        registers = self.dut.u_reg.u_rec.counter_q
        names = ("RECOVERED", "RECOVERY_MISMATCH")
        for name in names:
            registers[tlm.COUNTER_NAMES.index(name)].value = tlm.MASK32
        await self.cycles(2)
        for name in names:
            self.model.preset_counter(name, tlm.MASK32)

        # E = 1 rebuilds without a check, E = 2 with a replaced member fails it
        single = self.group(1, 1)
        double = self.group(1, 2)
        other = self.members.payload()
        await self.open_context(0, 0x410, 1, 1)
        await self.open_context(1, 0x411, 1, 2)
        members = [self.member(1, 0x410, 1, single[1]), self.member(2, 0x411, 1, double[1]),
                   self.member(3, 0x411, 2, other)]
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        await self.rebuild_and_check(0, 0, None, single[0], kind="one_e1")
        mismatch = expected_rebuild([None, double[1], other], 1, 2, 0)
        await self.rebuild_and_check(1, 0, None, mismatch, RECOVERY_MISMATCH, kind="one_e2")

        for name in names:
            low = self.model.counters[name][0]
            self.require(low > tlm.MASK32, f"counter {name} did not pass its wrap in the model")
            item = await self.read(tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index(name))
            self.expect(item.rdata == low & tlm.MASK32, f"counter {name} 0x{item.rdata:08X}, expected "
                                                        f"0x{low & tlm.MASK32:08X}")


@pyuvm.test()
class OecCommands(OuterTest):
    """Every rejection of OEC_OPEN and OEC_REBUILD, each met alone, and OEC_STATUS during a rebuild."""

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        wide = self.group(3, 2)
        narrow = self.group(2, 1)
        single = self.group(1, 2)
        pair = self.group(1, 1)
        await self.open_context(0, 10, 3, 2)
        await self.open_context(1, 11, 2, 1)
        await self.open_context(2, 12, 1, 2)
        first = [self.member(1, 10, 3, wide[3]), self.member(2, 10, 4, wide[4]), self.member(3, 11, 1, narrow[1]),
                 self.member(4, 12, 0, single[0]), self.member(5, 12, 1, single[1])]
        await self.read_members(first)
        await self.quiesce()
        self.check_statuses(first)
        await self.expect_context(0, 10, 3, 2, [3, 4])
        await self.expect_context(1, 11, 2, 1, [1])
        await self.expect_context(2, 12, 1, 2, [0, 1])
        await self.expect_closed(3)

        # rebuild rejections, one reason each
        await self.rebuild(3, 100, 0, expect=False, reason="not_open")
        await self.rebuild(0, 100, 0, 2, expect=False, reason="count_two")
        await self.rebuild(1, 100, 0, 2, expect=False, reason="b_with_one_parity")
        await self.rebuild(1, 100, 0, expect=False, reason="count_one")
        await self.rebuild(2, 100, 2, expect=False, reason="a_not_data")
        await self.rebuild(2, 100, 0, expect=False, reason="a_collected")

        # open rejections, and the largest groups
        await self.open_context(3, 13, 0, 1, expect=False, reason="zero_size")
        await self.open_context(3, 13, 1, 0, expect=False, reason="parity_count")
        await self.open_context(3, 13, 1, 3, expect=False, reason="parity_count")
        await self.open_context(3, 13, 63, 2, expect=False, reason="too_large")
        await self.open_context(3, 12, 1, 1, expect=False, reason="same_group")
        await self.expect_closed(3)
        await self.open_context(3, 13, 62, 2, reason="largest")
        await self.expect_context(3, 13, 62, 2, [])
        await self.open_context(3, 13, 63, 1, reason="reopen_same_group")
        await self.expect_context(3, 13, 63, 1, [])
        await self.open_context(3, 13, 1, 1)

        second = [self.member(6, 10, 1, wide[1]), self.member(7, 13, 1, pair[1])]
        await self.read_members(second)
        await self.quiesce()
        self.check_statuses(second)
        await self.expect_context(0, 10, 3, 2, [1, 3, 4])
        await self.rebuild(0, 100, 1, 0, expect=False, reason="a_collected")
        await self.rebuild(0, 100, 0, 0, expect=False, reason="b_equal")
        await self.rebuild(0, 100, 0, 5, expect=False, reason="b_range")
        await self.rebuild(0, 100, 0, 1, expect=False, reason="b_collected")
        await self.rebuild(0, 100, 0, expect=False, reason="count_one")
        await self.push(90, expect=True)
        await self.rebuild(0, 90, 0, 2, expect=False, reason="tag_in_use")

        # a rebuild held at its first beat: in progress for every other command
        self.hold_output()
        item = await self.rebuild(0, 91, 0, 2)
        flags = await self.read(tlm.ctx_flags(0), gap=0)
        self.expect(flags.rdata & tlm.CTX_FROZEN, f"CTX_FLAGS 0x{flags.rdata:X} of context 0 just after its rebuild "
                                               f"was accepted, expected FROZEN")
        status = await self.read(tlm.OEC_STATUS)
        expected = 1 | 0 << 4 | 91 << 8
        self.expect(status.rdata == expected, f"OEC_STATUS 0x{status.rdata:08X}, expected 0x{expected:08X}")
        await self.rebuild(3, 92, 0, expect=False, reason="in_progress")
        await self.rebuild(0, 92, 2, 0, expect=False, reason="in_progress")
        await self.open_context(0, 10, 3, 2, expect=False, reason="rebuild_in_progress")
        await self.open_context(0, 20, 1, 1, expect=False, reason="rebuild_in_progress")
        await self.open_context(1, 10, 1, 1, expect=False, reason="same_group")
        await self.push(91, expect=False)
        await self.wait_offered(91, item.cycle - 1, REBUILD_WAIT)
        status = await self.read(tlm.OEC_STATUS)
        self.expect(status.rdata == expected, f"OEC_STATUS 0x{status.rdata:08X} with the first beat held, "
                                              f"expected 0x{expected:08X}")
        self.release_output()
        await self.expect_rebuilt(item, 91, wide[0], kind="two_data")
        await self.cycles(tlm.TAG_FREE_DELAY + 4)
        status = await self.read(tlm.OEC_STATUS)
        self.expect(status.rdata & 1 == 0, f"OEC_STATUS 0x{status.rdata:08X} after the rebuilt packet left")

        await self.rebuild_and_check(3, 0, None, pair[0], kind="one_e1")
        await self.rebuild_and_check(0, 2, 0, wide[2], kind="two_data")
        await self.abort(90)
        await self.quiesce()
        await self.write(tlm.TAG_UNRESERVE, 90)


@pyuvm.test()
class OecCollection(OuterTest):
    """Members that are not collected for each reason, a member of another status, the bitmap halves and irq."""

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 0.8
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_MEMBER_DROP | tlm.IRQ_GROUP_BROKEN)
        small = self.group(1, 1)
        wide = self.group(40, 2)
        await self.open_context(0, 40, 40, 2)
        await self.open_context(1, 41, 1, 1)
        await self.open_context(2, 42, 1, 1)
        await self.open_context(3, 43, 1, 1)

        # In-order jobs, so the duplicate leaves after the member it repeats. Group 39 is not open, index 5 is
        # out of range, and the MISCORRECTED member is ignored.
        members = [self.member(1, 39, 0, small[0]), self.member(2, 42, 5, small[1]),
                   self.member(3, 41, 1, small[1]), self.member(4, 41, 1, self.members.payload()),
                   Member(5, 43, 0, self.stim.sector(5, MISCORRECTED), good=False),
                   self.member(6, 40, 35, wide[35]), self.member(7, 40, 2, wide[2])]
        for member in members:
            member.in_order = True
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        self.require(self.status_of(5) == MISCORRECTED_STATUS, f"MISCORRECTED stimulus is {self.status_of(5)}")
        await self.check_irq("after members that were not collected")
        await self.expect_irq_bits(tlm.IRQ_MEMBER_DROP, when="after members that were not collected")

        # the high half of the bitmap as it stood at the last read of the low half, zero after reset
        high = await self.read(tlm.ctx_bitmap_hi(0))
        self.expect(high.rdata == 0, f"CTX_BITMAP_HI 0x{high.rdata:08X} before any read of the low half, "
                                     f"expected 0")
        await self.expect_context(0, 40, 40, 2, [2, 35])
        await self.expect_context(1, 41, 1, 1, [1], tlm.CTX_NOT_COLLECTED)
        await self.expect_context(2, 42, 1, 1, [], tlm.CTX_NOT_COLLECTED)
        await self.expect_context(3, 43, 1, 1, [])
        for reason in ("group_not_open", "index_range", "duplicate"):
            cover_oec("oec_not_collected", reason)
        cover_oec("oec_member", "collected")
        cover_oec("oec_member", "not_good")

        # the duplicate added nothing, so the rebuild gives the written payload
        await self.rebuild_and_check(1, 0, None, small[0], kind="one_e1")

        member = self.member(8, 40, 41, wide[41])
        await self.read_members([member])
        await self.quiesce()
        self.check_statuses([member])
        await self.read(tlm.ctx_bitmap_lo(1))
        high = await self.read(tlm.ctx_bitmap_hi(0))
        self.expect(high.rdata == 1 << 3, f"CTX_BITMAP_HI 0x{high.rdata:08X} of context 0 before its low half "
                                          f"was read again, expected 0x00000008")
        await self.expect_context(0, 40, 40, 2, [2, 35, 41])
        cover_oec("oec_member", "bitmap_high")
        await self.expect_irq_bits(0, when="after a collected member")
        await self.check_irq("at the end")


@pyuvm.test()
class OecBroken(OuterTest):
    """A collected packet cut by an ABORT breaks its context; COLLECTING while a member packet is held."""

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_MEMBER_DROP | tlm.IRQ_GROUP_BROKEN)
        payloads = self.group(1, 2)
        await self.open_context(2, 50, 1, 2)
        members = [self.member(1, 50, 1, payloads[1]), self.member(2, 50, 2, payloads[2])]
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        await self.expect_context(2, 50, 1, 2, [1, 2])

        # an aborted member that never reached the output adds nothing
        await self.push_member(Member(3, 50, 0, None))
        await self.abort(3)
        await self.quiesce()
        await self.write(tlm.TAG_UNRESERVE, 3)
        await self.expect_context(2, 50, 1, 2, [1, 2])

        # a member held after a few beats keeps its context COLLECTING
        member = self.member(4, 50, 0, payloads[0])
        self.hold_output()
        await self.read_members([member])
        await self.wait_offered(4)
        await self.pass_beats(5)
        await self.cycles(4)
        flags = await self.read(tlm.ctx_flags(2))
        self.expect(flags.rdata == tlm.CTX_COLLECTING, f"CTX_FLAGS 0x{flags.rdata:X} with a member packet held at "
                                                    f"beat 5, expected COLLECTING")
        await self.rebuild(2, 100, 0, expect=False, reason="collecting")

        # the cut leaves the bit clear and the context broken
        await self.abort(4)
        await self.cycles(2)
        self.release_output(0.7)
        await self.quiesce()
        self.check_statuses([member])
        packet = self.packet_log.of(4)
        self.expect(len(packet) == 1 and packet[0].user[-1] >> 8 & 7 == ABORTED,
                    f"{len(packet)} packets of the cut member, expected one ending ABORTED")
        cover_oec("oec_member", "cut")
        await self.expect_context(2, 50, 1, 2, [1, 2], tlm.CTX_BROKEN)
        await self.check_irq("after the cut")
        await self.expect_irq_bits(tlm.IRQ_GROUP_BROKEN, when="after the cut")
        await self.rebuild(2, 100, 0, expect=False, reason="broken")

        # opening again clears it
        await self.open_context(2, 50, 1, 2)
        await self.expect_context(2, 50, 1, 2, [])
        members = [self.member(5, 50, 1, payloads[1]), self.member(6, 50, 2, payloads[2])]
        await self.read_members(members)
        await self.quiesce()
        await self.rebuild_and_check(2, 0, None, payloads[0], kind="one_e2")


@pyuvm.test()
class OecHeldMembers(OuterTest):
    """Held members recovered later: one meets a rebuild of its own index, one its context reopened."""

    def asperity(self):
        return ThermalAsperity(ASPERITY_FIRST, ASPERITY_LENGTH, flagged=False)

    def window(self):
        return ASPERITY_FIRST, ASPERITY_FIRST + ASPERITY_LENGTH - 1

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        await self.set_recovery_params(self.stim.params)
        first, last = self.window()
        await self.set_window(0, first, last)
        await self.write(tlm.EW_CTRL, 1)
        rebuilt = self.group(2, 1)
        old = self.group(1, 1)
        new = self.group(1, 1)
        await self.open_context(0, 60, 2, 1)
        await self.open_context(1, 61, 1, 1)
        members = [self.member(1, 60, 0, rebuilt[0], hold=True, asperity=self.asperity(), good=False),
                   self.member(2, 60, 1, rebuilt[1]), self.member(3, 60, 2, rebuilt[2]),
                   self.member(4, 61, 0, old[0], hold=True, asperity=self.asperity(), good=False)]
        for member in (members[0], members[3]):
            normal = self.model_result(member.item, self.normal())
            recovered = self.model_result(member.item, self.stim.params, [self.window()])
            self.require(normal.status == FAILED and recovered.status == GOOD,
                         f"asperity member tag {member.tag}: {normal.status_name} with the normal set and "
                         f"{recovered.status_name} with the recovery set and window, expected FAILED and GOOD")
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        await self.expect_context(0, 60, 2, 1, [1, 2])

        # the recovered member of index 0 leaves while the rebuild of index 0 holds the context frozen
        self.hold_output()
        await self.recover(1, 11, expect=True)
        await self.wait_offered(11)
        tag = self.rebuild_tag()
        item = await self.rebuild(0, tag, 0)
        self.release_output()
        await self.expect_rebuilt(item, tag, rebuilt[0], kind="one_e1")
        await self.quiesce()
        self.require(self.status_of(11) == GOOD, f"recovered member is {self.status_of(11)}, expected GOOD")
        await self.expect_context(0, 60, 2, 1, [1, 2], tlm.CTX_NOT_COLLECTED)
        await self.expect_irq_bits(tlm.IRQ_MEMBER_DROP, when="after the recovered member met the frozen context")
        cover_oec("oec_not_collected", "frozen_same_index")

        # the context of group 61 is opened for group 62 before the held member of group 61 is recovered
        await self.open_context(1, 62, 1, 1)
        member = self.member(5, 62, 1, new[1])
        await self.read_members([member])
        await self.quiesce()
        await self.recover(4, 12, expect=True)
        await self.quiesce()
        self.require(self.status_of(12) == GOOD, f"recovered member is {self.status_of(12)}, expected GOOD")
        await self.expect_context(1, 62, 1, 1, [1])
        await self.expect_irq_bits(tlm.IRQ_MEMBER_DROP, when="after the recovered member of a closed group")
        cover_oec("oec_not_collected", "old_group")
        await self.rebuild_and_check(1, 0, None, new[0], kind="one_e1")
        await self.write(tlm.EW_CTRL, 0)


@pyuvm.test()
class OecRebuildAbort(OuterTest):
    """ABORT of a rebuilt tag in the check pass, before its first beat, at it and in the packet, then the next rebuild."""

    async def next_rebuild(self, aborted_tag, aborted_after, payload):
        """The next rebuild as soon as the aborted packet has left; it is order free for the record's 8 cycles.

        A rejection after those cycles is an error, and the command is repeated until it is accepted so that
        the delay can be reported and the later cases still run.
        """
        packet = await self.wait_packet(aborted_tag, aborted_after)
        if packet is None:
            return
        free = packet.last_cycle + OEC_DRAIN
        tag = self.rebuild_tag()
        late = None
        first = None
        while True:
            item = await self.rebuild(0, tag, 0, expect=None)
            first = item.cycle - 1 if first is None else first
            if not item.slverr:
                break
            if item.cycle - 1 > free and late is None:
                late = item.cycle - 1
            if item.cycle - packet.last_cycle > NEXT_REBUILD_LIMIT:
                self.expect(False, f"OEC_REBUILD still rejected {NEXT_REBUILD_LIMIT} cycles after the aborted tag "
                                   f"{aborted_tag} left at cycle {packet.last_cycle}")
                return
        delay = item.cycle - 1 - packet.last_cycle
        if first <= free:
            self.next_delays.append(delay)
        if late is not None:
            self.expect(False, f"OEC_REBUILD rejected at cycle {late}, {late - packet.last_cycle} cycles after the "
                               f"aborted tag {aborted_tag} left at cycle {packet.last_cycle}, and accepted "
                               f"{delay} cycles after it")
        await self.expect_rebuilt(item, tag, payload, kind="one_e2")
        await self.cycles(tlm.TAG_FREE_DELAY + 4)

    def expect_aborted(self, tag, after, beats=None):
        packets = [packet for packet in self.packet_log.of(tag) if packet.last_cycle > after]
        self.expect(len(packets) == 1, f"{len(packets)} packets of rebuilt tag {tag}, expected one")
        if not packets:
            return None
        packet = packets[0]
        fields = tlm.tuser_fields(packet.user[-1])
        self.expect(fields["status"] == ABORTED, f"rebuilt tag {tag} left with status {fields['status']}")
        cover_oec("oec_rebuilt_status", "ABORTED")
        if beats == 1:
            self.expect(len(packet.data) == 1 and fields["status_only"],
                        f"rebuilt tag {tag}: {len(packet.data)} beats, expected one status-only beat")
        elif beats is not None:
            self.expect(len(packet.data) == beats, f"rebuilt tag {tag}: {len(packet.data)} beats, expected {beats}")
        return packet

    async def body(self):
        self.next_delays = []
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        payloads = self.group(1, 2)
        await self.open_context(0, 70, 1, 2)
        members = [self.member(1, 70, 1, payloads[1]), self.member(2, 70, 2, payloads[2])]
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        await self.expect_context(0, 70, 1, 2, [1, 2])

        # in the check pass
        tag = self.rebuild_tag()
        item = await self.rebuild(0, tag, 0)
        await self.abort(tag, gap=0)
        await self.next_rebuild(tag, item.cycle - 1, payloads[0])
        self.expect_aborted(tag, item.cycle - 1, 1)
        cover_oec("oec_rebuild_abort", "check")
        await self.abort(tag)

        # ready behind a sector's packet that holds the output
        self.hold_output()
        blocker = self.stim.sector(80)
        await self.run_jobs([(80, False, False)], FULL)
        await self.send([blocker])
        await self.wait_offered(80)
        tag = self.rebuild_tag()
        item = await self.rebuild(0, tag, 0)
        await self.cycles(REBUILD_LATENCY + 100)
        await self.abort(tag)
        self.release_output()
        await self.next_rebuild(tag, item.cycle - 1, payloads[0])
        self.expect_aborted(tag, item.cycle - 1, 1)
        cover_oec("oec_rebuild_abort", "ready")

        # first beat on offer: it leaves, and the next beat ends the packet
        self.hold_output()
        tag = self.rebuild_tag()
        item = await self.rebuild(0, tag, 0)
        await self.wait_offered(tag, item.cycle - 1, REBUILD_WAIT)
        await self.abort(tag)
        await self.cycles(4)
        self.release_output()
        await self.next_rebuild(tag, item.cycle - 1, payloads[0])
        packet = self.expect_aborted(tag, item.cycle - 1, 2)
        if packet is not None:
            self.expect(packet.data[0] == beats_of(dataword_of(payloads[0]))[0],
                        f"rebuilt tag {tag}: the beat on offer at the ABORT changed")
        cover_oec("oec_rebuild_abort", "first_offered")

        # in the packet, with a second ABORT that only sets ABORT_UNKNOWN
        self.release_output(0.5)
        tag = self.rebuild_tag()
        item = await self.rebuild(0, tag, 0)
        await self.wait_offered(tag, item.cycle - 1, REBUILD_WAIT)
        monitor = self.env.output.monitor
        base = monitor.beats
        await self.wait_for(lambda: monitor.beats >= base + 100, REBUILD_WAIT)
        await self.abort(tag, gap=0)
        await self.abort(tag, gap=0)
        cover_oec("oec_rebuild_abort", "second_abort")
        await self.next_rebuild(tag, item.cycle - 1, payloads[0])
        packet = self.expect_aborted(tag, item.cycle - 1)
        if packet is not None:
            self.expect(100 <= len(packet.data) < tlm.OUT_BEATS, f"rebuilt tag {tag}: {len(packet.data)} beats, "
                                                                 f"expected a cut after 100")
        cover_oec("oec_rebuild_abort", "packet")
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(item.rdata & tlm.IRQ_ABORT_UNKNOWN, f"IRQ_STATUS 0x{item.rdata:02X} after a second ABORT of "
                                                        f"a rebuilt tag, expected ABORT_UNKNOWN")

        # An ABORT at every stage with the output idle. The tag leaves once: ABORTED, or whole when the ABORT
        # came after its last beat.
        self.release_output()
        for delay in ((0, 60, 200, 262, 266, 290, 330, 420, 520, 600, 700) if self.long else (150, 280, 420)):
            tag = self.rebuild_tag()
            item = await self.rebuild(0, tag, 0)
            await self.cycles(delay)
            abort = await self.abort(tag, gap=0)
            await self.next_rebuild(tag, item.cycle - 1, payloads[0])
            packets = [packet for packet in self.packet_log.of(tag) if packet.last_cycle > item.cycle - 1]
            whole = (len(packets) == 1 and tlm.tuser_fields(packets[0].user[-1])["status"] == RECOVERED
                     and abort.cycle - 1 >= packets[0].last_cycle - MEET_CYCLES)
            if whole:
                self.expect(packets[0].data == beats_of(dataword_of(payloads[0])),
                            f"rebuilt tag {tag} left whole before its ABORT with wrong data")
            else:
                self.expect_aborted(tag, item.cycle - 1)
        if self.next_delays:
            save_metrics(type(self).__name__, {"next_rebuild_delay_max": max(self.next_delays)})
            self.logger.info(f"next rebuild, tried within 8 cycles of the last packet, accepted {self.next_delays} "
                             f"cycles after it")


@pyuvm.test()
class OecMeetings(OuterTest):
    """Opens and rebuilds that meet a collection: mid-packet, at a first beat and at a last beat."""

    async def start_in_packet(self, member, beats=100):
        """Sends one member with random backpressure and returns once beats of it have left."""
        self.release_output(0.5)
        await self.read_members([member])
        await self.wait_offered(member.tag)
        monitor = self.env.output.monitor
        base = monitor.beats
        await self.wait_for(lambda: monitor.beats >= base + beats, REBUILD_WAIT)

    async def meet(self, offset, command):
        """Lets the held beat transfer offset edges after the setup edge of the command, then holds the output.

        Returns the command's item and the measured offset of the transfer from its setup edge.
        """
        dut = self.dut
        await RisingEdge(dut.clk)
        start_at, ready_at = (0, offset) if offset >= 0 else (-offset, 0)
        task = None
        transfer = None
        for edge in range(max(start_at, ready_at) + 1):
            if edge == start_at:
                task = cocotb.start_soon(command())
            if edge == ready_at:
                dut.m_axis_tready.value = 1
            await RisingEdge(dut.clk)
            if edge == ready_at:
                self.expect(dut.m_axis_tvalid.value == 1, "no beat on offer at the meeting")
                transfer = cycle_now()
                dut.m_axis_tready.value = 0
        item = await task
        return item, transfer - (item.cycle - 1)

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        offsets = (-12, -8, -4, -2, -1, 0, 1, 2, 4, 8, 12) if self.long else (-12, 12)
        tag = iter(range(1, 120))

        # opens in the middle of a collected packet, to another group and to the same one
        old = self.group(1, 1)
        payloads = self.group(1, 1)
        await self.open_context(0, 90, 1, 1)
        await self.start_in_packet(self.member(next(tag), 90, 1, old[1]))
        await self.open_context(0, 91, 1, 1)
        cover_oec("oec_meeting", "open_mid_packet")
        await self.quiesce()
        await self.expect_context(0, 91, 1, 1, [])
        await self.start_in_packet(self.member(next(tag), 91, 1, self.members.payload()))
        await self.open_context(0, 91, 1, 1, reason="reopen_same_group")
        cover_oec("oec_meeting", "open_same_group_mid_packet")
        await self.quiesce()
        await self.expect_context(0, 91, 1, 1, [])
        await self.expect_irq_bits(0, when="after two packets cut off from their context by an open")
        self.release_output()
        await self.read_members([self.member(next(tag), 91, 1, payloads[1])])
        await self.quiesce()
        await self.rebuild_and_check(0, 0, None, payloads[0], kind="one_e1")

        # an open and the first beat of a member of its group
        self.hold_output()
        for trial, offset in enumerate(offsets):
            group = 0x400 + trial
            member = self.member(next(tag), group, 1, self.members.payload())
            await self.read_members([member])
            await self.wait_offered(member.tag)
            item, seen = await self.meet(offset, lambda: self.apb.write(tlm.OEC_OPEN, tlm.open_word(1, group, 1, 1), 0))
            self.expect(not item.slverr, f"OEC_OPEN of group {group} rejected")
            await self.finish_packet()
            await self.cycles(tlm.RECORD_DELAY + 8)
            view = await self.context(1)
            drop = (await self.read(tlm.IRQ_STATUS)).rdata & tlm.IRQ_MEMBER_DROP
            await self.write(tlm.IRQ_STATUS, tlm.IRQ_MEMBER_DROP)
            collected = view.count == 1 and view.bitmap == 2
            self.expect(collected != bool(drop) and view.count in (0, 1),
                        f"open at offset {seen}: count {view.count}, MEMBER_DROP {int(bool(drop))}, "
                        f"expected exactly one of them")
            if abs(seen) > MEET_CYCLES:
                self.expect(collected == (seen > 0), f"open {abs(seen)} cycles {'before' if seen > 0 else 'after'} "
                                                     f"the first beat: {'collected' if collected else 'dropped'}")
            cover_oec("oec_meeting", "open_first_collected" if collected else "open_first_dropped")

        # a rebuild and the first beat of the missing member
        payloads = self.group(1, 1)
        await self.open_context(2, 110, 1, 1)
        for offset in offsets:
            view = await self.context(2)
            if view.count != 1:
                await self.open_context(2, 110, 1, 1)
                await self.read_members([self.member(next(tag), 110, 1, payloads[1])])
                await self.finish_packet()
                await self.cycles(tlm.RECORD_DELAY + 8)
            member = self.member(next(tag), 110, 0, payloads[0])
            await self.read_members([member])
            await self.wait_offered(member.tag)
            rebuilt = self.rebuild_tag()
            item, seen = await self.meet(offset, lambda: self.apb.write(tlm.OEC_REBUILD, tlm.rebuild_word(2, rebuilt, 0), 0))
            await self.finish_packet()
            accepted = not item.slverr
            if accepted:
                await self.finish_packet()
                await self.expect_rebuilt(item, rebuilt, payloads[0])
            await self.cycles(tlm.RECORD_DELAY + 8)
            view = await self.context(2)
            collected = view.count == 2
            self.expect(accepted != collected, f"rebuild at offset {seen}: {'accepted' if accepted else 'rejected'} "
                                               f"and the member {'collected' if collected else 'not collected'}")
            if accepted:
                self.expect(view.flags & tlm.CTX_NOT_COLLECTED, f"member not collected with CTX_FLAGS 0x{view.flags:X}")
                cover_oec("oec_not_collected", "frozen")
            if abs(seen) > MEET_CYCLES:
                self.expect(accepted == (seen > 0), f"rebuild {abs(seen)} cycles from the first beat "
                                                    f"{'accepted' if accepted else 'rejected'}")
            cover_oec("oec_meeting", "rebuild_first_accepted" if accepted else "rebuild_first_rejected")
            await self.cycles(tlm.TAG_FREE_DELAY + 4)

        # a rebuild and the last beat of a member of its context
        payloads = self.group(1, 2)
        for offset in offsets:
            await self.open_context(3, 120, 1, 2)
            await self.read_members([self.member(next(tag), 120, 1, payloads[1])])
            await self.finish_packet()
            member = self.member(next(tag), 120, 2, payloads[2])
            await self.read_members([member])
            await self.wait_offered(member.tag)
            await self.pass_beats(tlm.OUT_BEATS - 1)
            rebuilt = self.rebuild_tag()
            await self.wait_for(lambda: self.dut.m_axis_tvalid.value == 1, 1000)
            item, seen = await self.meet(offset, lambda: self.apb.write(tlm.OEC_REBUILD, tlm.rebuild_word(3, rebuilt, 0), 0))
            accepted = not item.slverr
            if accepted:
                await self.finish_packet()
                await self.expect_rebuilt(item, rebuilt, payloads[0])
            await self.cycles(tlm.RECORD_DELAY + 8)
            await self.expect_context(3, 120, 1, 2, [1, 2])
            if abs(seen) > MEET_CYCLES:
                self.expect(accepted == (seen < 0), f"rebuild {abs(seen)} cycles from the last beat "
                                                    f"{'accepted' if accepted else 'rejected'}")
            cover_oec("oec_meeting", "rebuild_last_accepted" if accepted else "rebuild_last_rejected")
            await self.cycles(tlm.TAG_FREE_DELAY + 4)
        self.release_output()


@pyuvm.test()
class OecReset(OuterTest):
    """Reset during a collection, in a check pass and in a rebuilt packet; accesses at the reset edge."""

    async def reset_with_open(self, lead_context):
        """Reset with an OEC_OPEN whose setup phase ends one edge before the block leaves reset."""
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        task = cocotb.start_soon(self.apb.access(tlm.OEC_OPEN, True, tlm.open_word(lead_context, 1, 1, 1), gap=0))
        await RisingEdge(dut.clk)
        leave = cycle_now()
        self.model.left_reset(leave)
        item = await task
        self.expect(item.slverr == 1, f"OEC_OPEN set up before the block left reset at cycle {leave}: {item}")

    async def after_reset(self):
        """The first access after reset completes normally and shows every context closed."""
        item = await self.read(tlm.OEC_STATUS, gap=0)
        self.expect(item.rdata == 0 and not item.slverr, f"OEC_STATUS 0x{item.rdata:08X} in the first cycle after "
                                                         f"reset")
        cover_oec("oec_after_reset", "status")
        for context in range(CONTEXTS):
            await self.expect_closed(context)
        await self.setup_outer()

    async def body(self):
        await self.setup_outer()
        self.env.output.sink.ready_probability = 1.0
        monitor = self.env.output.monitor

        # a member packet half collected
        payloads = self.group(1, 1)
        await self.open_context(0, 130, 1, 1)
        self.release_output(0.5)
        await self.read_members([self.member(1, 130, 1, payloads[1])])
        await self.wait_offered(1)
        base = monitor.beats
        await self.wait_for(lambda: monitor.beats >= base + 100, REBUILD_WAIT)
        await self.reset()
        cover_oec("oec_reset", "collection")
        await self.after_reset()

        # an open in the first cycle after reset, then a rebuild reset in its check pass
        await self.reset()
        item = await self.write(tlm.OEC_OPEN, tlm.open_word(0, 131, 1, 2), gap=0)
        self.expect(not item.slverr, "OEC_OPEN in the first cycle after reset rejected")
        cover_oec("oec_after_reset", "open")
        await self.setup_outer()
        self.release_output()
        payloads = self.group(1, 2)
        members = [self.member(2, 131, 1, payloads[1]), self.member(3, 131, 2, payloads[2])]
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        await self.expect_context(0, 131, 1, 2, [1, 2])
        await self.rebuild(0, 210, 0)
        await self.cycles(50)
        await self.reset()
        cover_oec("oec_reset", "check")
        await self.after_reset()
        self.expect(not self.packet_log.of(210), "a packet of the rebuild abandoned in its check pass left")

        # a rebuilt packet half sent
        payloads = self.group(1, 1)
        await self.open_context(0, 132, 1, 1)
        await self.read_members([self.member(4, 132, 1, payloads[1])])
        await self.quiesce()
        self.release_output(0.5)
        item = await self.rebuild(0, 211, 0)
        await self.wait_offered(211, item.cycle - 1, REBUILD_WAIT)
        base = monitor.beats
        await self.wait_for(lambda: monitor.beats >= base + 100, REBUILD_WAIT)
        await self.reset()
        cover_oec("oec_reset", "rebuilt_packet")
        await self.after_reset()

        # an open set up in reset has no effect, and the rebuild path starts clean
        await self.reset_with_open(2)
        await self.expect_closed(2)
        await self.setup_outer()
        self.release_output()
        for tag in (210, 211):
            await self.push(tag, expect=True)
        payloads = self.group(1, 1)
        await self.open_context(0, 133, 1, 1)
        await self.read_members([self.member(5, 133, 1, payloads[1])])
        await self.quiesce()
        await self.rebuild_and_check(0, 0, None, payloads[0], kind="one_e1")
        for tag in (210, 211):
            await self.abort(tag)
        await self.quiesce()
        for tag in (210, 211):
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class OecStream(OuterTest):
    """The use-case-1 stream twice, outside any group and then as one group of 22 and 2, with its lost output cycles."""

    snr_db = 9.25
    jitter = STREAM_JITTER

    async def run_stream(self, items, member_tags, group=None):
        gaps = OutputGaps(self.dut, set(member_tags) if group is not None else set())
        cocotb.start_soon(gaps.run())
        members = [Member(tag, group, index, item) for index, (tag, item) in enumerate(zip(member_tags, items))]
        stalls = len(self.source.stalls)
        await self.read_members(members, LINE)
        await self.quiesce()
        gaps.running = False
        first_end = items[0].last_cycle
        stalls = [cycle for cycle in self.source.stalls[stalls:] if cycle > first_end]
        starts = [item.first_cycle for item in items]
        done = sorted(packet.last_cycle for packet in self.packet_log.packets if packet.user[0] & 0xFF in member_tags)
        count = len(items)
        return {
            "stalls_after_first": len(stalls),
            "input_cycles_per_sector": (starts[-1] - starts[0]) / (count - 1),
            "output_cycles_per_sector": (done[-1] - done[0]) / (count - 1) if len(done) == count else None,
            "packet_gap_cycles": gaps.counts[group is not None].gaps,
            "gap_cycles": gaps.counts[group is not None].gap_cycles,
        }

    async def body(self):
        size, parity = 22, 2
        count = size + parity
        self.require(count == STREAM_SECTORS, f"stream of {STREAM_SECTORS} sectors against a group of {count}")
        await self.set_params(self.stim.params)
        self.env.output.sink.ready_probability = 1.0
        payloads = self.group(size, parity)
        items = [self.members.sector(index, payload, label=f"stream {index}") for index, payload in enumerate(payloads)]

        baseline = await self.run_stream(items, list(range(count)))
        copies = [type(item)("sector", 100 + index, item.data, item.flags, True, item.last_at, item.label)
                  for index, item in enumerate(items)]
        await self.open_context(0, 0x0DD, size, parity)
        grouped = await self.run_stream(copies, list(range(100, 100 + count)), 0x0DD)

        good = [index for index in range(count) if self.status_of(100 + index) == GOOD]
        self.require([self.status_of(index) for index in range(count)] ==
                     [self.status_of(100 + index) for index in range(count)],
                     "the two streams decode to different statuses")
        await self.expect_context(0, 0x0DD, size, parity, good)
        save_metrics(type(self).__name__, {"baseline_" + key: value for key, value in baseline.items()
                                           if key != "gap_cycles"})
        save_metrics(type(self).__name__, {"member_" + key: value for key, value in grouped.items()
                                           if key != "gap_cycles"})
        self.logger.info(f"stream outside any group: {baseline}")
        self.logger.info(f"stream as one group: {grouped}")
        for name, figures in (("outside any group", baseline), ("as one group", grouped)):
            self.expect(figures["stalls_after_first"] == 0, f"stream {name}: input stalled on "
                                                            f"{figures['stalls_after_first']} cycles after the "
                                                            f"first sector")
            self.expect(figures["input_cycles_per_sector"] <= LINE_CYCLES_PER_SECTOR,
                        f"stream {name}: {figures['input_cycles_per_sector']:.1f} input cycles per sector")
            rate = figures["output_cycles_per_sector"]
            self.expect(rate is not None and rate <= LINE_CYCLES_PER_SECTOR,
                        f"stream {name}: {rate} output cycles per sector")
        self.expect(grouped["packet_gap_cycles"] <= baseline["packet_gap_cycles"],
                    f"{grouped['packet_gap_cycles']} cycles inside member packets with m_axis_tready high and no beat "
                    f"offered, against {baseline['packet_gap_cycles']} outside any group, first at cycles "
                    f"{grouped['gap_cycles']}")
