import random

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from env import save_metrics
from grant import BUFFER_BEATS, FREED
from mtmodel import tlm
from mtmodel.sector import FAILED
from stream import FULL
from test_codeb import CodeTest
from test_readers import ReaderTest
from test_top import ALL_SLOTS
from timing import cycle_now

A, B = tlm.CODE_A, tlm.CODE_B

# six sectors that fill the slots, then sectors whose start beats each wait for a freed slot
FILL_TAGS = list(range(0xC0, 0xC6))
WAITING_TAGS = [0xC8, 0xC9, 0xCA]

# cycles after the last beat of a sector before the input is looked at
SETTLE = 64

# the output sink takes up to 16 cycles to drop m_axis_tready
SINK_SETTLE = 32

# cycles that a packet may take to be decoded and leave
PACKET_LIMIT = 200_000

# cycles for which the input must keep waiting after a held slot's packet has left
HELD_WAIT = 400

# a RELEASE has no bound on the rise, so it is only measured this far
RELEASE_LIMIT = 20_000

ASPERITY = 20000

# beats of a sector that ends early with FORMAT_ERROR
SHORT_BEATS = 1000


class GrantTest(CodeTest):
    """Slots filled with the output closed, then one packet let out at a time while a start beat waits."""

    codes = [A] * 9
    in_order = False
    ready_probability = 1.0

    def make_sector(self, tag, code):
        return self.stim.sector(tag, code=code)

    def normal(self):
        return self.stim.params

    def packet_beats(self, tag, code):
        return tlm.OUT_BEATS_OF[code]

    def check_first(self, packet):
        pass

    def jobs(self, tags, codes):
        return [(tag, self.in_order, False, code) for tag, code in zip(tags, codes)]

    async def close_output(self):
        self.env.output.sink.ready_probability = 0.0
        await self.cycles(SINK_SETTLE)

    async def open_output(self):
        self.env.output.sink.ready_probability = 1.0

    async def pass_packet(self):
        """Drives m_axis_tready until one more packet has left, then holds it low; returns that packet."""
        dut = self.dut
        packets = self.env.scoreboard.packets
        count = len(packets)
        for _ in range(PACKET_LIMIT):
            await FallingEdge(dut.clk)
            if len(packets) > count:
                dut.m_axis_tready.value = 0
                return packets[count]
            dut.m_axis_tready.value = int(random.random() < self.ready_probability)
        dut.m_axis_tready.value = 0
        self.expect(False, f"no packet left within {PACKET_LIMIT} cycles of opening the output")
        return None

    async def wait_at_input(self, before, waiting):
        """Returns once every beat of the sector before has gone in and the next start beat waits."""
        await self.wait_for(lambda: before.last_cycle is not None, step=16)
        await self.cycles(SETTLE)
        status = await self.read(tlm.STATUS)
        busy = status.rdata >> 8 & ALL_SLOTS
        dut = self.dut
        stalled = dut.s_axis_tvalid.value == 1 and dut.s_axis_tready.value == 0
        self.require(busy == ALL_SLOTS and stalled and waiting.accepted <= BUFFER_BEATS,
                     f"STATUS 0x{status.rdata:08X}, s_axis_tvalid {dut.s_axis_tvalid.value} and s_axis_tready "
                     f"{dut.s_axis_tready.value} with {waiting.accepted} beats of tag {waiting.tag} taken, expected "
                     f"every slot busy and its start beat waiting")

    def freed_case(self, packet):
        """The rise that the passive check measured for a packet that left while a start beat waited."""
        _, last, user, _ = packet
        case = self.env.grant.case_at(last)
        self.require(case is not None and case.outcome == FREED and case.figure is not None,
                     f"tag {user & 0xFF} left at cycle {last} with a start beat waiting, but no rise was checked "
                     f"({case})")
        return case

    async def fill(self, tags, codes, items):
        """Pushes the jobs and starts the sectors with the output closed; returns the sending task."""
        await self.close_output()
        await self.set_params(self.normal())
        await self.run_coded(self.jobs(tags, codes), FULL)
        return self.start_send(items)

    def log_figures(self, figures):
        worst = max(figures, default=None)
        self.logger.info(f"s_axis_tready rose {figures} cycles after the last beats, worst {worst}")
        save_metrics(type(self).__name__, {"rise_figures": figures, "worst_rise": worst})

    async def body(self):
        tags = FILL_TAGS + WAITING_TAGS
        items = [self.make_sector(tag, code) for tag, code in zip(tags, self.codes)]
        sender = await self.fill(tags, self.codes, items)

        figures = []
        for index in range(len(WAITING_TAGS)):
            waiting = len(FILL_TAGS) + index
            await self.wait_at_input(items[waiting - 1], items[waiting])
            packet = await self.pass_packet()
            if packet is None:
                break
            if not index:
                self.check_first(packet)
            await self.cycles(SETTLE)
            case = self.freed_case(packet)
            if case is not None and case.figure is not None:
                figures.append(case.figure)
        self.log_figures(figures)

        await self.open_output()
        await sender
        await self.quiesce()
        for tag, code in zip(tags, self.codes):
            self.expect_packet(tag, code, self.packet_beats(tag, code))


@pyuvm.test()
class GrantAfterFreedSlot(GrantTest):
    """Code A sectors in completion mode, the output ready for each packet let out."""


@pyuvm.test()
class GrantAfterFreedSlotCodeB(GrantTest):
    """As GrantAfterFreedSlot with JOB_PUSH_B sectors."""

    codes = [B] * 9


@pyuvm.test()
class GrantAfterFreedSlotInOrder(GrantTest):
    """In-order jobs of both codes."""

    codes = [A, B] * 4 + [A]
    in_order = True


@pyuvm.test()
class GrantAfterFreedSlotRandomOutput(GrantTest):
    """Both codes, with m_axis_tready random while a packet is let out."""

    codes = [B, A] * 4 + [B]
    ready_probability = 0.5


@pyuvm.test()
class GrantAfterFreedSlotJoint(ReaderTest, GrantTest):
    """Sectors of the two-reader channel decoded in joint mode."""

    def model_result(self, item, params=None, windows=(), code=A):
        return self.stim.result(item, params or self.stim.params, windows, code)


@pyuvm.test()
class GrantAfterStatusOnlyPacket(GrantTest):
    """A short first sector ends with FORMAT_ERROR, and its one-beat packet is the first to free a slot."""

    def make_sector(self, tag, code):
        if tag == FILL_TAGS[0]:
            return self.stim.sector(tag, beats=SHORT_BEATS, code=code)
        return super().make_sector(tag, code)

    def packet_beats(self, tag, code):
        return 1 if tag == FILL_TAGS[0] else super().packet_beats(tag, code)

    def check_first(self, packet):
        _, last, user, beats = packet
        self.require(user & 0xFF == FILL_TAGS[0] and beats == 1,
                     f"first packet out is tag {user & 0xFF} with {beats} beats at cycle {last}, expected the "
                     f"status-only packet of tag {FILL_TAGS[0]}")


@pyuvm.test()
class GrantAfterHeldSlot(GrantTest):
    """The first packet out is a FAILED hold-on-fail sector, so the input keeps waiting until its RELEASE."""

    in_order = True

    def normal(self):
        return self.stim.capped_params(2, 8, 4)

    def jobs(self, tags, codes):
        return [(tag, True, tag == FILL_TAGS[0], code) for tag, code in zip(tags, codes)]

    async def log_ready(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.ready_log[cycle_now()] = (int(self.dut.s_axis_tvalid.value), int(self.dut.s_axis_tready.value))

    async def body(self):
        held_tag = FILL_TAGS[0]
        waiting_tag = WAITING_TAGS[0]
        held = self.stim.asperity_sector(held_tag, ASPERITY)
        result = self.model_result(held, self.normal())
        self.require(result.status == FAILED, f"asperity sector of tag {held_tag} is {result.status_name}, "
                                              f"expected FAILED")
        tags = FILL_TAGS + [waiting_tag]
        codes = [A] * len(tags)
        items = [held] + [self.make_sector(tag, A) for tag in tags[1:]]
        sender = await self.fill(tags, codes, items)
        waiting = items[-1]
        await self.wait_at_input(items[-2], waiting)

        # the held packet leaves first and frees nothing
        packet = await self.pass_packet()
        self.require(packet is not None and packet[2] & 0xFF == held_tag,
                     f"first packet out {packet}, expected the held tag {held_tag}")
        if packet is None:
            return
        await self.cycles(HELD_WAIT)
        case = self.env.grant.case_at(packet[1])
        self.require(case is not None and case.outcome == "held",
                     f"the packet of tag {held_tag} at cycle {packet[1]} was not seen leaving a held slot while a "
                     f"start beat waited ({case})")
        dut = self.dut
        self.expect(waiting.accepted <= BUFFER_BEATS and dut.s_axis_tready.value == 0,
                    f"{waiting.accepted} beats of tag {waiting_tag} taken and s_axis_tready "
                    f"{dut.s_axis_tready.value} {HELD_WAIT} cycles after the held packet left, expected the input "
                    f"to wait for the held slot")

        # RELEASE frees the slot, with no bound on the rise
        self.ready_log = {}
        logger = cocotb.start_soon(self.log_ready())
        release = await self.write(tlm.RELEASE, held_tag, gap=0)
        self.expect(not release.slverr, f"RELEASE of held tag {held_tag} rejected")
        rise = None
        for _ in range(RELEASE_LIMIT):
            rises = [cycle for cycle, (_, ready) in self.ready_log.items() if cycle > release.cycle and ready]
            if rises:
                rise = min(rises) - 1
                break
            await self.cycles(1)
        logger.kill()
        dropped = any(not valid for cycle, (valid, _) in self.ready_log.items()
                      if cycle > release.cycle and (rise is None or cycle <= rise))
        self.expect(rise is not None, f"s_axis_tready did not rise within {RELEASE_LIMIT} cycles of the RELEASE "
                                      f"at cycle {release.cycle}")
        self.require(not dropped, "s_axis_tvalid dropped between the RELEASE and the rise")
        figure = None if rise is None else rise - release.cycle
        self.logger.info(f"RELEASE of tag {held_tag} at cycle {release.cycle}, s_axis_tready rose {figure} cycles "
                         f"later")
        save_metrics(type(self).__name__, {"release_rise": figure})

        await self.open_output()
        await sender
        await self.quiesce()
        for tag in tags:
            self.expect_packet(tag, A, tlm.OUT_BEATS_OF[A])
