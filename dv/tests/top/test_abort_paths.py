import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from mtmodel import tlm
from mtmodel.sector import ABORTED, FORMAT_ERROR
from stream import FULL
from test_abort import CutChecks
from test_top import PUSH_LEAD, SectorTest
from timing import cycle_now

# an ABORT meets an event within this many cycles of its access edge
ABORT_WINDOW = 4

# queued jobs shown in STATUS
STATUS_QUEUED_MASK = 0x1F

# every take of the output has had its time once this many cycles have passed since the aborts
SETTLE = tlm.ABORT_STORE * tlm.TAKE_DELAY + 2

# a sector that ends with FORMAT_ERROR at this many beats
SHORT_BEATS = 40

# falling edges between the TLAST and the start of the ABORT, whose access edge is two cycles later
FORMAT_DELAYS = range(0, 9)


@pyuvm.test()
class AbortQueuedStalled(SectorTest):
    """Half a full queue aborted with m_axis stalled, seven places free for pushes, the eighth once a packet leaves."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.cycles(32)
        self.dut.m_axis_tready.value = 0

        # a full queue, then half of it aborted
        first = list(range(100, 100 + tlm.QUEUE_DEPTH))
        for tag in first:
            await self.push(tag, expect=True)
        aborted = first[:tlm.QUEUE_DEPTH // 2]
        for tag in aborted:
            await self.abort(tag)
        last_abort = cycle_now()
        await self.cycles(ABORT_WINDOW + SETTLE)

        item = await self.read(tlm.STATUS)
        queued = item.rdata & STATUS_QUEUED_MASK
        kept = max(0, len(aborted) - tlm.ABORT_STORE)
        expected = tlm.QUEUE_DEPTH - len(aborted) + kept
        self.expect(queued == expected, f"STATUS 0x{item.rdata:08X} shows {queued} queued jobs after "
                                        f"{len(aborted)} queued aborts, expected {expected} with {kept} kept")

        # every place that the output's takes freed takes a push, and the kept place does not
        later = list(range(200, 200 + len(aborted)))
        accepted = []
        for tag in later:
            item = await self.push(tag)
            room = len(accepted) < tlm.QUEUE_DEPTH - expected
            self.expect(bool(item.slverr) != room,
                        f"push of tag {tag} at cycle {item.cycle} ended with PSLVERR {item.slverr} with "
                        f"{len(accepted)} of {len(later)} pushes accepted after the last queued abort at cycle "
                        f"{last_abort}, m_axis_tready low, expected {'accepted' if room else 'rejected'}")
            if not item.slverr:
                accepted.append(tag)

        # the ABORTED packets leave, the kept place is free, then the rest of the queue is aborted
        self.dut.m_axis_tready.value = 1
        await self.wait_packets(len(aborted), limit=20_000)
        await self.cycles(tlm.TAKE_DELAY + 1)
        for tag in later[len(accepted):]:
            item = await self.push(tag, expect=True)
            if not item.slverr:
                accepted.append(tag)
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata & STATUS_QUEUED_MASK == tlm.QUEUE_DEPTH,
                    f"STATUS 0x{item.rdata:08X} with every place taken again, expected {tlm.QUEUE_DEPTH} queued")
        await self.abort_queued(first[len(aborted):] + accepted)


@pyuvm.test()
class QueuedAbortFlush(SectorTest):
    """A full queue aborted in back-to-back accesses, last pushed first, with m_axis ready on every cycle."""

    async def body(self):
        # at probability one the sink only ever drives m_axis_tready high
        self.env.output.sink.ready_probability = 1.0
        self.dut.m_axis_tready.value = 1
        self.stalls = []
        cocotb.start_soon(self.watch_ready())
        tags = list(range(0x20, 0x20 + tlm.QUEUE_DEPTH))
        for tag in tags:
            await self.push(tag, expect=True)

        mark = len(self.env.scoreboard.packets)
        accesses = [await self.abort(tag, gap=0) for tag in reversed(tags)]
        spacing = {later.cycle - earlier.cycle for earlier, later in zip(accesses, accesses[1:])}
        self.require(spacing == {2}, f"ABORT accesses {sorted(spacing)} cycles apart, expected 2")
        await self.wait_for(lambda: len(self.env.scoreboard.packets) >= mark + len(tags), 20_000, 4)
        self.require(not self.stalls, f"m_axis_tready low in {len(self.stalls)} cycles from cycle "
                                      f"{self.stalls[0] if self.stalls else None}")

        # every tag once, as one status-only ABORTED beat
        packets = self.env.scoreboard.packets[mark:]
        for tag in tags:
            mine = [entry for entry in packets if entry[2] & 0xFF == tag]
            fields = tlm.tuser_fields(mine[-1][2]) if mine else None
            self.expect(len(mine) == 1 and mine[0][3] == 1 and fields["status"] == ABORTED
                        and fields["status_only"],
                        f"tag {tag} left as {len(mine)} packets, last {fields}, expected one status-only "
                        f"ABORTED beat")
        self.expect(len(packets) == len(tags), f"{len(packets)} packets after {len(tags)} queued aborts")

        # the places are free again
        await self.cycles(tlm.TAKE_DELAY + 1)
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata & STATUS_QUEUED_MASK == 0, f"STATUS 0x{item.rdata:08X} after the flush, expected "
                                                         f"no queued job")
        fresh = list(range(0x30, 0x30 + tlm.QUEUE_DEPTH))
        for tag in fresh:
            await self.push(tag, expect=True)
        await self.abort_queued(fresh)

    async def watch_ready(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.dut.m_axis_tready.value != 1:
                self.stalls.append(cycle_now())


@pyuvm.test()
class AbortFormatCompleted(CutChecks, SectorTest):
    """ABORTs of a sector completed with FORMAT_ERROR, from its TLAST to after its packet is offered."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_channel()
        self.source.pacing = FULL
        tag = 60
        for delay in FORMAT_DELAYS:
            tag += 1
            await self.push(tag, expect=True)
            await self.cycles(PUSH_LEAD)
            mark = cycle_now()
            item = self.stim.sector(tag, beats=SHORT_BEATS, last_at=SHORT_BEATS - 1, label="short")
            self.start_send([item])
            while item.last_cycle is None:
                await FallingEdge(self.dut.clk)
            for _ in range(delay):
                await FallingEdge(self.dut.clk)
            access = await self.abort(tag, gap=0)
            beats = await self.wait_logged(tag, mark)
            if beats is None:
                return
            self.check_format(tag, mark, item.last_cycle, access, beats)
            await self.cycles(64)

    def check_format(self, tag, mark, tlast, access, beats):
        """The packet of tag is one status-only beat, FORMAT_ERROR only where the ABORT met the TLAST or the offer."""
        offered = self.first_offer(tag, mark)
        fields = tlm.tuser_fields(beats[-1].user)
        met = abs(access.cycle - tlast) <= ABORT_WINDOW or offered <= access.cycle + ABORT_WINDOW
        allowed = (ABORTED, FORMAT_ERROR) if met else (ABORTED,)
        names = " or ".join("ABORTED" if status == ABORTED else "FORMAT_ERROR" for status in allowed)
        self.logger.info(f"tag {tag}: TLAST at cycle {tlast}, ABORT access edge at cycle {access.cycle}, packet "
                         f"offered at cycle {offered} with status {fields['status']}")
        self.expect(len(beats) == 1 and fields["status_only"] and beats[0].data == 0
                    and fields["status"] in allowed,
                    f"tag {tag} left {len(beats)} beats ending with TUSER 0x{beats[-1].user:09X}, first offered at "
                    f"cycle {offered}, with its TLAST at cycle {tlast} and the ABORT access edge at cycle "
                    f"{access.cycle}, expected one status-only beat with TDATA zero and status {names}")
        self.expect(self.packets_of(tag, mark) == 1, f"{self.packets_of(tag, mark)} packets of tag {tag}")
