import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from mtmodel import tlm
from mtmodel.sector import ABORTED, FORMAT_ERROR, GOOD
from stream import FULL
from test_codeb import CodeTest
from test_top import ALL_SLOTS, PUSH_LEAD
from timing import cycle_now

A, B = tlm.CODE_A, tlm.CODE_B

# tags of the six sectors that fill the slots, and of the sector whose start beat waits
FILL_TAGS = list(range(0xA0, 0xA6))
WAITING_TAG = 0xA8
LATER_TAG = 0xB0

# cycles from the accepted start beat to the late request, and from that request to the output opening
LATE = 200

# beats of the sixth sector before the start beat that ends it
OPEN_BEATS = 3000

# beats of the sixth sector still to come when the early push is written
EARLY_BEATS = 48


def counter_address(name):
    return tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index(name)


class WaitingStartTest(CodeTest):
    """Six sectors held by a closed output fill every slot, and the start beat after them waits for one."""

    code = B

    async def start_waiting(self, jobs, items):
        """Closes the output, pushes the jobs, sends the items and returns once the seventh start beat is taken."""
        self.env.output.sink.ready_probability = 0.0
        await self.set_params(self.stim.params)
        await self.run_coded(jobs, FULL)
        sender = self.start_send(items)
        await self.wait_for(lambda: items[len(FILL_TAGS) - 1].last_cycle is not None, step=16)
        await self.cycles(4)
        self.start_taken(items[len(FILL_TAGS)])
        return sender

    def start_taken(self, waiting):
        # The input may take no beat at all while every slot is busy, and then the case cannot be made.
        assert waiting.first_cycle is not None, \
            f"stimulus: start beat of tag {waiting.tag} not taken after the sixth sector with every slot busy"

    async def until(self, cycle):
        if cycle > cycle_now():
            await self.cycles(cycle - cycle_now())

    async def late_write(self, waiting, addr, data):
        """A write whose access ends LATE cycles after the waiting start beat was taken, while it still waits."""
        await self.until(waiting.first_cycle + LATE // 2)
        status = await self.read(tlm.STATUS)
        busy = status.rdata >> 8 & ALL_SLOTS
        self.require(busy == ALL_SLOTS, f"STATUS 0x{status.rdata:08X} while the start beat of tag {waiting.tag} "
                                        f"waits, expected every slot busy")
        await self.until(waiting.first_cycle + LATE - 2)
        item = await self.write(addr, data, gap=0)
        self.logger.info(f"start beat of tag {waiting.tag} taken at cycle {waiting.first_cycle}, write 0x{addr:03X} "
                         f"ended at cycle {item.cycle}, {waiting.accepted} beats taken")
        self.require(item.cycle - waiting.first_cycle >= tlm.PUSH_SETUP and waiting.accepted <= 2,
                     f"write 0x{addr:03X} at cycle {item.cycle} after {waiting.accepted} beats of tag {waiting.tag} "
                     f"from cycle {waiting.first_cycle}, expected the start beat to wait")
        return item

    async def open_output(self):
        await self.cycles(LATE)
        self.env.output.sink.ready_probability = 1.0

    async def counter(self, name):
        item = await self.read(counter_address(name))
        return item.rdata

    def expect_sector_packets(self, tags, code):
        for tag in tags:
            self.expect_packet(tag, code, tlm.OUT_BEATS_OF[code])


class LatePushTest(WaitingStartTest):
    """A push written LATE cycles after the start beat of its tag was taken never binds to that sector."""

    def sixth(self):
        return self.stim.sector(FILL_TAGS[-1])

    async def body(self):
        sectors = [self.stim.sector(tag) for tag in FILL_TAGS[:-1]] + [self.sixth()]
        waiting = self.stim.sector(WAITING_TAG, code=self.code, label="no job at its start beat")
        later = self.stim.sector(WAITING_TAG, code=self.code)
        self.require(self.model_result(later, code=self.code).status == GOOD,
                     f"the later sector of tag {WAITING_TAG} does not decode")
        later.gate = Event()
        sender = await self.start_waiting([(tag, False, False, A) for tag in FILL_TAGS], sectors + [waiting, later])

        push = await self.late_write(waiting, tlm.push_address(self.code), WAITING_TAG)
        self.expect(not push.slverr, f"push of tag {WAITING_TAG} with no job queued rejected")
        await self.open_output()

        # the waiting sector was discarded as unknown when its start beat was taken
        await self.wait_for(lambda: waiting.last_cycle is not None, step=16)
        await self.cycles(16)
        unknown = await self.counter("UNKNOWN")
        irq = await self.read(tlm.IRQ_STATUS)
        self.expect(unknown == 1, f"UNKNOWN {unknown} after the sector of tag {WAITING_TAG} whose push came "
                                  f"{push.cycle - waiting.first_cycle} cycles after its start beat, expected 1")
        self.expect(irq.rdata & tlm.IRQ_UNKNOWN_TAG, f"IRQ_STATUS 0x{irq.rdata:02X} without UNKNOWN_TAG after "
                                                     f"the sector of tag {WAITING_TAG}")

        # the job stays queued for the next sector of the tag
        later.gate.set()
        await sender
        await self.quiesce()
        packets = self.packets_of(WAITING_TAG)
        if len(packets) != 1 or packets[0][0] <= later.last_cycle:
            self.expect(False, f"packets of tag {WAITING_TAG} at cycles {[entry[0] for entry in packets]}, expected "
                               f"one after the last beat of the later sector at cycle {later.last_cycle}")
        self.expect_packet(WAITING_TAG, self.code, tlm.OUT_BEATS_OF[self.code])
        self.check_sixth()
        self.expect_sector_packets(FILL_TAGS[:-1], A)

    def check_sixth(self):
        self.expect_packet(FILL_TAGS[-1], A, tlm.OUT_BEATS_OF[A])


@pyuvm.test()
class LatePushWaitingStart(LatePushTest):
    """JOB_PUSH_B of the waiting tag after its start beat was taken; the sector is unknown, the next one binds."""


@pyuvm.test()
class LatePushWaitingStartCodeA(LatePushTest):
    """As LatePushWaitingStart with JOB_PUSH."""

    code = A


@pyuvm.test()
class LatePushOpenSector(LatePushTest):
    """The waiting start beat ends an open sixth sector with FORMAT_ERROR; the late JOB_PUSH does not bind."""

    code = A

    def sixth(self):
        return self.stim.unterminated(FILL_TAGS[-1], OPEN_BEATS)

    def check_sixth(self):
        packets = self.packets_of(FILL_TAGS[-1])
        fields = tlm.tuser_fields(packets[-1][2]) if packets else None
        self.expect(fields is not None and fields["status"] == FORMAT_ERROR and fields["status_only"],
                    f"tag {FILL_TAGS[-1]} ended by a start beat: {fields}, expected a FORMAT_ERROR status-only packet")


class AbortWaitingTest(WaitingStartTest):
    """ABORT of a bound sector whose start beat still waits for a slot, then the tag and the input in use again."""

    async def body(self):
        sectors = [self.stim.sector(tag) for tag in FILL_TAGS]
        waiting = self.stim.sector(WAITING_TAG, code=self.code, label="aborted while its start beat waits")
        later = [self.stim.sector(WAITING_TAG, code=self.code), self.stim.sector(LATER_TAG)]
        later[0].gate = Event()
        jobs = [(tag, False, False, A) for tag in FILL_TAGS] + [(WAITING_TAG, False, False, self.code),
                                                                (LATER_TAG, False, False, A)]
        sender = await self.start_waiting(jobs, sectors + [waiting] + later)

        await self.late_write(waiting, tlm.ABORT, WAITING_TAG)
        await self.open_output()

        # one status-only ABORTED packet with the job's code
        await self.wait_for(lambda: self.packets_of(WAITING_TAG))
        packets = self.packets_of(WAITING_TAG)
        _, last, user, beats = packets[0]
        fields = tlm.tuser_fields(user)
        self.expect(beats == 1 and fields["status"] == ABORTED and fields["status_only"]
                    and fields["code"] == self.code,
                    f"tag {WAITING_TAG} left as {beats} beats with TUSER 0x{user:09X}, expected one status-only "
                    f"ABORTED beat with CODE {self.code}")

        # the tag is free once the packet has left
        await self.until(last + tlm.TAG_FREE_DELAY)
        await self.push(WAITING_TAG, expect=True, code=self.code)

        # the waiting sector counts as bound, and its later beats are discarded
        await self.wait_for(lambda: waiting.last_cycle is not None, step=16)
        await self.wait_for(lambda: all(self.left_cycle(tag) is not None for tag in FILL_TAGS), step=16)
        sectors_counted = await self.counter("SECTORS")
        aborted = await self.counter("ABORTED")
        self.expect(sectors_counted == len(FILL_TAGS) + 1 and aborted == 1,
                    f"SECTORS {sectors_counted} and ABORTED {aborted} after the abort of the waiting sector, "
                    f"expected {len(FILL_TAGS) + 1} and 1")

        later[0].gate.set()
        await sender
        await self.quiesce()
        self.expect(len(self.packets_of(WAITING_TAG)) == 2, f"{len(self.packets_of(WAITING_TAG))} packets of tag "
                                                            f"{WAITING_TAG}, expected the ABORTED one and one more")
        self.expect_packet(WAITING_TAG, self.code, tlm.OUT_BEATS_OF[self.code])
        self.expect_packet(LATER_TAG, A, tlm.OUT_BEATS_OF[A])
        self.expect_sector_packets(FILL_TAGS, A)


@pyuvm.test()
class AbortWaitingStart(AbortWaitingTest):
    """ABORT of a JOB_PUSH_B sector 200 cycles after its start beat was taken, while the beat waits for a slot."""


@pyuvm.test()
class AbortWaitingStartCodeA(AbortWaitingTest):
    """As AbortWaitingStart with a JOB_PUSH job."""

    code = A


@pyuvm.test()
class EarlyPushWaitingStart(WaitingStartTest):
    """A push 16 cycles or more before a start beat that then waits for a slot binds the sector."""

    async def body(self):
        sectors = [self.stim.sector(tag) for tag in FILL_TAGS]
        waiting = self.stim.sector(WAITING_TAG, code=self.code)
        self.require(self.model_result(waiting, code=self.code).status == GOOD,
                     f"the sector of tag {WAITING_TAG} does not decode")
        self.env.output.sink.ready_probability = 0.0
        await self.set_params(self.stim.params)
        await self.run_coded([(tag, False, False, A) for tag in FILL_TAGS], FULL)
        sender = self.start_send(sectors + [waiting])

        # the start beat follows the sixth sector at once, because only then may it wait in the input buffer
        await self.wait_for(lambda: sectors[-1].accepted >= tlm.SECTOR_BEATS - EARLY_BEATS, step=4)
        push = await self.push(WAITING_TAG, expect=True, code=self.code)
        await self.wait_for(lambda: sectors[-1].last_cycle is not None)
        await self.cycles(4)
        self.start_taken(waiting)
        self.logger.info(f"push of tag {WAITING_TAG} ended at cycle {push.cycle}, its start beat taken at cycle "
                         f"{waiting.first_cycle}")
        self.require(waiting.first_cycle - push.cycle >= tlm.PUSH_SETUP,
                     f"start beat at cycle {waiting.first_cycle}, push at cycle {push.cycle}")
        await self.until(waiting.first_cycle + 2 * LATE)
        self.require(waiting.accepted <= 2, f"{waiting.accepted} beats of tag {WAITING_TAG} taken with the output "
                                            f"closed, expected the start beat to wait")
        self.env.output.sink.ready_probability = 1.0
        await sender
        await self.quiesce()
        unknown = await self.counter("UNKNOWN")
        self.expect(unknown == 0, f"UNKNOWN {unknown}, expected the waiting sector bound to its job")
        self.expect_packet(WAITING_TAG, self.code, tlm.OUT_BEATS_OF[self.code])
        self.expect_sector_packets(FILL_TAGS, A)


@pyuvm.test()
class ResetReadyEdge(CodeTest):
    """pready rises one edge after the block leaves reset; a push set up by then has no effect."""

    async def reset_with_push(self, tag, setup):
        """Reset with a JOB_PUSH whose setup phase ends on the given edge, 0 being the one that leaves reset."""
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            self.check_reset_outputs("in reset")
        dut.rst_n.value = 1

        # edge -1 is the first to sample rst_n high
        task = None
        for edge in range(-1, max(setup, 0) + 1):
            if edge == setup:
                task = cocotb.start_soon(self.apb.access(tlm.JOB_PUSH, True, tag, gap=0))
            await RisingEdge(dut.clk)
            if edge <= 0:
                self.check_reset_outputs("before the second edge after reset")
            if edge == 0:
                leave = cycle_now()
                self.model.left_reset(leave)
        item = await task
        self.require(item.cycle - item.waits - 1 == leave + setup,
                     f"push of tag {tag} set up on cycle {item.cycle - item.waits - 1}, expected {leave + setup}")
        return leave, item

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        for tag, setup in ((40, -1), (41, 0), (42, 1)):
            leave, item = await self.reset_with_push(tag, setup)
            self.logger.info(f"push of tag {tag} set up on edge {setup} after leaving reset at cycle {leave}: "
                             f"{item}, {item.waits} wait states, completed at cycle {item.cycle}")
            if setup <= 0:
                self.expect(item.slverr == 1 and item.cycle == leave + 2 and item.waits == 1 - setup,
                            f"push of tag {tag} set up on the edge at cycle {leave + setup}, the block left reset at "
                            f"cycle {leave}, completed at cycle {item.cycle} after {item.waits} wait states with PSLVERR "
                            f"{item.slverr}, expected PSLVERR at cycle {leave + 2}, pready rising one edge after "
                            f"the block")
            else:
                self.expect(item.slverr == 0 and item.cycle == leave + 2 and item.waits == 0,
                            f"push of tag {tag} set up in the first cycle after the block left reset at cycle "
                            f"{leave} completed at cycle {item.cycle} after {item.waits} wait states with PSLVERR "
                            f"{item.slverr}, expected no PSLVERR at cycle {leave + 2}")

            # a push without effect leaves its tag free, a normal one queues it
            status = await self.read(tlm.STATUS)
            queued = status.rdata & 0x1F
            self.expect(queued == int(setup > 0), f"STATUS 0x{status.rdata:08X} after the push of tag {tag}, "
                                                  f"expected {int(setup > 0)} queued jobs")
            await self.push(tag, expect=setup <= 0)

        await self.set_params(self.stim.params)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(42)])
        await self.quiesce()
        self.expect_packet(42, A, tlm.OUT_BEATS_OF[A])
