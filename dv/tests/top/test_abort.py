from bisect import bisect_right
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from mtmodel import tlm
from mtmodel.oec import OEC_DRAIN
from mtmodel.sector import ABORTED, FAILED, GOOD
from stimulus import NOISE
from stream import FULL
from test_outer import OuterTest
from test_top import PUSH_LEAD, SectorTest
from timing import cycle_now

STATUS_FIELD = 0x700
STATUS_ONLY = 1 << 11
REC0_VALID = 1 << 31
REC0_HELD = 1 << 24
LMS_EN0 = 1
HELD_LSB = 16
BUSY_LSB = 8
SLOT_MASK = 0x3F

# cycles for a clean sector to finish decoding once its last beat is in
COMPLETE_WAIT = 20_000

# cycles to wait for a packet to leave
PACKET_WAIT = 60_000

# a cut whose beat on offer is this many beats or more before the last is clear of the last beat's meeting
END_MARGIN = 4

# beats of a GOOD or FAILED packet before an ABORT is started near its end
NEAR_END = 257


def counter(name):
    return tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index(name)


def rec_status(rec0):
    return rec0 >> 8 & 7


def rec_trained(rec1):
    return bool(rec1 >> tlm.REC1_TRAINED_BIT & 1)


@dataclass
class Transfer:
    cycle: int
    data: int
    user: int
    last: bool


class CutChecks:
    """A log of every m_axis transfer and the checks of a packet that an ABORT cuts."""

    def start_transfer_log(self):
        self.transfers = []
        self.offers = []
        self.offered = {}
        cocotb.start_soon(self.log_transfers())

    async def log_transfers(self):
        dut = self.dut
        open_packet = False
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1 or dut.m_axis_tvalid.value != 1:
                continue
            user = dut.m_axis_tuser.value.to_unsigned()
            self.offered[cycle_now()] = user & 0xFF
            if not open_packet:
                self.offers.append((cycle_now(), user & 0xFF))
                open_packet = True
            if dut.m_axis_tready.value != 1:
                continue
            last = dut.m_axis_tlast.value == 1
            self.transfers.append(Transfer(cycle_now(), dut.m_axis_tdata.value.to_unsigned(), user, last))
            open_packet = not last

    def beats_of(self, tag, after):
        """Beats of the first packet of tag that transfer after the cycle, up to its last one."""
        beats = []
        for beat in self.transfers[bisect_right(self.transfers, after, key=lambda beat: beat.cycle):]:
            if beat.user & 0xFF == tag:
                beats.append(beat)
                if beat.last:
                    break
        return beats

    def packet_of(self, tag, after):
        beats = self.beats_of(tag, after)
        return beats if beats and beats[-1].last else None

    def packets_of(self, tag, after):
        later = self.transfers[bisect_right(self.transfers, after, key=lambda beat: beat.cycle):]
        return sum(1 for beat in later if beat.user & 0xFF == tag and beat.last)

    def first_offer(self, tag, after):
        cycles = [cycle for cycle, offered in self.offers if cycle > after and offered == tag]
        return cycles[0] if cycles else None

    async def wait_logged(self, tag, after, limit=PACKET_WAIT):
        await self.wait_for(lambda: self.packet_of(tag, after) is not None, limit, 4)
        return self.packet_of(tag, after)

    async def abort_after_beats(self, tag, after, count, limit=PACKET_WAIT):
        """Starts the ABORT of tag on the falling edge after count beats of its packet have transferred."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            beats = self.beats_of(tag, after)
            if len(beats) >= count or (beats and beats[-1].last):
                break
        return await self.abort(tag, gap=0)

    def cut_point(self, tag, after, access):
        """Data beats of tag transferred before the ABORT's access edge, and whether one was on offer at that edge."""
        beats = self.beats_of(tag, after)
        before = sum(1 for beat in beats if beat.cycle < access.cycle)
        on_offer = self.offered.get(access.cycle) == tag and before < len(beats) \
            and tlm.tuser_fields(beats[before].user)["status"] != ABORTED
        return before, on_offer

    def check_cut(self, tag, after, access, when):
        """The packet of tag after the ABORT whose access phase ended on the edge access.cycle.

        The beat on offer in the cycle that ends at that edge leaves unchanged and the next beat is the ABORTED
        one, so the packet has the data beats transferred before the edge and the one on offer, no more.
        """
        beats = self.packet_of(tag, after)
        if beats is None:
            self.expect(False, f"{when}: no packet of tag {tag} left")
            return None
        data, end = beats[:-1], beats[-1]
        sent, on_offer = self.cut_point(tag, after, access)
        allowed = sent + int(on_offer)
        fields = tlm.tuser_fields(end.user)
        self.logger.info(f"{when}: tag {tag}, {sent} beats before the access edge at cycle {access.cycle}, "
                         f"{'a' if on_offer else 'no'} beat on offer in the cycle ending there, {len(data)} data "
                         f"beats and an ending beat with status {fields['status']}, last beats at cycles "
                         f"{[beat.cycle for beat in beats[-4:]]}")
        self.expect(len(data) == allowed,
                    f"{when}: tag {tag} left {len(data)} data beats, {sent} had transferred before the ABORT access "
                    f"edge at cycle {access.cycle} and {'a' if on_offer else 'no'} beat was on offer in the cycle "
                    f"ending there, expected exactly {allowed} and then the ABORTED beat")
        self.expect(fields["status"] == ABORTED and end.data == 0,
                    f"{when}: tag {tag} ends with TUSER 0x{end.user:09X} TDATA 0x{end.data:032X} at cycle "
                    f"{end.cycle}, expected status ABORTED and TDATA zero")
        if data:
            self.expect((end.user ^ data[0].user) & ~STATUS_FIELD == 0,
                        f"{when}: tag {tag} ending TUSER 0x{end.user:09X} differs from 0x{data[0].user:09X} "
                        f"beyond the status")
        else:
            self.expect(end.user & STATUS_ONLY, f"{when}: tag {tag} single beat TUSER 0x{end.user:09X} is not "
                                                f"status-only")
        return beats

    def check_status_only(self, tag, after, when):
        """Exactly one packet of tag, one status-only ABORTED beat with TDATA zero."""
        beats = self.packet_of(tag, after)
        if beats is None:
            self.expect(False, f"{when}: no packet of tag {tag} left")
            return None
        fields = tlm.tuser_fields(beats[-1].user)
        self.expect(len(beats) == 1 and fields["status_only"] and fields["status"] == ABORTED
                    and beats[0].data == 0,
                    f"{when}: tag {tag} left {len(beats)} beats ending with TUSER 0x{beats[-1].user:09X}, "
                    f"first offered at cycle {self.first_offer(tag, after)}, expected one status-only ABORTED "
                    f"beat with TDATA zero")
        return beats

    async def counts(self, names=("ABORTED", "GOOD")):
        return {name: (await self.read(counter(name))).rdata for name in names}

    async def expect_counts(self, before, changes, when):
        after = await self.counts(tuple(before))
        seen = {name: after[name] - before[name] for name in before}
        wanted = {name: changes.get(name, 0) for name in before}
        self.expect(seen == wanted, f"{when}: counters changed by {seen}, expected {wanted}")

    async def take_records(self, tag):
        """Pops every record and returns those of tag as (REC0, REC1)."""
        found = []
        for _ in range(tlm.RECORD_DEPTH + 1):
            rec0 = await self.read(tlm.REC0)
            if not rec0.rdata & REC0_VALID:
                break
            rec1 = await self.read(tlm.REC1)
            await self.write(tlm.REC_POP, 0)
            if rec0.rdata & 0xFF == tag:
                found.append((rec0.rdata, rec1.rdata))
        return found

    async def expect_aborted_record(self, tag, when):
        await self.cycles(tlm.RECORD_DELAY + 8)
        records = await self.take_records(tag)
        self.expect(len(records) == 1, f"{when}: {len(records)} records of tag {tag}, expected one")
        for rec0, rec1 in records:
            self.expect(rec_status(rec0) == ABORTED and not rec0 & REC0_HELD and not rec_trained(rec1),
                        f"{when}: record of tag {tag} REC0 0x{rec0:08X} REC1 0x{rec1:08X}, expected status "
                        f"ABORTED with held and TRAINED clear")
        return records

    def require_clear(self, tag, after, access, when):
        sent, on_offer = self.cut_point(tag, after, access)
        self.require(sent + int(on_offer) <= tlm.OUT_BEATS - END_MARGIN,
                     f"{when}: {sent} beats before the access edge, too near the end of the packet for a clear cut")

    async def expect_free(self, tag, end, when, code=tlm.CODE_A):
        """A push of tag whose setup edge is more than 8 cycles after the last beat is accepted."""
        while cycle_now() < end + tlm.TAG_FREE_DELAY:
            await RisingEdge(self.dut.clk)
        item = await self.write(tlm.push_address(code), tag, gap=0)
        self.expect(not item.slverr, f"{when}: push of tag {tag} rejected with its setup edge at cycle "
                                     f"{item.cycle - 1}, the last beat of its packet was at cycle {end}")
        return item


class CutTest(CutChecks, SectorTest):
    async def hold_ready(self):
        """Takes the output from the sink, which leaves m_axis_tready alone at a probability of one."""
        self.env.output.sink.ready_probability = 1.0
        await self.cycles(32)
        self.dut.m_axis_tready.value = 0

    def free_ready(self):
        self.dut.m_axis_tready.value = 1

    async def send_sector(self, tag, kind="good"):
        """Sends one sector of a job already pushed and returns the cycle before its first beat."""
        await self.cycles(PUSH_LEAD)
        mark = cycle_now()
        sector = self.stim.sector(tag, kind)
        self.start_send([sector])
        return mark, sector

    async def wait_offered(self, tag, after, limit=PACKET_WAIT):
        """Waits on falling edges until the first beat of a packet of tag is on offer."""
        dut = self.dut
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if dut.m_axis_tvalid.value == 1 and dut.m_axis_tuser.value.to_unsigned() & 0xFF == tag \
                    and not self.beats_of(tag, after):
                return True
        self.expect(False, f"no packet of tag {tag} offered within {limit} cycles")
        return False

    async def abort_in_access(self, tag, lag):
        """ABORT of tag with m_axis_tready raised lag falling edges into its access phase."""
        dut = self.dut
        task = cocotb.start_soon(self.abort(tag, gap=0))
        while not (dut.psel.value == 1 and dut.penable.value == 1):
            await FallingEdge(dut.clk)
        for _ in range(lag):
            await FallingEdge(dut.clk)
        self.free_ready()
        return await task


@pyuvm.test()
class AbortCutPoint(CutTest):
    """A GOOD packet cut at its first beat, at beat 105, in its middle and near its end, with the output ready."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_channel()
        tag = 30
        await self.push(tag, expect=True)
        for count in (0, 103, 130, 255):
            when = f"ABORT started after {count} beats"
            before = await self.counts()
            mark, sector = await self.send_sector(tag)
            if count:
                access = await self.abort_after_beats(tag, mark, count)
            else:
                # the first beat waits through the setup phase and transfers on the access edge
                await self.hold_ready()
                await self.wait_offered(tag, mark)
                access = await self.abort_in_access(tag, 0)
            beats = await self.wait_logged(tag, mark)
            if beats is None:
                return
            self.require_clear(tag, mark, access, when)
            self.check_cut(tag, mark, access, when)
            await self.expect_free(tag, beats[-1].cycle, when)
            await self.expect_aborted_record(tag, when)
            await self.expect_counts(before, {"ABORTED": 1}, when)
        mark, _ = await self.send_sector(tag)
        await self.wait_logged(tag, mark)


@pyuvm.test()
class AbortCutReady(CutTest):
    """GOOD packets cut with m_axis_tready random, and with it held low through the ABORT access."""

    async def body(self):
        self.start_transfer_log()
        await self.setup_channel()
        tag = 31
        await self.push(tag, expect=True)
        for case, count in (("random", 100), ("held", 150), ("held", 0)):
            when = f"m_axis_tready {case}, ABORT started after {count} beats"
            before = await self.counts()
            self.env.output.sink.ready_probability = 0.5 if case == "random" else 1.0
            mark, sector = await self.send_sector(tag)
            if case == "random":
                access = await self.abort_after_beats(tag, mark, count)
            else:
                if count:
                    await self.abort_after_ready(tag, mark, count)
                else:
                    await self.hold_ready()
                    await self.wait_offered(tag, mark)
                access = await self.abort(tag, gap=0)
                await self.cycles(3)
                self.free_ready()
            beats = await self.wait_logged(tag, mark)
            if beats is None:
                return
            self.check_cut(tag, mark, access, when)
            if case == "held":
                sent, on_offer = self.cut_point(tag, mark, access)
                self.require(sent == count and on_offer, f"{when}: {sent} beats before the access edge and "
                                                         f"{'a' if on_offer else 'no'} beat on offer")
            await self.expect_free(tag, beats[-1].cycle, when)
            await self.expect_aborted_record(tag, when)
            await self.expect_counts(before, {"ABORTED": 1}, when)
        self.env.output.sink.ready_probability = 1.0
        mark, _ = await self.send_sector(tag)
        await self.wait_logged(tag, mark)

    async def abort_after_ready(self, tag, after, count):
        """Passes count beats of the packet of tag with the output ready, then holds m_axis_tready low."""
        dut = self.dut
        await self.cycles(32)
        while len(self.beats_of(tag, after)) < count:
            await FallingEdge(dut.clk)
            dut.m_axis_tready.value = int(len(self.beats_of(tag, after)) < count)
        dut.m_axis_tready.value = 0


@pyuvm.test()
class AbortCutHeld(CutTest):
    """A FAILED packet of a hold-on-fail job cut near its end: the slot is not held and RELEASE is rejected."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        params = self.stim.fast_fail_params()
        await self.set_params(params)
        tag = 40
        before = await self.counts(("ABORTED", "FAILED"))
        await self.push(tag, hold=True, expect=True)
        mark, sector = await self.send_sector(tag, NOISE)
        self.require(self.model_result(sector, params).status == FAILED, "noise sector does not fail")
        access = await self.abort_after_beats(tag, mark, NEAR_END)
        beats = await self.wait_logged(tag, mark)
        if beats is None:
            return
        when = f"FAILED packet cut after {NEAR_END} beats"
        self.check_cut(tag, mark, access, when)
        self.require_clear(tag, mark, access, when)
        await self.cycles(tlm.TAG_FREE_DELAY + 8)
        item = await self.write(tlm.RELEASE, tag)
        self.expect(item.slverr == 1, f"{when}: RELEASE of tag {tag} accepted, expected PSLVERR as it is not held")
        item = await self.read(tlm.STATUS)
        held = item.rdata >> HELD_LSB & SLOT_MASK
        busy = bin(item.rdata >> BUSY_LSB & SLOT_MASK).count("1")
        self.expect(held == 0 and busy <= 1, f"{when}: STATUS 0x{item.rdata:08X}, expected no held slot and at "
                                             f"most the slot granted to the input busy")
        await self.expect_aborted_record(tag, when)
        await self.expect_counts(before, {"ABORTED": 1}, when)
        await self.expect_free(tag, beats[-1].cycle, when)
        mark, _ = await self.send_sector(tag)
        await self.wait_logged(tag, mark)


@pyuvm.test()
class AbortCutTraining(CutTest):
    """A GOOD packet cut near its end with the adaptation on does not train, and LMS_STATUS stays as it was."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_channel()
        await self.write(tlm.LMS_CTRL, LMS_EN0 | tlm.LMS_MU_RESET << tlm.LMS_MU_LSB)
        tag = 41
        lms = await self.read(tlm.LMS_STATUS)
        before = await self.counts()
        await self.push(tag, expect=True)
        mark, sector = await self.send_sector(tag)
        self.require(self.model_result(sector).status == GOOD, "sector does not decode")
        access = await self.abort_after_beats(tag, mark, NEAR_END)
        beats = await self.wait_logged(tag, mark)
        if beats is None:
            return
        when = f"GOOD packet cut after {NEAR_END} beats with EN0 set"
        self.check_cut(tag, mark, access, when)
        self.require_clear(tag, mark, access, when)
        for wait in (16, tlm.LMS_ANSWER_CYCLES):
            await self.cycles(wait)
            item = await self.read(tlm.LMS_STATUS)
            self.expect(item.rdata == lms.rdata, f"{when}: LMS_STATUS 0x{item.rdata:08X} {wait} cycles after the "
                                                 f"packet, 0x{lms.rdata:08X} before it")
        await self.expect_aborted_record(tag, when)
        await self.expect_counts(before, {"ABORTED": 1}, when)
        await self.write(tlm.LMS_CTRL, tlm.LMS_MU_RESET << tlm.LMS_MU_LSB)


@pyuvm.test()
class AbortWaitingOutput(CutTest):
    """ABORT of a completed sector whose packet waits behind another packet in progress on m_axis."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_channel()
        front, waiting = 50, 51
        # the ABORT long before the output frees, m_axis_tready raised in its access phase, and raised before it
        for case, lag in (("held", 0), ("access", 0), ("access", 2), ("before", 1), ("before", 3), ("before", 5)):
            when = f"m_axis_tready raised {lag} edges {'before the ABORT' if case == 'before' else 'in its access'}" \
                if case != "held" else "ABORT with the output held"
            before = await self.counts()
            await self.hold_ready()
            await self.run_jobs([(front, False, False), (waiting, False, False)], FULL)
            mark = cycle_now()
            sectors = [self.stim.sector(front), self.stim.sector(waiting)]
            await self.send(sectors)
            await self.cycles(COMPLETE_WAIT)
            self.require(self.first_offer(front, mark) is not None and self.first_offer(waiting, mark) is None,
                         f"{when}: first offers of tags {front} and {waiting} at cycles "
                         f"{self.first_offer(front, mark)} and {self.first_offer(waiting, mark)}")
            if case == "held":
                access = await self.abort(waiting)
                await self.cycles(8)
                self.free_ready()
            elif case == "access":
                await self.pass_to_last(front, mark)
                access = await self.abort_in_access(waiting, lag)
            else:
                await self.pass_to_last(front, mark)
                self.free_ready()
                for _ in range(lag):
                    await FallingEdge(self.dut.clk)
                access = await self.abort(waiting, gap=0)
            front_beats = await self.wait_logged(front, mark)
            await self.wait_logged(waiting, mark)
            self.expect(front_beats is not None and len(front_beats) == tlm.OUT_BEATS,
                        f"{when}: tag {front} left {len(front_beats) if front_beats else 0} beats")
            offered = self.first_offer(waiting, mark)
            last = front_beats[-1].cycle if front_beats else None
            self.logger.info(f"{when}: last beat of tag {front} at cycle {last}, ABORT access edge at cycle "
                             f"{access.cycle}, tag {waiting} offered at cycle {offered}")
            if offered is not None and offered <= access.cycle:
                beats = self.check_cut(waiting, mark, access, when)
            else:
                beats = self.check_status_only(waiting, mark, when)
            if beats is None:
                return
            self.expect(self.packets_of(waiting, mark) == 1, f"{when}: {self.packets_of(waiting, mark)} packets "
                                                             f"of tag {waiting}")
            await self.expect_aborted_record(waiting, when)
            await self.expect_counts(before, {"ABORTED": 1, "GOOD": 1}, when)

    async def pass_to_last(self, tag, after):
        """Lets the packet of tag go until its last beat is on offer, and holds that one."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.m_axis_tvalid.value == 1 and dut.m_axis_tlast.value == 1 \
                    and dut.m_axis_tuser.value.to_unsigned() & 0xFF == tag:
                dut.m_axis_tready.value = 0
                return
            dut.m_axis_tready.value = 1


@pyuvm.test()
class AbortCutRebuild(CutChecks, OuterTest):
    """A rebuilt packet cut after 105 and 200 beats with the output ready on every cycle."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_transfer_log()
        await self.setup_outer()
        payloads = self.group(1, 2)
        await self.open_context(0, 70, 1, 2)
        members = [self.member(1, 70, 1, payloads[1]), self.member(2, 70, 2, payloads[2])]
        await self.read_members(members)
        await self.quiesce()
        self.check_statuses(members)
        names = ("ABORTED", "GOOD", "RECOVERED", "RECOVERY_MISMATCH")
        for ready, count in ((1.0, 103), (1.0, 200), (0.5, 60), (0.5, 150)):
            self.env.output.sink.ready_probability = ready
            when = f"rebuilt packet cut after {count} beats, m_axis_tready {ready}"
            before = await self.counts(names)
            tag = self.rebuild_tag()
            item = await self.rebuild(0, tag, 0)
            mark = item.cycle - 1
            access = await self.abort_after_beats(tag, mark, count)
            beats = await self.wait_logged(tag, mark)
            if beats is None:
                return
            self.check_cut(tag, mark, access, when)
            self.expect(self.packets_of(tag, mark) == 1, f"{when}: {self.packets_of(tag, mark)} packets of tag {tag}")
            await self.expect_aborted_record(tag, when)
            await self.expect_counts(before, {"ABORTED": 1}, when)
            await self.cycles(OEC_DRAIN)
        await self.rebuild_and_check(0, 0, None, payloads[0])
