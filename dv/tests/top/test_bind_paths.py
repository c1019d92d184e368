import pyuvm

from mtmodel import tlm
from mtmodel.sector import ABORTED, GOOD
from stream import FULL
from test_codeb import CodeTest
from test_top import PUSH_LEAD

A = tlm.CODE_A

# a full queue, three quarters of it then aborted while the output is closed
FIRST_TAGS = list(range(0x40, 0x40 + tlm.QUEUE_DEPTH))
ABORTED_JOBS = 12
REFILL_TAGS = list(range(0x60, 0x60 + ABORTED_JOBS))

QUEUED_MASK = 0x1F


@pyuvm.test()
class QueueRoomAfterAborts(CodeTest):
    """Jobs aborted in a full queue free their places while their ABORTED packets wait for a closed output."""

    async def body(self):
        await self.setup_channel()
        self.env.output.sink.ready_probability = 0.0
        for tag in FIRST_TAGS:
            await self.push(tag, expect=True)
        for tag in FIRST_TAGS[:ABORTED_JOBS]:
            await self.abort(tag)

        # refill the queue to one place short, then take the last place after the meeting window
        for tag in REFILL_TAGS[:-1]:
            await self.push(tag, expect=True)
        await self.cycles(tlm.MEET_WINDOW + 1)
        status = await self.read(tlm.STATUS)
        queued = status.rdata & QUEUED_MASK
        self.expect(queued == len(self.model.queue) == tlm.QUEUE_DEPTH - 1,
                    f"STATUS 0x{status.rdata:08X} with {len(self.model.queue)} jobs queued, expected "
                    f"{tlm.QUEUE_DEPTH - 1}")
        last = REFILL_TAGS[-1]
        push = await self.push(last, expect=True)
        self.logger.info(f"push of tag {last} ended at cycle {push.cycle} with PSLVERR {push.slverr} and "
                         f"{queued} jobs queued")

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
        for tag in FIRST_TAGS[:ABORTED_JOBS]:
            packets = self.packets_of(tag)
            fields = tlm.tuser_fields(packets[-1][2]) if packets else None
            self.expect(len(packets) == 1 and fields["status"] == ABORTED and fields["status_only"],
                        f"tag {tag} aborted in the queue left as {len(packets)} packets, last {fields}, expected "
                        f"one status-only ABORTED packet")
