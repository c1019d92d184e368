import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from mtmodel import tlm
from mtmodel.sector import ABORTED, GOOD
from stream import FULL
from test_codeb import CodeTest
from test_top import PUSH_LEAD
from timing import cycle_now

A = tlm.CODE_A

# a full queue, three quarters of it then aborted while the output is closed
FIRST_TAGS = list(range(0x40, 0x40 + tlm.QUEUE_DEPTH))
ABORTED_JOBS = 12
REFILL_TAGS = list(range(0x60, 0x60 + ABORTED_JOBS))

# the output holds seven of the ABORTED packets, and the other aborted jobs keep their places
LIVE_JOBS = tlm.QUEUE_DEPTH - ABORTED_JOBS
KEPT_PLACES = ABORTED_JOBS - tlm.ABORT_STORE
ROOM = tlm.QUEUE_DEPTH - LIVE_JOBS - KEPT_PLACES

# every take of the output has had its time once this many cycles have passed since the aborts
SETTLE = tlm.ABORT_STORE * tlm.TAKE_DELAY + 2

QUEUED_MASK = 0x1F


class QueueRoomTest(CodeTest):
    def status_only_once(self, tags):
        for tag in tags:
            packets = self.packets_of(tag)
            fields = tlm.tuser_fields(packets[-1][2]) if packets else None
            self.expect(len(packets) == 1 and fields["status"] == ABORTED and fields["status_only"],
                        f"tag {tag} aborted in the queue left as {len(packets)} packets, last {fields}, expected "
                        f"one status-only ABORTED packet")

    def places(self, item):
        """The model's least and most queue places at the edge that ended the setup phase of an access."""
        return self.model.queue_places(item.cycle - 1 - item.waits)

    def model_places(self, item):
        least, most = self.places(item)
        return least if least == most else None

    async def queued(self):
        item = await self.read(tlm.STATUS)
        return item, item.rdata & QUEUED_MASK


@pyuvm.test()
class QueueRoomAfterAborts(QueueRoomTest):
    """Jobs aborted in a full queue beyond the seven ABORTED packets that a closed output holds keep their places."""

    async def body(self):
        await self.setup_channel()
        self.env.output.sink.ready_probability = 0.0
        for tag in FIRST_TAGS:
            await self.push(tag, expect=True)
        for tag in FIRST_TAGS[:ABORTED_JOBS]:
            await self.abort(tag)
        await self.cycles(SETTLE)

        # refill the queue to one place short, then take the last place after the meeting window
        refill = REFILL_TAGS[:ROOM]
        for tag in refill[:-1]:
            await self.push(tag, expect=True)
        await self.cycles(tlm.MEET_WINDOW + 1)
        status, queued = await self.queued()
        self.expect(queued == self.model_places(status) == tlm.QUEUE_DEPTH - 1,
                    f"STATUS 0x{status.rdata:08X} with {len(self.model.queue)} jobs queued and "
                    f"{self.places(status)} places taken in the model, expected "
                    f"{tlm.QUEUE_DEPTH - 1}")
        last = refill[-1]
        push = await self.push(last, expect=True)
        self.logger.info(f"push of tag {last} ended at cycle {push.cycle} with PSLVERR {push.slverr} and "
                         f"{queued} jobs queued")

        # the queue is full with places kept, so one more push is rejected
        status, queued = await self.queued()
        self.expect(queued == tlm.QUEUE_DEPTH, f"STATUS 0x{status.rdata:08X} after the last refill, expected "
                                               f"{tlm.QUEUE_DEPTH} queued")
        extra = REFILL_TAGS[ROOM]
        await self.push(extra, expect=False)

        # the last job binds its sector, whose start beat comes well after the push
        sector = self.stim.sector(last)
        self.require(self.model_result(sector).status == GOOD, f"the sector of tag {last} does not decode")
        self.source.pacing = FULL
        await self.cycles(PUSH_LEAD)
        await self.send([sector])
        self.env.output.sink.ready_probability = 1.0
        await self.quiesce()

        unknown = await self.read(tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("UNKNOWN"))
        self.expect(unknown.rdata == 0, f"UNKNOWN {unknown.rdata} after the sector of tag {last}, expected its "
                                        f"push {sector.first_cycle - push.cycle} cycles before the start beat "
                                        f"to bind")
        self.expect_packet(last, A, tlm.OUT_BEATS_OF[A])
        self.status_only_once(FIRST_TAGS[:ABORTED_JOBS])
        self.expect(not self.packets_of(extra), f"tag {extra}, whose push was rejected, left m_axis")

        # with the packets out, the rest of the queue is aborted
        await self.abort_queued(FIRST_TAGS[ABORTED_JOBS:] + refill[:-1])
        self.status_only_once(FIRST_TAGS[ABORTED_JOBS:] + refill[:-1])


@pyuvm.test()
class QueueRoomStatus(QueueRoomTest):
    """Twelve of sixteen queued jobs aborted with m_axis stalled from reset, then pushes checked against STATUS."""

    async def body(self):
        # at probability zero the sink only ever drives m_axis_tready low
        self.env.output.sink.ready_probability = 0.0
        self.dut.m_axis_tready.value = 0
        self.ready_seen = []
        watch = cocotb.start_soon(self.watch_ready())

        for tag in FIRST_TAGS:
            await self.push(tag, expect=True)
        status, queued = await self.queued()
        self.expect(queued == tlm.QUEUE_DEPTH, f"STATUS 0x{status.rdata:08X} after {tlm.QUEUE_DEPTH} pushes, "
                                               f"expected {tlm.QUEUE_DEPTH} queued")
        for tag in FIRST_TAGS[:ABORTED_JOBS]:
            await self.abort(tag)
        await self.cycles(4)
        status, queued = await self.queued()
        self.logger.info(f"STATUS 0x{status.rdata:08X} a few cycles after the aborts, "
                         f"model {self.places(status)}")
        await self.cycles(SETTLE)

        # every push is rejected exactly when the STATUS read before it shows a full queue
        accepted, rejected = [], []
        for tag in REFILL_TAGS:
            status, queued = await self.queued()
            expected = min(tlm.QUEUE_DEPTH, LIVE_JOBS + KEPT_PLACES + len(accepted))
            self.expect(queued == expected == self.model_places(status),
                        f"STATUS 0x{status.rdata:08X} before the push of tag {tag}, with {len(accepted)} pushes "
                        f"accepted after the aborts, expected {expected} queued, model "
                        f"{self.places(status)}")
            push = await self.push(tag)
            self.expect(bool(push.slverr) == (queued == tlm.QUEUE_DEPTH),
                        f"push of tag {tag} at cycle {push.cycle} ended with PSLVERR {push.slverr} after STATUS "
                        f"showed {queued} queued")
            (rejected if push.slverr else accepted).append(tag)
        self.expect(accepted == REFILL_TAGS[:ROOM],
                    f"pushes of tags {accepted} accepted after the aborts, expected {REFILL_TAGS[:ROOM]}")

        watch.cancel()
        self.require(not self.ready_seen, f"m_axis_tready high in {len(self.ready_seen)} cycles from cycle "
                                          f"{self.ready_seen[0] if self.ready_seen else None}, expected low")

        # once the ABORTED packets have left, the kept places are free
        self.env.output.sink.ready_probability = 1.0
        self.dut.m_axis_tready.value = 1
        await self.wait_packets(ABORTED_JOBS, limit=20_000)
        await self.cycles(tlm.TAKE_DELAY + 1)
        status, queued = await self.queued()
        expected = LIVE_JOBS + len(accepted)
        self.expect(queued == expected, f"STATUS 0x{status.rdata:08X} after the ABORTED packets left, expected "
                                        f"{expected} queued")

        # every accepted tag leaves once, and no rejected one
        await self.abort_queued(FIRST_TAGS[ABORTED_JOBS:] + accepted)
        self.status_only_once(FIRST_TAGS + accepted)
        for tag in rejected:
            self.expect(not self.packets_of(tag), f"tag {tag}, whose push was rejected, left m_axis")

    async def watch_ready(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.dut.m_axis_tready.value != 0:
                self.ready_seen.append(cycle_now())
