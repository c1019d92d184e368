import random

import cocotb
import pyuvm

from encoder import LONG, SHORT, FULL_LAST, ParityCheck, PayloadItem, payload_beats, random_payload
from env import CODE_LAYERS, cover, save_metrics
from gating import GateMonitor
from mtmodel import tlm
from mtmodel.oec import WRONG_CODE
from mtmodel.params import MODE_JOINT
from mtmodel.sector import FAILED, GOOD, RECOVERED, run_sector
from outer_read import beats_of, codeword_bytes, dataword_of, group_check
from stream import FULL, LINE, RANDOM
from stream_sweep import JITTER as STREAM_JITTER
from test_lms import EN0, LmsTest, zeroed
from test_outer import Member, OuterTest
from test_readers import JOINT_STREAM_JITTER, JOINT_STREAM_SNR_DB, ReaderTest
from test_top import (HARD_SNR_DB, LINE_CYCLES_PER_SECTOR, MAX_AVERAGE_ITERATIONS, MAX_AVERAGE_PASSES,
                      MAX_CYCLES_PER_ITERATION, PUSH_LEAD, EncoderTest, SectorTest)
from timing import cycle_now

A, B = tlm.CODE_A, tlm.CODE_B

# use-case-1 operating points: code A's stream SNR, and code B's lowest on the 0.25 dB grid within the load
STREAM_SNR_DB = 9.25
CODE_B_STREAM_SNR_DB = 9.0
MIXED_SECTORS = 24

# OFFSET and OFFSET_B of the offset tests, far enough apart that a sector decodes differently with each
OFFSET_A_TEST = 0
OFFSET_B_TEST = 3


def packet_code(user):
    return user >> tlm.TUSER_CODE_BIT & 1


class CodeTest(SectorTest):
    """Sectors of both codes; the model's result of a sector takes its code and the set's offset of that code."""

    def model_result(self, item, params=None, windows=(), code=A):
        samples, erased = tlm.unpack_beats(item.data, item.flags)
        params = params or self.stim.params
        return run_sector(samples, erased, params.for_code(code), erasure_windows=windows,
                          code=self.stim.code_of(code), keep_debug=False)

    async def run_coded(self, jobs, pacing=LINE):
        """Pushes (tag, in_order, hold, code) jobs, then waits past the push window."""
        self.source.pacing = pacing
        for tag, in_order, hold, code in jobs:
            await self.push(tag, in_order, hold, expect=True, code=code)
        await self.cycles(PUSH_LEAD)

    def packets_of(self, tag):
        return [entry for entry in self.env.scoreboard.packets if entry[2] & 0xFF == tag]

    def expect_packet(self, tag, code, beats):
        packets = self.packets_of(tag)
        if not packets:
            self.expect(False, f"tag {tag}: no packet")
            return
        _, _, user, length = packets[-1]
        self.expect(packet_code(user) == code and length == beats,
                    f"tag {tag}: packet of code {tlm.CODE_NAMES[packet_code(user)]} with {length} beats, expected "
                    f"code {tlm.CODE_NAMES[code]} with {beats}")


@pyuvm.test()
class CodeBPushes(CodeTest):
    """JOB_PUSH and JOB_PUSH_B interleaved with rejections, sectors of both codes in both delivery modes."""

    async def body(self):
        await self.set_params(self.stim.params)

        # either register rejects a tag in use by the other, and a full queue of both codes
        await self.push(1, expect=True, code=B)
        await self.push(1, expect=False, code=A)
        await self.push(2, expect=True, code=A)
        await self.push(2, expect=False, code=B)
        await self.push(1, expect=False, code=B)
        for tag in range(3, 17):
            await self.push(tag, expect=True, code=tag & 1)
        await self.push(40, expect=False, code=B)
        await self.push(41, expect=False, code=A)
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata & 0x1F == tlm.QUEUE_DEPTH, f"STATUS 0x{item.rdata:08X} with a full queue")
        await self.abort_queued(list(range(1, 17)))
        for tag in range(1, 17):
            await self.write(tlm.TAG_UNRESERVE, tag)

        # completion mode, then in order with backpressure, codes alternating and in pairs
        codes = (B, A, B, B, A, A, B, A)
        for in_order, base in ((False, 20), (True, 30)):
            self.env.output.sink.ready_probability = 0.5 if in_order else 0.9
            tags = [base + index for index in range(len(codes))]
            sectors = [self.stim.sector(tag, code=code) for tag, code in zip(tags, codes)]
            for sector, code in zip(sectors, codes):
                result = self.model_result(sector, code=code)
                self.require(result.status == GOOD, f"tag {sector.tag} of code {tlm.CODE_NAMES[code]} is "
                                                    f"{result.status_name}")
            await self.run_coded([(tag, in_order, False, code) for tag, code in zip(tags, codes)], RANDOM)
            await self.send(sectors)
            await self.quiesce()
            for tag, code in zip(tags, codes):
                self.expect_packet(tag, code, tlm.OUT_BEATS_OF[code])


@pyuvm.test()
class CodeBAborts(CodeTest):
    """An ABORT cutting a code-B packet, and one of a queued code-B job, whose status-only packet has code A."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.3
        await self.set_params(self.stim.params)
        await self.run_coded([(50, False, False, B), (51, True, False, A), (52, False, False, B)], FULL)
        monitor = self.env.output.monitor
        base = monitor.beats
        await self.send([self.stim.sector(50, code=B)])
        await self.wait_for(lambda: monitor.beats >= base + 100)
        await self.abort(50)
        await self.abort(52)
        await self.send([self.stim.sector(51, code=A)])
        await self.quiesce()
        packets = self.packets_of(50)
        self.require(packets and 100 <= packets[-1][3] < tlm.OUT_BEATS_OF[B], "the code-B packet was not cut")
        if packets:
            self.expect(packet_code(packets[-1][2]), "the cut code-B packet has code A")
        self.expect_packet(52, A, 1)
        self.expect_packet(51, A, tlm.OUT_BEATS_OF[A])

        # a reserved tag's sector is discarded, then the tag is free for a code-B job
        await self.run_coded([(53, True, False, B)], FULL)
        await self.send([self.stim.sector(52, code=B, label="reserved"), self.stim.sector(53, code=B)])
        await self.quiesce()
        await self.run_coded([(52, True, False, B)], FULL)
        await self.send([self.stim.sector(52, code=B)])
        await self.quiesce()
        self.expect_packet(52, B, tlm.OUT_BEATS_OF[B])


@pyuvm.test()
class CodeBRecover(CodeTest):
    """Use case 5 with a code-B sector: held, recovered with an erasure window, code B kept throughout."""

    asperity = 20000

    def normal(self):
        return self.stim.capped_params(2, 8, 4)

    async def body(self):
        first, last = self.asperity, self.asperity + 1999
        sector = self.stim.asperity_sector(60, first, code=B)
        plain = self.model_result(sector, self.normal(), code=B)
        windowed = self.model_result(sector, self.stim.params, [(first, last)], code=B)
        self.require(plain.status == FAILED and windowed.status == GOOD,
                     f"code-B asperity sector {plain.status_name} without a window and {windowed.status_name} "
                     f"with one, expected FAILED and GOOD")

        await self.set_params(self.normal())
        for index, value in enumerate(self.stim.params.to_regs()):
            await self.write(tlm.STAGING_RECOVERY + 4 * index, value)
        await self.write(tlm.APPLY, 2)
        await self.run_coded([(60, False, True, B), (61, False, False, A)], FULL)
        await self.send([sector, self.stim.sector(61)])
        await self.quiesce()
        self.expect_packet(60, B, tlm.OUT_BEATS_OF[B])

        await self.write(tlm.EW0, first | last << 16)
        await self.write(tlm.EW_CTRL, 1)
        await self.write(tlm.RECOVER, 60 | 62 << 8)
        await self.quiesce()
        self.expect_packet(62, B, tlm.OUT_BEATS_OF[B])
        packets = self.packets_of(62)
        if packets:
            self.expect(packets[-1][2] >> 8 & 7 == GOOD, f"recovery of the code-B sector has status "
                                                         f"{packets[-1][2] >> 8 & 7}, the model has GOOD")
        await self.write(tlm.EW_CTRL, 0)


@pyuvm.test()
class CodeBOffsetApply(CodeTest):
    """OFFSET_B applied mid-sector takes effect at the next sector, and OFFSET is never used for code B."""

    snr_db = 9.0

    def offsets(self, offset, offset_b):
        params = self.stim.capped_params(self.stim.params.pass_cap, self.stim.params.iter_cap, self.stim.params.budget)
        params.offset = offset
        params.offset_b = offset_b
        return params

    def differs(self, first, second):
        return (first.status, first.passes, first.iterations, first.dataword) \
            != (second.status, second.passes, second.iterations, second.dataword)

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        old = self.offsets(OFFSET_A_TEST, OFFSET_B_TEST)
        new = self.offsets(OFFSET_B_TEST, OFFSET_A_TEST)

        # sectors that decode differently with the two code-B offsets
        sectors = []
        for _ in range(12):
            sector = self.stim.sector(70 + len(sectors), code=B)
            if self.differs(self.model_result(sector, old, code=B), self.model_result(sector, new, code=B)):
                sectors.append(sector)
            if len(sectors) == 3:
                break
        self.require(len(sectors) == 3, f"{len(sectors)} of 12 code-B sectors decode differently with OFFSET_B "
                                        f"{OFFSET_A_TEST} and {OFFSET_B_TEST}")
        if len(sectors) < 3:
            return
        tags = [sector.tag for sector in sectors]

        await self.set_params(old)
        await self.run_coded([(tag, False, False, B) for tag in tags], LINE)
        base = self.env.samples.monitor.beats
        sender = self.start_send(sectors[:2])
        await self.wait_for(lambda: self.env.samples.monitor.beats >= base + 2000, step=8)
        await self.write(tlm.STAGING_NORMAL + 4 * tlm.DEC_CTRL, new.to_regs()[tlm.DEC_CTRL])
        item = await self.write(tlm.APPLY, 1)
        self.expect(sectors[0].last_cycle is None, f"APPLY at cycle {item.cycle} came after the sector ended")
        await sender
        await self.write(tlm.STAGING_NORMAL + 4 * tlm.DEC_CTRL, old.to_regs()[tlm.DEC_CTRL])
        await self.write(tlm.APPLY, 1)
        await self.send(sectors[2:])
        await self.quiesce()
        bound = [sector for sector in self.model.sectors if sector.tag in tags]
        self.require([sector.offset_b for sector in bound] == [OFFSET_B_TEST, OFFSET_A_TEST, OFFSET_B_TEST],
                     f"code-B offsets {[sector.offset_b for sector in bound]} at the start beats")


@pyuvm.test()
class CodeBOuterGroup(OuterTest, CodeTest):
    """A code-B group written through the encoder, read back with a failed member rebuilt, and a code-A member
    of it not collected."""

    async def write_group(self, payloads, parity):
        size = len(payloads)
        await self.write(tlm.ENC_GROUP, tlm.enc_group_word(size, parity, code=B))
        before = len(self.codeword_log.codewords)
        await self.encoder.send([PayloadItem("payload", payload_beats(payload, rng=random), "good")
                                 for payload in payloads])
        await self.wait_for(lambda: len(self.codeword_log.codewords) >= before + size + parity, 100_000, 16)
        await self.write(tlm.ENC_GROUP, 0)
        codewords = [codeword_bytes(codeword) for codeword in self.codeword_log.codewords[before:]]
        written = [codeword[:tlm.PAYLOAD_OF[B]] for codeword in codewords]
        self.expect(len(codewords) == size + parity and written[:size] == payloads,
                    f"{len(codewords)} codewords, data payloads {'equal' if written[:size] == payloads else 'differ'}")
        self.expect(group_check(written, size, parity), "written code-B group fails the outer code check")
        return codewords, written

    async def rebuild_b(self, context, a, b, payload):
        tag = self.rebuild_tag()
        item = await self.rebuild(context, tag, a, b, expect=True)
        if item.slverr:
            return
        packet = await self.wait_packet(tag, item.cycle - 1)
        if packet is None:
            return
        expected_user = tlm.make_tuser(tag, RECOVERED, 0, 0, 0, 0, B)
        expected = beats_of(dataword_of(payload))
        self.expect(len(packet.data) == tlm.OUT_BEATS_OF[B] and packet.data == expected
                    and all(user == expected_user for user in packet.user),
                    f"rebuilt tag {tag}: {len(packet.data)} beats, TUSER 0x{packet.user[0]:09X}, payload "
                    f"{'equal' if packet.data == expected else 'differs'}")
        await self.cycles(tlm.TAG_FREE_DELAY + 4)

    async def body(self):
        size, parity, failing = (self.group_size, 2, self.failing)
        group, context = 0x1B5, 2
        await self.setup_outer()
        self.encoder.sink.ready_probability = 1.0
        payloads = [self.members.payload(B) for _ in range(size)]
        codewords, written = await self.write_group(payloads, parity)
        if len(codewords) != size + parity:
            return

        item = await self.write(tlm.OEC_OPEN, tlm.open_word(context, group, size, parity, code=B))
        self.expect(not item.slverr, "OEC_OPEN of a code-B context rejected")
        status = (await self.read(tlm.ctx_status(context))).rdata
        self.expect(status >> tlm.CTX_CODE_BIT & 1, f"CTX_STATUS 0x{status:08X} of a code-B context")

        members = []
        for index, codeword in enumerate(codewords):
            hard = index in failing
            item = self.members.sector(10 + index, codeword=codeword, snr_db=HARD_SNR_DB if hard else None,
                                       label=f"member {index}")
            members.append(Member(10 + index, group, index, item, good=not hard))
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL
        for member in members[:tlm.QUEUE_DEPTH]:
            await self.write(tlm.JOB_PUSH_B, tlm.push_word(member.tag, group=group, index=member.index))
        await self.cycles(PUSH_LEAD)
        sender = self.start_send([member.item for member in members])
        for member in members[tlm.QUEUE_DEPTH:]:
            await self.wait_for(lambda: len(self.model.queue) < tlm.QUEUE_DEPTH - 2, step=16)
            await self.write(tlm.JOB_PUSH_B, tlm.push_word(member.tag, group=group, index=member.index))
        await sender
        await self.quiesce()
        for member in members:
            sector = [s for s in self.model.sectors if s.tag == member.tag][-1]
            status = self.model.result(sector).status
            self.require((status == GOOD) == member.good, f"member {member.index} is {status}")
        collected = [member.index for member in members if member.good]
        view = await self.context(context)
        self.expect(view.bitmap == sum(1 << index for index in collected) and not view.flags,
                    f"context {context}: {view}")

        pairs = [(failing[0], failing[1]), (failing[1], failing[0])] if len(failing) == 2 else [(failing[0], None)]
        for a, b in pairs:
            await self.rebuild_b(context, a, b, payloads[a])

        # a GOOD code-A packet pushed as a member of the code-B group is not collected
        await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
        wrong = self.members.sector(90, payload=self.members.payload(A), label="code-A member")
        await self.write(tlm.JOB_PUSH, tlm.push_word(90, group=group, index=failing[0]))
        await self.cycles(PUSH_LEAD)
        await self.send([wrong])
        await self.quiesce()
        view = await self.context(context)
        self.expect(view.flags & tlm.CTX_NOT_COLLECTED and view.bitmap == sum(1 << index for index in collected),
                    f"context {context} after a code-A member: {view}")
        await self.expect_irq_bits(tlm.IRQ_MEMBER_DROP, when="after a code-A member of a code-B group")
        self.expect(self.model.member_outcome(90) == {WRONG_CODE},
                    f"the model's outcome of the code-A member is {self.model.member_outcome(90)}")

    group_size = 3
    failing = (1,)


@pyuvm.test()
class CodeBLms(LmsTest, CodeTest):
    """Reader-0 adaptation over code-B and code-A sectors from zero predictors, checked bit for bit."""

    async def body(self):
        codes = (B, B, A, B, A, B)
        self.env.output.sink.ready_probability = 0.8
        start = zeroed(self.stim.params)
        sectors = [self.stim.sector(tag, code=code) for tag, code in zip(range(1, 7), codes)]
        for sector, code in zip(sectors, codes):
            result = self.model_result(sector, start, code=code)
            self.require(result.status == GOOD, f"tag {sector.tag} {result.status_name} with zero predictors")
        await self.set_params(start)
        self.start_popping()
        self.start_polling(gap=32)
        await self.lms_ctrl(EN0)
        self.source.pacing = LINE
        for sector, code in zip(sectors, codes):
            await self.push(sector.tag, expect=True, code=code)
        await self.cycles(PUSH_LEAD)
        await self.send(sectors)
        sets = await self.settle()
        self.polling = False
        self.expect(self.model.lms_version == len(sectors), f"the model landed {self.model.lms_version} updates, "
                                                            f"expected {len(sectors)}")
        self.expect(not self.untrained_good(), f"GOOD sectors {self.untrained_good()} did not train")
        self.require(sets[0] != [tuple(pair) for pair in start.np], "reader 0's predictors never left zero")
        save_metrics(type(self).__name__, {"updates": self.model.lms_version, "reader0": sets[0]})


@pyuvm.test()
class CodeBReset(CodeTest, EncoderTest):
    """Reset with six sectors of both codes in the slots and a code-B codeword leaving, then both codes again."""

    async def body(self):
        await self.set_params(self.stim.params)
        tags = list(range(100, 106))
        codes = [B, A, B, B, A, B]
        self.env.output.sink.ready_probability = 0.0
        await self.run_coded([(tag, tag % 2 == 0, False, code) for tag, code in zip(tags, codes)], FULL)
        sender = self.start_send([self.stim.sector(tag, code=code) for tag, code in zip(tags, codes)])
        await self.wait_for(lambda: len(self.model.expected) == len(tags)
                            and all(sector.state == "filled" for sector in self.model.expected.values()), step=16)
        await self.write(tlm.ENC_GROUP, tlm.enc_group_word(0, 0, enable=False, code=B))
        self.encoder.sink.ready_probability = 0.3
        writer = cocotb.start_soon(self.encode([PayloadItem("payload", payload_beats(random_payload(random, B),
                                                                                     rng=random), "good")]))
        base = self.encoder.output_monitor.beats
        await self.wait_for(lambda: self.encoder.output_monitor.beats >= base + 10, step=4)
        cover("reset", "slots_full")
        await self.reset()
        await sender
        await writer

        # ENC_GROUP is back at code A, and both codes run again
        item = await self.read(tlm.ENC_GROUP)
        self.expect(item.rdata == 0, f"ENC_GROUP 0x{item.rdata:08X} after reset")
        self.env.output.sink.ready_probability = 0.8
        self.encoder.sink.ready_probability = 0.8
        await self.set_params(self.stim.params)
        await self.run_coded([(100, True, False, B), (101, True, False, A)], FULL)
        writer = cocotb.start_soon(self.encode([PayloadItem("payload", payload_beats(random_payload(random), rng=random),
                                                            "good")]))
        await self.send([self.stim.sector(100, code=B), self.stim.sector(101, code=A)])
        await writer
        await self.quiesce()
        self.expect_packet(100, B, tlm.OUT_BEATS_OF[B])
        self.expect_packet(101, A, tlm.OUT_BEATS_OF[A])


@pyuvm.test()
class CodeBRegisters(CodeTest):
    """The new map: JOB_PUSH_B, CAPS bit 4, DEC_CTRL 6:4 of every set, REC0 bit 25, ENC_GROUP bit 24,
    OEC_OPEN and CTX_STATUS bit 31, TUSER bit 15."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        item = await self.read(tlm.CAPS)
        self.expect(item.rdata == tlm.CAPS_VALUE and item.rdata >> 4 & 1, f"CAPS 0x{item.rdata:08X}")
        item = await self.read(tlm.JOB_PUSH_B)
        self.expect(item.slverr and item.rdata == 0, f"read of JOB_PUSH_B: PSLVERR {item.slverr}, 0x{item.rdata:08X}")
        for addr in (0x134, 0x131, 0x132):
            await self.read(addr)
            await self.write(addr, 0xFFFFFFFF)

        # DEC_CTRL of the four sets: reset value, OFFSET_B writable, copied by APPLY
        sets = (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY, tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY)
        for base in sets:
            item = await self.read(base + 0x1C)
            self.expect(item.rdata >> tlm.OFFSET_B_LSB & 7 == tlm.OFFSET_B_RESET,
                        f"DEC_CTRL 0x{item.rdata:08X} at 0x{base + 0x1C:03X} after reset")
        for value in (0x70, 0x50, 0x3F3F0777, tlm.TOP_RESET_REGS[tlm.DEC_CTRL] | 0x70):
            for base in sets[:2]:
                await self.write(base + 0x1C, value)
                await self.read(base + 0x1C)
            await self.write(tlm.APPLY, 3)
            for base in sets[2:]:
                await self.read(base + 0x1C)
        await self.set_params(self.stim.params, offset_b=2)
        await self.write(tlm.STAGING_RECOVERY + 0x1C, self.stim.params.to_regs()[tlm.DEC_CTRL])
        await self.write(tlm.APPLY, 2)

        # ENC_GROUP bit 24 with ENABLE clear and set
        for word in (tlm.enc_group_word(4, 2, False, B), tlm.enc_group_word(4, 2, True, B), 0xFFFEFFFF,
                     tlm.enc_group_word(1, 1, True, A), 0):
            await self.write(tlm.ENC_GROUP, word)
            await self.read(tlm.ENC_GROUP)

        # OEC_OPEN bit 31 shows in CTX_STATUS bit 31, and reopening with code A clears it
        for code in (B, A, B):
            await self.write(tlm.OEC_OPEN, tlm.open_word(3, 77, 2, 1, code=code))
            await self.cycles(16)
            item = await self.read(tlm.ctx_status(3))
            self.expect(item.rdata >> tlm.CTX_CODE_BIT == code, f"CTX_STATUS 0x{item.rdata:08X} after an open "
                                                                f"with code {tlm.CODE_NAMES[code]}")

        # REC0 bit 25 and TUSER bit 15 of sectors, a format error and a queued abort
        await self.run_coded([(1, False, False, B), (2, False, False, A), (3, False, False, B),
                              (4, False, False, B)], FULL)
        await self.send([self.stim.sector(1, code=B), self.stim.sector(2), self.stim.sector(3, beats=100, code=B)])
        await self.abort(4)
        await self.quiesce()
        expected = {1: B, 2: A, 3: B, 4: A}
        for _ in range(4):
            rec0 = await self.read(tlm.REC0)
            if not rec0.rdata >> 31:
                break
            tag = rec0.rdata & 0xFF
            self.expect(rec0.rdata >> tlm.REC0_CODE_BIT & 1 == expected.get(tag),
                        f"REC0 0x{rec0.rdata:08X} of tag {tag}, expected code {tlm.CODE_NAMES[expected.get(tag, 0)]}")
            await self.read(tlm.REC1)
            await self.write(tlm.REC_POP, 0)
        for tag, code in expected.items():
            packets = self.packets_of(tag)
            self.expect(packets and packet_code(packets[-1][2]) == code, f"TUSER of tag {tag}")


@pyuvm.test()
class CodeBEncoder(EncoderTest):
    """Random code-B payloads against the model and H c = 0 of code B apart from it, and code-B length errors."""

    async def body(self):
        count = 200 if self.long else 6
        parity = ParityCheck(B)
        self.encoder.sink.ready_probability = 0.7
        await self.write(tlm.ENC_GROUP, tlm.enc_group_word(0, 0, enable=False, code=B))
        await self.cycles(8)
        start = cycle_now()
        payloads = [random_payload(random, B) for _ in range(count)]
        await self.encode([PayloadItem("payload", payload_beats(payload, rng=random), "good") for payload in payloads])
        await self.quiesce()
        items = self.env.scoreboard.codeword_items[-count:]
        self.expect(self.model.enc_checked == count and len(items) == count,
                    f"{self.model.enc_checked} codewords checked, expected {count}")
        unsatisfied = [parity.unsatisfied(data) for data, _ in items]
        payload_ok = [data[:tlm.PAYLOAD_OF[B]] == payload for (data, _), payload in zip(items, payloads)]
        self.expect(all(value == 0 for value in unsatisfied) and all(payload_ok),
                    f"{sum(1 for value in unsatisfied if value)} codewords with unsatisfied checks of code B, "
                    f"{payload_ok.count(False)} with another payload")
        save_metrics(type(self).__name__, {"codewords": self.model.enc_checked,
                                           "cycles_per_codeword": (cycle_now() - start) / count})

        # code A's length, and code-B framing faults, are length errors under code B
        faults = [("code A", payload_beats(random_payload(random), rng=random))]
        faults += [(fault, payload_beats(random_payload(random, B), fault, random)) for fault in (SHORT, LONG, FULL_LAST)]
        for name, beats in faults:
            checked = self.model.enc_checked
            good = random_payload(random, B)
            await self.encode([PayloadItem("payload", beats, name), PayloadItem("payload", payload_beats(good, rng=random))])
            await self.quiesce()
            self.expect(self.model.enc_checked == checked + 1, f"{self.model.enc_checked - checked} codewords after "
                                                               f"a {name} payload and a good one")
            item = await self.read(tlm.IRQ_STATUS)
            self.expect(item.rdata & tlm.IRQ_ENC_ERROR, f"ENC_ERROR clear after a {name} payload under code B")
            await self.write(tlm.IRQ_STATUS, tlm.IRQ_ENC_ERROR)


class StreamTest(CodeTest):
    """A stream at line rate: no input stall after the first sector, at most 7,373 cycles a sector at both ends,
    each code's iteration at most 480 cycles."""

    jitter = STREAM_JITTER

    async def coded_stream(self, codes, offset_b=None):
        count = len(codes)
        self.env.output.sink.ready_probability = 1.0
        if offset_b is None:
            await self.set_params(self.stim.params)
        else:
            await self.set_params(self.stim.params, offset_b=offset_b)
        sectors = [self.stim.sector(tag, code=code) for tag, code in enumerate(codes)]
        planned = [self.model_result(sector, code=code) for sector, code in zip(sectors, codes)]
        passes = sum(result.passes for result in planned) / count
        iterations = sum(result.iterations for result in planned) / count
        self.logger.info(f"{count} sectors at {self.snr_db} dB: model averages {passes:.3f} passes and "
                         f"{iterations:.3f} iterations")
        self.require(passes <= MAX_AVERAGE_PASSES and iterations <= MAX_AVERAGE_ITERATIONS,
                     f"model averages {passes:.3f} passes and {iterations:.3f} iterations over the stimulus")

        before = {code: self.code_figures(code) for code in (A, B)}
        gates = GateMonitor(self)
        cocotb.start_soon(gates.run())
        self.source.pacing = LINE
        for tag, code in list(enumerate(codes))[:tlm.QUEUE_DEPTH]:
            await self.push(tag, expect=True, code=code)
        await self.cycles(PUSH_LEAD)
        sender = self.start_send(sectors)
        for tag, code in list(enumerate(codes))[tlm.QUEUE_DEPTH:]:
            await self.wait_for(lambda: len(self.model.queue) < tlm.QUEUE_DEPTH - 2, step=16)
            await self.push(tag, expect=True, code=code)
        await sender
        await self.quiesce()

        stalls = [cycle for cycle in self.source.stalls if cycle > sectors[0].last_cycle]
        input_rate = (sectors[-1].first_cycle - sectors[0].first_cycle) / (count - 1)
        done = sorted(cycle for _, cycle, _, _ in self.env.scoreboard.packets)
        output_rate = (done[-1] - done[0]) / (count - 1) if len(done) > 1 else None
        figures = {"sectors": count, "snr_db": self.snr_db, "stalls_after_first": len(stalls),
                   "input_cycles_per_sector": input_rate, "output_cycles_per_sector": output_rate,
                   "model_passes": passes, "model_iterations": iterations}
        for code in sorted(set(codes)):
            per_iteration = self.code_iteration(code, before[code])
            figures[f"cycles_per_iteration_{tlm.CODE_NAMES[code]}"] = per_iteration
            self.expect(per_iteration is not None and per_iteration <= MAX_CYCLES_PER_ITERATION,
                        f"code {tlm.CODE_NAMES[code]} averages {per_iteration} cycles per iteration, the target "
                        f"is 480")
        self.logger.info(f"stream figures: {figures}")
        save_metrics(type(self).__name__, figures)
        self.expect(not stalls, f"input stalled on {len(stalls)} cycles after the first sector, first at cycle "
                                f"{stalls[0] if stalls else None}")
        self.expect(input_rate <= LINE_CYCLES_PER_SECTOR, f"{input_rate:.1f} cycles per sector at the input")
        self.expect(output_rate is not None and output_rate <= LINE_CYCLES_PER_SECTOR,
                    f"{output_rate} cycles per sector at the output")

    def code_figures(self, code):
        try:
            return self.decoder_counters(code)
        except (AttributeError, ValueError) as error:
            self.expect(False, f"decoder counters of code {tlm.CODE_NAMES[code]} cannot be read: {error}")
            return None

    def code_iteration(self, code, before):
        now = self.code_figures(code)
        if now is None or before is None:
            return None
        cycles, layers = now[0] - before[0], now[1] - before[1]
        return CODE_LAYERS[code] * cycles / layers if layers else None


@pyuvm.test()
class CodeBStream(StreamTest):
    """The use-case-1 stream with every sector in code B, at code B's lowest SNR within the load."""

    snr_db = CODE_B_STREAM_SNR_DB

    async def body(self):
        await self.coded_stream([B] * MIXED_SECTORS, offset_b=tlm.OFFSET_B_RESET)


@pyuvm.test()
class MixedStream(StreamTest):
    """24 sectors alternating between the codes at the use-case-1 SNR, reader-0 mode."""

    snr_db = STREAM_SNR_DB

    async def body(self):
        await self.coded_stream([B if tag % 2 else A for tag in range(MIXED_SECTORS)], offset_b=tlm.OFFSET_B_RESET)


@pyuvm.test()
class MixedJointStream(ReaderTest, StreamTest):
    """24 joint-mode sectors alternating between the codes at the joint stream's SNR."""

    snr_db = JOINT_STREAM_SNR_DB
    jitter = JOINT_STREAM_JITTER

    def model_result(self, item, params=None, windows=(), code=A):
        return self.stim.result(item, params or self.stim.params, windows, code)

    async def body(self):
        self.require(self.stim.params.mode == MODE_JOINT, "the stimulus' set is not in joint mode")
        await self.coded_stream([B if tag % 2 else A for tag in range(MIXED_SECTORS)])


@pyuvm.test()
class CodeBHardSector(CodeTest):
    """Use case 2 with a hard code-B sector among sectors of both codes, in order and by completion."""

    snr_db = 9.0

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        await self.set_params(self.stim.params)
        codes = [A, B, B, A, B, A, A, B, B]
        for in_order in (True, False):
            base = 110 if in_order else 120
            tags = [base + index for index in range(len(codes))]
            hard = base + 1
            sectors = [self.stim.sector(tag, code=code, snr_db=HARD_SNR_DB if tag == hard else None,
                                        label="hard" if tag == hard else "good") for tag, code in zip(tags, codes)]
            result = self.model_result(sectors[1], code=B)
            self.require(result.status == FAILED, f"hard code-B sector {result.status_name}")
            await self.run_coded([(tag, in_order, False, code) for tag, code in zip(tags, codes)], LINE)
            await self.send(sectors)
            await self.quiesce()
            hard_left = self.left_cycle(hard)
            passed = sum(1 for tag in tags if tag > hard and hard_left is not None
                         and (self.left_cycle(tag) or hard_left) < hard_left)
            if in_order:
                self.expect(passed == 0, f"{passed} in-order sectors left before the hard code-B sector")
            else:
                self.expect(passed > 0, "no later sector completed around the hard code-B sector")
            save_metrics(type(self).__name__, {f"{'in_order' if in_order else 'completion'}_passed_hard": passed})


@pyuvm.test()
class CodeBOuterLarge(CodeBOuterGroup):
    """A code-B group with G = 16 and E = 2 written through the encoder, two data sectors failed and rebuilt."""

    group_size = 16
    failing = (3, 11)


@pyuvm.test()
class CodeBNetlist(LmsTest, CodeTest):
    """A short run for the netlist: a code-B sector, then a GOOD code-A sector trained with adaptation on."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        start = self.stim.params
        sectors = [self.stim.sector(1, code=B), self.stim.sector(2, code=A)]
        for sector, code in zip(sectors, (B, A)):
            result = self.model_result(sector, start, code=code)
            self.require(result.status == GOOD, f"tag {sector.tag} {result.status_name}")
        await self.set_params(start)
        self.start_popping()
        await self.lms_ctrl(EN0)
        self.source.pacing = FULL
        await self.push(1, expect=True, code=B)
        await self.push(2, expect=True, code=A)
        await self.cycles(PUSH_LEAD)
        await self.send(sectors)
        await self.settle()
        self.expect(self.model.lms_version == 2, f"the model landed {self.model.lms_version} updates, expected 2")
