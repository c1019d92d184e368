import cocotb
import pyuvm
from cocotb.triggers import Event, FallingEdge, RisingEdge

from env import cover
from mtmodel import tlm
from mtmodel.sector import ABORTED, GOOD
from stream import FULL, SectorItem
from test_abort import CutTest, rec_status
from test_top import PUSH_LEAD
from timing import cycle_now

B = tlm.CODE_B

BINDING_OFFSETS = range(-8, 9)
LAST_BEAT_OFFSETS = (*range(-8, 9), 12)
LAST_BEAT_RANDOM_OFFSETS = range(-6, 7)
COMPLETION_OFFSETS = (-40, -32, -24, -20, -16, -12, -8, -6, -5, -4, -3, -2, -1, 0, 1, 2, 4, 8)

# jobs queued ahead of the sectors that a stream sweep sends back to back
QUEUED_AHEAD = 12

# cycles after an ABORT access within which its flags and counters have settled
SETTLE = 16

REC0_CODE = 1 << tlm.REC0_CODE_BIT


class MeetTest(CutTest):
    """Sweeps of an ABORT's access edge across the event it meets, each offset logged with the row it took."""

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.rows = []

    def note_row(self, event, offset, row, detail=""):
        place = "inside" if abs(offset) <= tlm.ABORT_MEET else "outside"
        self.rows.append((event, offset, row, place))
        cover("abort_meet", f"{event}_{row}_{place}")
        self.logger.info(f"{event}: ABORT at offset {offset}, row {row}{detail}, {place} the window")

    def report_rows(self, event):
        rows = [(offset, row) for name, offset, row, _ in self.rows if name == event]
        self.logger.info(f"{event}: " + ", ".join(f"{offset}:{row}" for offset, row in rows))

    async def take_irq(self, bits):
        """Reads IRQ_STATUS and clears the given bits."""
        item = await self.read(tlm.IRQ_STATUS)
        await self.write(tlm.IRQ_STATUS, bits)
        return item.rdata

    async def records_of(self, tag, when):
        # a record is pushed up to 8 cycles after the last beat of its packet
        await self.cycles(tlm.RECORD_DELAY)
        records = await self.take_records(tag)
        self.expect(len(records) == 1, f"{when}: {len(records)} records of tag {tag}, expected one")
        return records

    def packet_once(self, tag, mark, when):
        count = self.packets_of(tag, mark)
        self.expect(count == 1, f"{when}: {count} packets of tag {tag}, expected exactly one")


@pyuvm.test()
class AbortMeetBinding(MeetTest):
    """ABORT of a JOB_PUSH_B job at -8 to +8 cycles from the start beat of its sector."""

    async def abort_at_start(self, sector, tag, offset):
        """Ends the ABORT access offset edges after the edge that takes the start beat."""
        dut = self.dut
        await self.wait_for(lambda: dut.s_axis_tready.value == 1 and self.source.busy)
        await RisingEdge(dut.clk)

        # set after edge k, the gate gives the start beat to edge k + 1 and the ABORT ends on edge k + 2
        gate_edge, abort_edge = (1 - offset, 0) if offset <= 1 else (0, offset - 1)
        task = None
        for edge in range(max(gate_edge, abort_edge) + 1):
            if edge == abort_edge:
                task = cocotb.start_soon(self.abort(tag, gap=0))
            if edge == gate_edge:
                sector.gate.set()
            await RisingEdge(dut.clk)
        return await task

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_channel()
        self.source.pacing = FULL
        names = ("SECTORS", "UNKNOWN", "ABORTED")
        unwanted = tlm.IRQ_UNKNOWN_TAG | tlm.IRQ_ABORT_UNKNOWN
        # one tag throughout, so each push also checks that the last trial left it free
        tag = 0x40
        for offset in BINDING_OFFSETS:
            when = f"ABORT {offset} edges from the start beat"
            await self.push(tag, expect=True, code=B)
            await self.cycles(PUSH_LEAD)
            before = await self.counts(names)
            await self.take_irq(tlm.IRQ_MASK)
            mark = cycle_now()
            sector = self.stim.sector(tag, code=B, label="aborted at its start beat")
            sector.gate = Event()
            sender = self.start_send([sector])
            access = await self.abort_at_start(sector, tag, offset)
            await sender
            seen = access.cycle - sector.first_cycle
            self.require(seen == offset, f"{when}: access edge at cycle {access.cycle}, start beat at "
                                         f"{sector.first_cycle}")
            beats = await self.wait_logged(tag, mark)
            if beats is None:
                return
            await self.cycles(tlm.TAG_FREE_DELAY + SETTLE)
            self.check_status_only(tag, mark, when)
            self.packet_once(tag, mark, when)

            # CODE tells the rows apart, 0 for a job aborted in the queue
            code = tlm.tuser_fields(beats[-1].user)["code"]
            row = "bound" if code == B else "queued"
            self.note_row("binding", seen, row)
            if abs(seen) > tlm.ABORT_MEET:
                wanted = "queued" if seen < 0 else "bound"
                self.expect(row == wanted, f"{when}: the ABORTED packet has CODE {code}, row {row}, expected "
                                           f"{wanted} outside the window")

            after = await self.counts(names)
            changes = {name: after[name] - before[name] for name in names}
            wanted = {"SECTORS": int(row == "bound"), "UNKNOWN": 0, "ABORTED": 1}
            self.expect(changes == wanted, f"{when}: counters changed by {changes} with the {row} row, "
                                           f"expected {wanted}")
            irq = await self.take_irq(tlm.IRQ_MASK)
            self.expect(not irq & unwanted, f"{when}: IRQ_STATUS 0x{irq:02X}, expected UNKNOWN_TAG and "
                                            f"ABORT_UNKNOWN clear")
            for rec0, _ in await self.records_of(tag, when):
                self.expect(rec_status(rec0) == ABORTED and bool(rec0 & REC0_CODE) == (code == B),
                            f"{when}: REC0 0x{rec0:08X}, expected ABORTED with the packet's CODE {code}")
        self.report_rows("binding")

        # the input still binds
        await self.push(tag, expect=True, code=B)
        await self.cycles(PUSH_LEAD)
        mark = cycle_now()
        await self.send([self.stim.sector(tag, code=B)])
        beats = await self.wait_logged(tag, mark)
        self.expect(beats is not None and len(beats) == tlm.OUT_BEATS_OF[B]
                    and tlm.tuser_fields(beats[-1].user)["status"] == GOOD,
                    f"tag {tag} after the sweep left {len(beats) if beats else 0} beats, expected a GOOD code-B packet")


class StreamMeetTest(MeetTest):
    """Sectors sent back to back, each of its own tag, with one ABORT per packet."""

    def stream_tags(self, base, count):
        return [base + index for index in range(count)]

    async def push_ahead(self, tags, pushed):
        while pushed < len(tags) and pushed < self.done + QUEUED_AHEAD:
            await self.push(tags[pushed], expect=True)
            pushed += 1
        return pushed

    async def stream(self, tags, trial):
        """Queues jobs ahead of their sectors and runs trial(index, tag, mark) for each packet in turn."""
        self.done = 0
        pushed = await self.push_ahead(tags, 0)
        await self.cycles(PUSH_LEAD)
        self.source.pacing = FULL
        mark = cycle_now()
        self.sectors = [self.stim.sector(tag) for tag in tags]
        sender = self.start_send(self.sectors)
        for index, tag in enumerate(tags):
            await trial(index, tag, mark)
            self.done += 1
            pushed = await self.push_ahead(tags, pushed)
        await sender


@pyuvm.test()
class AbortMeetLastBeat(StreamMeetTest):
    """ABORT at -8 to +12 edges from the last beat of a GOOD packet, with m_axis_tready high and then random."""

    async def abort_near_last(self, tag, mark, offset):
        """Starts the ABORT so that its access ends offset edges after the last beat at one beat an edge."""
        target = tlm.OUT_BEATS - 2 + offset
        while True:
            await FallingEdge(self.dut.clk)
            beats = self.beats_of(tag, mark)
            if beats and beats[-1].last:
                if cycle_now() >= beats[-1].cycle + offset - 2:
                    break
            elif len(beats) >= target:
                break
        return await self.abort(tag, gap=0)

    async def trial(self, index, tag, mark):
        offset = self.offsets[index]
        when = f"ABORT planned {offset} edges from the last beat, m_axis_tready {self.ready}"
        access = await self.abort_near_last(tag, mark, offset)
        beats = await self.wait_logged(tag, mark)
        if beats is None:
            return
        await self.cycles(SETTLE)
        irq = await self.take_irq(tlm.IRQ_ABORT_UNKNOWN)
        unknown = bool(irq & tlm.IRQ_ABORT_UNKNOWN)
        sent, on_offer = self.cut_point(tag, mark, access)
        whole = sent + int(on_offer) >= tlm.OUT_BEATS
        end = beats[-1].cycle

        # a cut packet is placed by the data beats it lost, which at one beat an edge are edges
        seen = access.cycle - end if whole else sent + int(on_offer) - tlm.OUT_BEATS
        if self.ready == 1.0:
            self.require(seen == offset, f"{when}: ABORT access edge at cycle {access.cycle}, packet from cycle "
                                         f"{beats[0].cycle} to {end}, offset {seen}")
        self.note_row("last_beat", seen, "whole" if whole else "cut",
                      f", ABORT_UNKNOWN {'set' if unknown else 'clear'}")
        self.packet_once(tag, mark, when)
        if whole:
            fields = tlm.tuser_fields(beats[-1].user)
            self.expect(len(beats) == tlm.OUT_BEATS and fields["status"] == GOOD,
                        f"{when}: {len(beats)} beats with status {fields['status']} after the last beat was on offer "
                        f"at or before the access edge, expected the whole GOOD packet")
            lag = access.cycle - end
            if lag > tlm.TAG_FREE_DELAY:
                self.expect(unknown, f"{when}: ABORT {lag} edges after the last beat left ABORT_UNKNOWN clear")
            elif lag < -tlm.ABORT_MEET:
                self.expect(not unknown, f"{when}: ABORT {-lag} edges before the last beat set ABORT_UNKNOWN")
            self.whole += 1
        else:
            self.check_cut(tag, mark, access, when)
            self.expect(not unknown, f"{when}: ABORT that cut the packet set ABORT_UNKNOWN")
            self.cut += 1
        for rec0, _ in await self.records_of(tag, when):
            self.expect(rec_status(rec0) == (GOOD if whole else ABORTED),
                        f"{when}: REC0 0x{rec0:08X}, expected status {'GOOD' if whole else 'ABORTED'}")

    async def body(self):
        self.start_transfer_log()
        await self.setup_channel()
        base = 0x60
        for ready, offsets in ((1.0, LAST_BEAT_OFFSETS), (0.5, LAST_BEAT_RANDOM_OFFSETS)):
            self.env.output.sink.ready_probability = ready
            self.ready, self.offsets = ready, list(offsets)
            self.whole = self.cut = 0
            before = await self.counts()
            await self.take_irq(tlm.IRQ_MASK)
            await self.stream(self.stream_tags(base, len(self.offsets)), self.trial)
            await self.quiesce()
            await self.expect_counts(before, {"ABORTED": self.cut, "GOOD": self.whole},
                                     f"m_axis_tready {ready}")
            base += 0x20
        self.report_rows("last_beat")


@pyuvm.test()
class AbortMeetCompletion(StreamMeetTest):
    """ABORT around the completion of a sector whose packet waits on a closed output."""

    def copy(self, item, tag):
        return SectorItem("sector", tag, item.data, item.flags, label="same samples")

    async def stream(self, tags, trial):
        # every sector has the samples of the first, so each takes as long to decode
        self.done = 0
        pushed = await self.push_ahead(tags, 0)
        await self.cycles(PUSH_LEAD)
        self.source.pacing = FULL
        mark = cycle_now()
        first = self.stim.sector(tags[0])
        self.result = self.model_result(first)
        self.require(self.result.status == GOOD, "the sector does not decode")
        self.sectors = [first] + [self.copy(first, tag) for tag in tags[1:]]
        sender = self.start_send(self.sectors)
        for index, tag in enumerate(tags):
            await trial(index, tag, mark)
            self.done += 1
            pushed = await self.push_ahead(tags, pushed)
        await sender

    async def drain(self, tag, mark):
        self.free_ready()
        beats = await self.wait_logged(tag, mark)
        self.dut.m_axis_tready.value = 0
        return beats

    async def probe(self, tag, mark):
        """The cycles from the last sample beat to the first offer of the packet, with no ABORT."""
        sector = self.sectors[self.done]
        await self.wait_for(lambda: self.first_offer(tag, mark) is not None, step=4)
        latency = self.first_offer(tag, mark) - sector.last_cycle
        beats = await self.drain(tag, mark)
        self.expect(beats is not None and len(beats) == tlm.OUT_BEATS,
                    f"probe tag {tag}: {len(beats) if beats else 0} beats, expected the whole packet")
        self.logger.info(f"probe tag {tag}: last sample beat at cycle {sector.last_cycle}, first offer "
                         f"{latency} cycles later")
        return latency

    async def trial(self, index, tag, mark):
        if index == 0 or index == len(self.offsets) + 1:
            self.latencies.append(await self.probe(tag, mark))
            return
        offset = self.offsets[index - 1]
        when = f"ABORT planned {offset} edges from the first offer"
        sector = self.sectors[index]
        await self.wait_for(lambda: sector.last_cycle is not None, step=4)
        planned = sector.last_cycle + self.latencies[0]
        self.require(planned + offset - 2 > cycle_now(), f"{when}: the first offer at cycle {planned} is too near "
                                                         f"the last sample beat")
        while cycle_now() < planned + offset - 2:
            await FallingEdge(self.dut.clk)
        access = await self.abort(tag, gap=0)
        await self.cycles(SETTLE)
        beats = await self.drain(tag, mark)
        if beats is None:
            return
        offered = self.first_offer(tag, mark)
        self.packet_once(tag, mark, when)
        fields = tlm.tuser_fields(beats[-1].user)
        cut = not fields["status_only"]
        self.note_row("completion", access.cycle - planned, "cut" if cut else "status_only",
                      f", first offer {offered - access.cycle} edges after the access edge, "
                      f"{fields['passes']} passes and {fields['iterations']} iterations")
        if cut:
            self.offer_errors.append(offered - planned)
            if offered <= access.cycle:
                self.check_cut(tag, mark, access, when)
            else:
                # the ABORT met the completion and took the packet in progress, so its first beat leaves
                self.expect(offered - access.cycle <= tlm.ABORT_MEET and len(beats) == 2
                            and tlm.tuser_fields(beats[-1].user)["status"] == ABORTED,
                            f"{when}: first beat offered at cycle {offered}, {offered - access.cycle} edges after the "
                            f"ABORT access edge, and {len(beats)} beats, expected a status-only ABORTED beat")
        else:
            self.check_status_only(tag, mark, when)
            self.counts_seen.append((access.cycle - planned, (fields["passes"], fields["iterations"])))
        for rec0, _ in await self.records_of(tag, when):
            self.expect(rec_status(rec0) == ABORTED, f"{when}: REC0 0x{rec0:08X}, expected status ABORTED")

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_channel()
        await self.cycles(32)
        self.dut.m_axis_tready.value = 0
        self.offsets = list(COMPLETION_OFFSETS)
        self.latencies, self.offer_errors, self.counts_seen = [], [], []
        before = await self.counts()
        await self.stream(self.stream_tags(0x90, len(self.offsets) + 2), self.trial)
        self.free_ready()
        await self.quiesce()
        await self.expect_counts(before, {"ABORTED": len(self.offsets), "GOOD": 2}, "completion sweep")

        # the first offer is the only sign of completion at the ports, so its spread bounds the sweep
        spread = max(abs(value) for value in self.offer_errors + [self.latencies[-1] - self.latencies[0]])
        self.logger.info(f"first offers {self.latencies} cycles after the last sample beat in the probes, cut "
                         f"packets offered {self.offer_errors} cycles from the plan, spread {spread}")
        for _, offset, row, _ in self.rows:
            if offset < -(tlm.ABORT_MEET + spread):
                self.expect(row == "status_only", f"ABORT {-offset} edges before the planned first offer took "
                                                  f"the {row} row")
            elif offset >= spread:
                self.expect(row == "cut", f"ABORT {offset} edges after the planned first offer took the {row} row")
        self.report_rows("completion")

        # the counts of a status-only beat tell an ABORT that came before the decoding ended
        full = (self.result.passes, self.result.iterations)
        short = [offset for offset, counts in self.counts_seen if counts != full]
        whole = [offset for offset, counts in self.counts_seen if counts == full]
        self.logger.info(f"completion: status-only beats with fewer than the sector's {full[0]} passes and {full[1]} "
                         f"iterations up to offset {max(short, default=None)}, with all of them from offset "
                         f"{min(whole, default=None)}")
