import pyuvm

from mtmodel import tlm
from test_top import SectorTest

# an ABORT meets an event within this many cycles of its access edge
ABORT_WINDOW = 4

# queued jobs shown in STATUS
STATUS_QUEUED_MASK = 0x1F


@pyuvm.test()
class AbortQueuedStalled(SectorTest):
    """ABORTs of queued jobs with m_axis stalled leave their places free for new pushes."""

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
        last_abort = self.model.last_queue_change
        await self.cycles(ABORT_WINDOW + 32)

        item = await self.read(tlm.STATUS)
        queued = item.rdata & STATUS_QUEUED_MASK
        expected = tlm.QUEUE_DEPTH - len(aborted)
        self.expect(queued == expected, f"STATUS 0x{item.rdata:08X} shows {queued} queued jobs after "
                                        f"{len(aborted)} queued aborts, expected {expected}")

        # every place that an abort freed takes a push
        later = list(range(200, 200 + len(aborted)))
        accepted = []
        for tag in later:
            item = await self.push(tag)
            self.expect(not item.slverr, f"push of tag {tag} at cycle {item.cycle} rejected with "
                                         f"{len(accepted)} of {len(later)} pushes accepted after the last queued "
                                         f"abort at cycle {last_abort}, m_axis_tready low")
            if not item.slverr:
                accepted.append(tag)

        # the ABORTED packets leave, then the rest of the queue is aborted
        self.dut.m_axis_tready.value = 1
        await self.wait_packets(len(aborted), limit=20_000)
        await self.abort_queued(first[len(aborted):] + accepted)

