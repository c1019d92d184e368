import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from encoder import SHORT
from mtmodel import tlm
from mtmodel.sector import ABORTED, FAILED, GOOD, MISCORRECTED as MISCORRECTED_STATUS, run_sector
from stimulus import MISCORRECTED, NOISE
from stream import FULL
from test_top import ALL_SLOTS, NUM_SLOTS, PUSH_LEAD, EncoderTest
from timing import cycle_now

# named bits of STATUS
STATUS_FIELDS = 0x013F3F1F


# counters of rebuilt packets, which only the outer code's tests drive
REBUILD_COUNTERS = ("RECOVERED", "RECOVERY_MISMATCH")

class RuleTest(EncoderTest):
    def start_irq_log(self):
        """Keeps the irq pin as sampled on every edge, so a value is the one driven after the edge before."""
        self.irq_log = {}
        cocotb.start_soon(self.log_irq())

    async def log_irq(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.irq_log[cycle_now()] = int(self.dut.irq.value)

    async def irq_rise(self, after, limit=2000):
        """Edge on which irq rose, the first after cycle after."""
        for _ in range(limit):
            rises = [cycle for cycle, value in self.irq_log.items()
                     if cycle > after + 1 and value and not self.irq_log.get(cycle - 1, 1)]
            if rises:
                return min(rises) - 1
            await self.cycles(1)
        self.expect(False, f"irq did not rise within {limit} cycles after cycle {after}")
        return None

    async def expect_irq_status(self, bits, absent, when):
        """IRQ_STATUS with the block idle, against the model and against the bits the rule names."""
        await self.quiesce()
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(item.rdata & bits == bits and not item.rdata & absent,
                    f"IRQ_STATUS 0x{item.rdata:02X} {when}, expected 0x{bits:02X} set and 0x{absent:02X} clear")
        return item

    async def clear_irq_status(self):
        await self.quiesce()
        return await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)

    def expect_consecutive(self, first, second, what):
        self.expect(second.cycle == first.cycle + 2 and not second.waits,
                    f"{what}: accesses ended at cycles {first.cycle} and {second.cycle}, not consecutive")

    async def hold_noise_sectors(self, tags, push_data=0):
        """Noise sectors under caps of one, held in their slots after they fail."""
        fast = self.stim.fast_fail_params()
        sectors = [self.stim.sector(tag, NOISE) for tag in tags]
        for sector in sectors:
            result = self.model_result(sector, fast)
            self.require(result.status == FAILED, f"noise sector {sector.tag} {result.status_name}")
        await self.set_params(fast)
        await self.set_recovery_params(fast)
        self.source.pacing = FULL
        for tag in tags:
            item = await self.write(tlm.JOB_PUSH, tag | 1 << 9 | push_data)
            self.expect(not item.slverr, f"push of tag {tag} with data 0x{tag | 1 << 9 | push_data:08X} rejected")
        await self.cycles(PUSH_LEAD)
        await self.send(sectors)
        await self.quiesce()


@pyuvm.test()
class EwResetValues(RuleTest):
    """EW0, EW1 and EW_CTRL read zero after reset, also after they were written with ones."""

    async def body(self):
        registers = (tlm.EW0, tlm.EW1, tlm.EW_CTRL)
        for addr in registers:
            item = await self.read(addr)
            self.expect(item.rdata == 0, f"register 0x{addr:03X} 0x{item.rdata:08X} after reset, expected 0")
        for addr in registers:
            await self.write(addr, tlm.MASK32)
            await self.read(addr)
        await self.reset()
        for addr in registers:
            item = await self.read(addr)
            self.expect(item.rdata == 0, f"register 0x{addr:03X} 0x{item.rdata:08X} after a reset that followed "
                                         f"writes of ones, expected 0")


@pyuvm.test()
class IrqEdge(RuleTest):
    """irq changes on the edge that changes IRQ_STATUS or IRQ_ENABLE, whether an access or traffic changes them."""

    rounds = 8

    async def write_edge(self, addr, data, when):
        before = int(self.model.irq_expected())
        item = await self.write(addr, data)
        await self.cycles(2)
        after = int(self.model.irq_expected())
        seen = (self.irq_log.get(item.cycle), self.irq_log.get(item.cycle + 1))
        self.expect(seen == (before, after), f"irq {seen[0]} then {seen[1]} around the edge at cycle {item.cycle} "
                                             f"that ends {when}, expected {before} then {after}")
        return item

    async def poll(self, bit, phase, limit, after=4):
        """Reads IRQ_STATUS back to back until a few reads after bit shows."""
        items = []
        await self.cycles(phase)
        for _ in range(limit):
            items.append(await self.read(tlm.IRQ_STATUS, gap=0))
            if sum(1 for item in items if item.rdata & bit) > after:
                break
        return items

    def check_reads(self, items, bit, start, name):
        """irq in the cycle before a read is decided against the bits that the read returns."""
        for item in items:
            decided = item.cycle - 1
            seen = self.irq_log.get(decided)
            self.expect(seen == int(item.rdata != 0),
                        f"{name}: IRQ_STATUS read decided on the edge at cycle {decided} returned "
                        f"0x{item.rdata:02X} with every bit enabled, irq was {seen} in the cycle before")
        shown = [index for index, item in enumerate(items) if item.rdata & bit]
        self.expect(bool(shown), f"{name}: IRQ_STATUS never showed bit 0x{bit:02X}")
        rises = [cycle - 1 for cycle, value in self.irq_log.items()
                 if cycle > start + 1 and value and not self.irq_log.get(cycle - 1, 1)]
        # only a bit set between two reads tells the edge apart
        if not shown or not shown[0] or not rises:
            return None
        return items[shown[0]].cycle - 1 - min(rises)

    async def later(self, delay, action):
        await self.cycles(delay)
        await action()

    async def open_output(self):
        self.env.output.sink.ready_probability = 1.0

    async def cause(self, name, index):
        """Starts a cause that sets its bit some cycles later, while IRQ_STATUS is read."""
        if name == "record":
            # the ABORTED packet waits at a closed output, which opens while the reads run
            tag = 40 + index
            self.env.output.sink.ready_probability = 0.0
            await self.cycles(32)
            await self.push(tag, expect=True)
            await self.abort(tag, gap=0)
            return cocotb.start_soon(self.later(4 + index % 3, self.open_output))
        if name == "unknown tag":
            sector = self.stim.sector(60 + index, beats=8, label="unknown")
            return cocotb.start_soon(self.later(4, lambda: self.send([sector])))
        return cocotb.start_soon(self.encode([self.payload(SHORT)]))

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL
        self.start_irq_log()
        await self.cycles(4)

        # accesses that change IRQ_STATUS or IRQ_ENABLE act on the edge that ends them
        await self.write_edge(tlm.ABORT, 250, "an ABORT of a free tag with nothing enabled")
        await self.write_edge(tlm.IRQ_ENABLE, tlm.IRQ_ABORT_UNKNOWN, "the write enabling ABORT_UNKNOWN")
        await self.write_edge(tlm.IRQ_ENABLE, 0, "the write disabling ABORT_UNKNOWN")
        await self.write_edge(tlm.IRQ_ENABLE, tlm.IRQ_MASK, "the write enabling every bit")
        await self.write_edge(tlm.IRQ_STATUS, tlm.IRQ_ABORT_UNKNOWN, "the write clearing ABORT_UNKNOWN")
        await self.write_edge(tlm.ABORT, 251, "an ABORT of a free tag with every bit enabled")
        await self.write_edge(tlm.IRQ_STATUS, 0, "a write of zero to IRQ_STATUS")
        await self.write_edge(tlm.IRQ_STATUS, tlm.IRQ_MASK, "the write clearing every bit")
        await self.push(5, expect=True)
        await self.write_edge(tlm.JOB_PUSH, 5, "a rejected push")
        await self.write_edge(tlm.IRQ_ENABLE, tlm.IRQ_MASK & ~tlm.IRQ_JOB_REJECT, "the write disabling JOB_REJECT")
        await self.write_edge(tlm.IRQ_ENABLE, tlm.IRQ_MASK, "the write enabling JOB_REJECT")
        await self.write_edge(tlm.IRQ_STATUS, tlm.IRQ_JOB_REJECT, "the write clearing JOB_REJECT")
        await self.abort_queued([5])
        await self.write(tlm.TAG_UNRESERVE, 5)
        await self.write(tlm.REC_POP, 0)

        # bits set by traffic, read every other cycle at both phases
        offsets = {}
        # until the first read that shows the bit has come at both phases, within a number of rounds
        causes = [("record", tlm.IRQ_RECORD, 60)] * self.rounds + [("unknown tag", tlm.IRQ_UNKNOWN_TAG, 200)] * 6 \
            + [("short payload", tlm.IRQ_ENC_ERROR, 3000)] * 8
        for index, (name, bit, limit) in enumerate(causes):
            if {1, 2} <= offsets.get(name, set()):
                continue
            start = (await self.clear_irq_status()).cycle
            await self.cycles(2)
            task = await self.cause(name, index)
            items = await self.poll(bit, index % 2, limit)
            if task is not None:
                await task
            offset = self.check_reads(items, bit, start, name)
            offsets.setdefault(name, set()).add(offset)
            await self.expect_irq_status(bit, 0, f"after {name}")
            if name == "record":
                await self.write(tlm.TAG_UNRESERVE, 40 + index)
                await self.write(tlm.REC_POP, 0)

        # the first read that showed the bit was decided one and two edges after irq rose
        self.logger.info(f"first read showing the bit minus the edge irq rose on: {offsets}")
        for name, seen in offsets.items():
            self.require({1, 2} <= seen, f"{name}: first reads showing the bit at {seen} edges after irq rose, "
                                         f"expected both 1 and 2")
        self.expect(all(seen - {None} <= {1, 2} for seen in offsets.values()),
                    f"irq and IRQ_STATUS reads disagree: {offsets}")
        await self.write(tlm.IRQ_ENABLE, 0)


@pyuvm.test()
class AbortReserved(RuleTest):
    """ABORT of a tag reserved by a queued abort, before and after its ABORTED packet left."""

    async def body(self):
        await self.setup_channel()
        self.source.pacing = FULL
        tag = 30

        # the ABORTED packet still waits at a closed output
        self.env.output.sink.ready_probability = 0.0
        await self.cycles(32)
        await self.push(tag, expect=True)
        await self.abort(tag)
        await self.cycles(16)
        self.require(self.left_cycle(tag) is None, "the ABORTED packet left before the second abort")
        await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
        await self.abort(tag)
        await self.push(tag, expect=False)
        self.env.output.sink.ready_probability = 1.0
        await self.expect_irq_status(tlm.IRQ_ABORT_UNKNOWN | tlm.IRQ_JOB_REJECT | tlm.IRQ_RECORD, 0,
                                     "after an ABORT of a reserved tag whose packet had not left")

        # the packet has left
        await self.clear_irq_status()
        await self.abort(tag)
        await self.push(tag, expect=False)
        await self.expect_irq_status(tlm.IRQ_ABORT_UNKNOWN | tlm.IRQ_JOB_REJECT, tlm.IRQ_RECORD,
                                     "after an ABORT of a reserved tag whose packet had left")

        # the reservation still ends with a sector of the tag, which counts as no unknown tag
        await self.clear_irq_status()
        await self.send([self.stim.sector(tag)])
        await self.expect_irq_status(0, tlm.IRQ_UNKNOWN_TAG | tlm.IRQ_RECORD, "after the sector of the reserved tag")
        await self.push(tag, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(tag)])
        await self.quiesce()

        # and with TAG_UNRESERVE
        other = 31
        await self.push(other, expect=True)
        await self.abort_queued([other])
        await self.abort(other)
        await self.push(other, expect=False)
        await self.write(tlm.TAG_UNRESERVE, other)
        await self.push(other, expect=True)
        await self.abort_queued([other])
        await self.write(tlm.TAG_UNRESERVE, other)


@pyuvm.test()
class ZeroCapReadBack(RuleTest):
    """Cap fields written as zero read back as zero from the staging and the active sets."""

    cases = ((0, 0, 0), (0, 40, 10), (6, 0, 10), (6, 40, 0))

    async def body(self):
        index = 7
        for caps in self.cases:
            for bank, base in enumerate((tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY)):
                value = self.stim.capped_params(*caps).to_regs()[index] | bank
                await self.write(base + 4 * index, value)
                item = await self.read(base + 4 * index)
                self.expect(item.rdata == value, f"staging DEC_CTRL 0x{item.rdata:08X} with caps {caps}, "
                                                 f"expected 0x{value:08X}")
            await self.write(tlm.APPLY, 3)
            for bank, base in enumerate((tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY)):
                value = self.stim.capped_params(*caps).to_regs()[index] | bank
                item = await self.read(base + 4 * index)
                self.expect(item.rdata == value, f"active DEC_CTRL 0x{item.rdata:08X} with caps {caps}, "
                                                 f"expected 0x{value:08X}")


@pyuvm.test()
class WindowReversed(RuleTest):
    """Erasure windows whose first sample is after their last are empty, seen in a recovery at caps of one."""

    asperity = 20000
    windows = ((20999, 20000), (20500, 20499))

    async def body(self):
        fast = self.stim.fast_fail_params()
        sector = self.stim.asperity_sector(66, self.asperity)
        samples, erased = tlm.unpack_beats(sector.data, sector.flags)

        def outcome(windows):
            result = run_sector(samples, erased, fast, erasure_windows=windows, keep_debug=False)
            return result.status, result.passes, result.iterations, result.unsat, result.dataword

        expected = outcome(self.windows)
        self.require(expected[0] == FAILED, "the recovery does not fail at caps of one")
        self.require(expected == outcome(()), "the model does not read the reversed windows as empty")
        readings = {"swapped bounds": [(last, first) for first, last in self.windows],
                    "wrapped": [(self.windows[0][0], tlm.SECTOR_BEATS * tlm.SAMPLES_PER_BEAT - 1),
                                (0, self.windows[0][1])]}
        for name, windows in readings.items():
            self.require(outcome(windows) != expected, f"the windows read as {name} give the same result")

        await self.set_params(fast)
        await self.set_recovery_params(fast)
        await self.run_jobs([(66, False, True)], FULL)
        await self.send([sector])
        await self.quiesce()
        for index, (first, last) in enumerate(self.windows):
            await self.set_window(index, first, last)
        await self.write(tlm.EW_CTRL, 3)
        await self.recover(66, 67, expect=True)
        await self.quiesce()
        item = await self.write(tlm.RELEASE, 67)
        self.expect(not item.slverr, "RELEASE of the failed recovery job rejected")


@pyuvm.test()
class UnlistedFields(RuleTest):
    """Bits that no field names read zero with every field at its largest value, and writes to them do nothing."""

    def readable(self, addr):
        if tlm.STAGING_NORMAL <= addr < tlm.APPLY:
            return tlm.PARAM_MASKS[(addr & 0x1F) // 4]
        return {tlm.IRQ_ENABLE: tlm.IRQ_MASK, tlm.EW_CTRL: 3}.get(addr, tlm.MASK32)

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        noise = 0xFFFF0000

        # writable registers written with ones
        writable = [base + 4 * index for base in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY) for index in range(8)]
        writable += [tlm.IRQ_ENABLE, tlm.EW0, tlm.EW1, tlm.EW_CTRL]
        for addr in writable:
            await self.write(addr, tlm.MASK32)
            item = await self.read(addr)
            self.expect(item.rdata == self.readable(addr), f"register 0x{addr:03X} 0x{item.rdata:08X} after a write "
                                                           f"of ones, expected 0x{self.readable(addr):08X}")
        await self.write(tlm.APPLY, tlm.MASK32)
        for base in (tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY):
            for index in range(8):
                item = await self.read(base + 4 * index)
                self.expect(item.rdata == tlm.PARAM_MASKS[index], f"active register 0x{base + 4 * index:03X} "
                                                                  f"0x{item.rdata:08X} after APPLY of ones")
        await self.write(tlm.IRQ_ENABLE, 0)
        await self.write(tlm.EW_CTRL, 0)

        # six held slots, then a full queue, all pushed with unlisted bits set
        held = list(range(1, 1 + NUM_SLOTS))
        queued = list(range(10, 10 + tlm.QUEUE_DEPTH))
        await self.hold_noise_sectors(held, noise)
        for tag in queued:
            item = await self.write(tlm.JOB_PUSH, tag | noise | 0xFC00)
            self.expect(not item.slverr, f"push of tag {tag} with unlisted bits rejected")
        await self.abort(200 | noise)
        await self.quiesce()

        # every field at its largest value
        item = await self.read(tlm.STATUS)
        expected = tlm.QUEUE_DEPTH | ALL_SLOTS << 8 | ALL_SLOTS << 16 | 1 << 24
        self.expect(item.rdata == expected, f"STATUS 0x{item.rdata:08X} with six held slots, a full queue and "
                                            f"records, expected 0x{expected:08X}")
        self.expect(not item.rdata & ~STATUS_FIELDS, f"STATUS 0x{item.rdata:08X} has unlisted bits set")
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(not item.rdata & ~tlm.IRQ_MASK, f"IRQ_STATUS 0x{item.rdata:08X} has unlisted bits set")
        await self.write(tlm.IRQ_STATUS, ~tlm.IRQ_MASK & tlm.MASK32)
        for addr in (tlm.REC0, tlm.REC1, tlm.ID):
            await self.read(addr)
        for index in range(len(tlm.COUNTER_NAMES)):
            await self.read(tlm.COUNTERS + 4 * index)

        # commands with unlisted bits set act on their fields only
        await self.write(tlm.REC_POP, tlm.MASK32)
        await self.write(tlm.RECOVER, held[0] | 40 << 8 | noise)
        item = await self.write(tlm.RELEASE, held[1] | noise | 0xFF00)
        self.expect(not item.slverr, f"RELEASE of held tag {held[1]} with unlisted bits rejected")
        await self.quiesce()
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata >> 16 & ALL_SLOTS != ALL_SLOTS, f"STATUS 0x{item.rdata:08X} after a RELEASE")
        for tag in queued:
            await self.abort(tag | noise)
        await self.quiesce()
        for tag in queued:
            await self.write(tlm.TAG_UNRESERVE, tag | noise | 0x100)
            await self.push(tag, expect=True)
        for tag in held[2:] + [40]:
            await self.write(tlm.RELEASE, tag)
        await self.abort_queued(queued)
        for tag in queued:
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class RecoverApplyMeet(RuleTest):
    """RECOVER and APPLY of the recovery set in consecutive accesses, in both orders."""

    async def recover_now(self, held, new, first):
        """RECOVER right after or right before APPLY of the recovery set."""
        if first == "apply":
            apply = await self.write(tlm.APPLY, 2)
            recover = await self.write(tlm.RECOVER, held | new << 8, gap=0)
            self.expect_consecutive(apply, recover, "APPLY then RECOVER")
        else:
            recover = await self.write(tlm.RECOVER, held | new << 8)
            apply = await self.write(tlm.APPLY, 2, gap=0)
            self.expect_consecutive(recover, apply, "RECOVER then APPLY")
        self.expect(not recover.slverr, f"RECOVER of tag {held} as {new} rejected")

    async def stage_recovery(self, params):
        for index, value in enumerate(params.to_regs()):
            await self.write(tlm.STAGING_RECOVERY + 4 * index, value)

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        fast = self.stim.fast_fail_params()
        retry = self.stim.capped_params(3, 12, 6)
        sector = self.stim.asperity_sector(80, 20000)
        results = [self.model_result(sector, params) for params in (fast, retry)]
        self.require([result.status for result in results] == [FAILED, FAILED],
                     f"outcomes {[result.status_name for result in results]}, expected FAILED twice")
        self.require(len({(result.passes, result.iterations, result.unsat) for result in results}) == 2,
                     "the two recovery sets give the same counts")

        await self.set_params(fast)
        await self.set_recovery_params(fast)
        await self.write(tlm.EW_CTRL, 0)
        await self.run_jobs([(80, False, True)], FULL)
        await self.send([sector])
        await self.quiesce()

        # APPLY after RECOVER, so the job keeps the caps of one
        await self.stage_recovery(retry)
        await self.recover_now(80, 81, "recover")
        await self.quiesce()

        # APPLY before RECOVER, so the job takes the caps of one that replace the retry set
        await self.stage_recovery(fast)
        await self.recover_now(81, 82, "apply")
        await self.quiesce()
        item = await self.write(tlm.RELEASE, 82)
        self.expect(not item.slverr, "RELEASE of the failed recovery job rejected")


@pyuvm.test()
class AbortHeldMeet(RuleTest):
    """RECOVER or RELEASE and ABORT of the same held tag in consecutive accesses, in both orders."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        tags = (84, 85, 86, 87)
        await self.hold_noise_sectors(tags)
        cases = ((84, "recover", 88), (85, "abort", 89), (86, "release", None), (87, "abort", None))
        for tag, first, new in cases:
            await self.clear_irq_status()
            command = ((tlm.RECOVER, tag | new << 8, f"RECOVER of {tag} as {new}") if new is not None
                       else (tlm.RELEASE, tag, f"RELEASE of {tag}"))
            if first == "abort":
                abort = await self.abort(tag)
                other = await self.write(command[0], command[1], gap=0)
                self.expect_consecutive(abort, other, f"ABORT then {command[2]}")
                self.expect(other.slverr, f"{command[2]} after ABORT of the held tag accepted")
                await self.expect_irq_status(0, tlm.IRQ_ABORT_UNKNOWN, f"after ABORT then {command[2]}")
            else:
                other = await self.write(command[0], command[1])
                abort = await self.write(tlm.ABORT, tag, gap=0)
                self.expect_consecutive(other, abort, f"{command[2]} then ABORT")
                self.expect(not other.slverr, f"{command[2]} rejected")
                await self.expect_irq_status(tlm.IRQ_ABORT_UNKNOWN, 0, f"after {command[2]} then ABORT")

        # the recovery job is held again, and every other tag is free
        await self.quiesce()
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata >> 16 & ALL_SLOTS != 0 and bin(item.rdata >> 16 & ALL_SLOTS).count("1") == 1,
                    f"STATUS 0x{item.rdata:08X}, expected recovery job 88 alone held")
        item = await self.write(tlm.RELEASE, 88)
        self.expect(not item.slverr, "RELEASE of the failed recovery job rejected")
        free = list(tags) + [89]
        for tag in free:
            await self.push(tag, expect=True)
        await self.abort_queued(free)
        for tag in free:
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class RecordFullPopMeet(RuleTest):
    """REC_POP swept across the push of a record into a full record FIFO, with the push edge seen on irq."""

    # REC_POP edge minus record push edge that must be covered
    lags = range(-2, 3)

    async def slotless(self, tag, pop_delay=None):
        """A slotless ABORTED packet, its record push timed on irq, with a REC_POP pop_delay cycles after the abort."""
        start = (await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)).cycle
        await self.push(tag, expect=True)
        abort = await self.abort(tag, gap=0)
        pop = None
        if pop_delay is not None:
            await self.cycles(pop_delay)
            pop = await self.write(tlm.REC_POP, 0, gap=0)
        edge = await self.irq_rise(start)
        if edge is not None:
            self.env.scoreboard.report(self.model.record_pushed(edge))
            self.latency = edge - abort.cycle
        await self.quiesce()
        await self.write(tlm.TAG_UNRESERVE, tag)
        return pop, edge

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.latency = 0
        self.model.time_records()
        self.start_irq_log()
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_RECORD)
        for tag in range(100, 100 + tlm.RECORD_DEPTH):
            await self.slotless(tag)

        # each REC_POP is aimed at a lag from the latency of the last abort, which may vary
        outcomes = {}
        for round_ in range(4 * len(self.lags)):
            missing = [lag for lag in self.lags if lag not in outcomes]
            if not missing:
                break
            delay = max(0, self.latency + missing[round_ % len(missing)] - 2)
            drops = self.model.counters["RECORD_DROPS"][0]
            pop, edge = await self.slotless(130, delay)
            if edge is None:
                break
            lag = pop.cycle - edge
            dropped = self.model.counters["RECORD_DROPS"][0] - drops
            outcomes.setdefault(lag, set()).add(dropped)
            self.expect(dropped == int(lag > 0), f"REC_POP {lag} edges after the record push into a full FIFO: "
                                                 f"the model dropped {dropped} records")

            # the model's records, drops and IRQ_STATUS against the registers
            for addr in (tlm.REC0, tlm.REC1, tlm.STATUS, tlm.IRQ_STATUS,
                         tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("RECORD_DROPS")):
                await self.read(addr)
            if len(self.model.records) < tlm.RECORD_DEPTH:
                await self.slotless(131)

        self.logger.info(f"records dropped by REC_POP edge minus push edge: {outcomes}")
        missing = sorted(set(self.lags) - set(outcomes))
        self.require(not missing, f"REC_POP never {missing} edges after the record push")
        await self.write(tlm.IRQ_ENABLE, 0)


@pyuvm.test()
class CounterWrap(RuleTest):
    """Every counter started at 0xFFFFFFFF, by writing its register in the simulator, and counted past the wrap."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        self.source.pacing = FULL
        fast = self.stim.fast_fail_params()
        good = self.stim.sector(150)
        miscorrected = self.stim.sector(151, MISCORRECTED)
        noise = self.stim.sector(154, NOISE)
        statuses = [self.model_result(good).status, self.model_result(miscorrected).status,
                    self.model_result(noise, fast).status]
        self.require(statuses == [GOOD, MISCORRECTED_STATUS, FAILED], f"statuses {statuses}")

        # the simulator writes the counter registers, and the model takes the same values
        registers = self.dut.u_reg.u_rec.counter_q
        for index, name in enumerate(tlm.COUNTER_NAMES):
            registers[index].value = tlm.MASK32
        await self.cycles(2)
        for name in tlm.COUNTER_NAMES:
            self.model.preset_counter(name, tlm.MASK32)
        await self.quiesce()
        for index, name in enumerate(tlm.COUNTER_NAMES):
            item = await self.read(tlm.COUNTERS + 4 * index)
            self.expect(item.rdata == tlm.MASK32, f"counter {name} 0x{item.rdata:08X} after the simulator wrote "
                                                  f"0xFFFFFFFF")

        # a full record FIFO, then one sector of every status, an unknown tag and a short sector
        aborted = list(range(160, 160 + tlm.RECORD_DEPTH))
        for tag in aborted:
            await self.push(tag, expect=True)
        await self.abort_queued(aborted)
        await self.run_jobs([(150, False, False), (151, False, False), (152, False, False)], FULL)
        await self.send([good, miscorrected, self.stim.sector(152, beats=100),
                         self.stim.sector(153, beats=8, label="unknown")])
        await self.quiesce()
        await self.set_params(fast)
        await self.run_jobs([(154, False, False)], FULL)
        await self.send([noise])
        await self.quiesce()

        # the rebuild counters wrap in OecCounterWrap, and here they must keep their value
        for index, name in enumerate(tlm.COUNTER_NAMES):
            low = self.model.counters[name][0]
            if name not in REBUILD_COUNTERS:
                self.require(low > tlm.MASK32, f"counter {name} did not pass its wrap in the model")
            item = await self.read(tlm.COUNTERS + 4 * index)
            self.expect(item.rdata == low & tlm.MASK32, f"counter {name} 0x{item.rdata:08X}, expected "
                                                        f"0x{low & tlm.MASK32:08X}")
        await self.read(tlm.IRQ_STATUS)
        for tag in aborted:
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class AbortTwice(RuleTest):
    """A second ABORT of an aborted sector, on the next access, while the kill is in flight and after the packet left."""

    tag = 90
    # beats taken before an abort that meets the sector arriving
    arriving_beats = 1000
    # cycles after the last beat, with the sector in the detector or the decoder
    decoding_delay = 100
    # cycles between the two ABORTs while the output is held
    held_gap = 200
    # beats of the data packet taken before an abort that meets it in progress
    packet_beats = 8
    # a sector whose packet is held at the output ahead of the aborted one
    blocker_tag = 91
    # cycles after the last beat by which the sector has long finished decoding; it needs about 3,800
    decoded_delay = 8000

    def log_abort_unknown(self):
        """Keeps the model's ABORT_UNKNOWN after every access, by the edge that ended the access."""
        self.unknown_after = {}
        scoreboard = self.env.scoreboard
        check = scoreboard.apb_in.target

        def logged(item):
            check(item)
            self.unknown_after[item.cycle] = int(bool(self.model.irq_status & tlm.IRQ_ABORT_UNKNOWN))

        scoreboard.apb_in.target = logged

    def ready(self, value):
        # the sink at probability one never drives m_axis_tready, so the test does
        self.dut.m_axis_tready.value = int(value)

    def bound(self):
        sectors = [sector for sector in self.model.sectors if sector.tag == self.tag]
        return sectors[-1] if sectors else None

    async def read_counters(self):
        values = {}
        for index, name in enumerate(tlm.COUNTER_NAMES):
            values[name] = (await self.read(tlm.COUNTERS + 4 * index)).rdata
        return values

    async def begin(self, name):
        """Reads the counters with the block idle, then pushes the tag again."""
        await self.quiesce()
        self.counts = await self.read_counters()
        self.model_counts = {counter: self.model.counters[counter][0] for counter in tlm.COUNTER_NAMES}
        self.cleared = await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
        self.expect(self.model.tag_in_use(self.tag, cycle_now()) is False,
                    f"{name}: the model holds tag {self.tag} in use before it is pushed again")
        await self.push(self.tag, expect=True)
        await self.cycles(PUSH_LEAD)
        self.first_packet = len(self.env.scoreboard.packets)
        self.logger.info(f"case {name}")
        return self.stim.sector(self.tag, label=name)

    async def arriving(self, sector):
        await self.wait_for(lambda: sector.accepted >= self.arriving_beats)

    async def decoding(self, sector):
        await self.wait_for(lambda: sector.last_cycle is not None)
        await self.cycles(self.decoding_delay)

    def check_irq(self, name, first, second):
        """irq with ABORT_UNKNOWN alone enabled, against the model, and the model against the rule."""
        clear = self.unknown_after.get(self.cleared.cycle)
        after_first = self.unknown_after.get(first.cycle)
        after_second = self.unknown_after.get(second.cycle)
        self.expect((clear, after_first, after_second) == (0, 0, 1),
                    f"{name}: the model's ABORT_UNKNOWN is {clear} after the clear, {after_first} after the first "
                    f"ABORT and {after_second} after the second, expected 0, 0 and 1")
        expected = {first.cycle: clear}
        expected.update({cycle: after_first for cycle in range(first.cycle + 1, second.cycle + 1)})
        expected[second.cycle + 1] = after_second
        wrong = [(cycle, self.irq_log.get(cycle), value) for cycle, value in sorted(expected.items())
                 if self.irq_log.get(cycle) != value]
        self.expect(not wrong, f"{name}: ABORTs end at cycles {first.cycle} and {second.cycle}, irq (cycle, seen, "
                               f"expected) {wrong[:4]}")

    async def end(self, name, first, second, others=None):
        """The tag left once as ABORTED, and irq, IRQ_STATUS, counters and records follow the model.

        others gives the counts of the packets of other tags in the case.
        """
        others = others or {}
        await self.quiesce()
        self.check_irq(name, first, second)
        packets = [packet for packet in self.env.scoreboard.packets[self.first_packet:] if packet[2] & 0xFF == self.tag]
        statuses = [tlm.tuser_fields(user)["status"] for _, _, user, _ in packets]
        self.expect(statuses == [ABORTED], f"{name}: tag {self.tag} left with statuses {statuses}, expected one "
                                           f"ABORTED packet")
        self.logger.info(f"{name}: ABORTs at cycles {first.cycle} and {second.cycle}, packets (first cycle, last cycle, "
                         f"beats, last TUSER) {[(start, stop, beats, hex(user)) for start, stop, user, beats in packets]}")

        # the model compares whole registers while the block is idle
        self.require(self.model.quiescent, f"{name}: the model is not idle")
        await self.read(tlm.IRQ_STATUS)
        await self.read(tlm.STATUS)
        counts = await self.read_counters()
        for counter in tlm.COUNTER_NAMES:
            seen = (counts[counter] - self.counts[counter]) & tlm.MASK32
            modelled = self.model.counters[counter][0] - self.model_counts[counter]
            self.expect(seen == modelled, f"{name}: {counter} went up by {seen}, the model by {modelled}")
            if counter not in ("ITERATIONS", "PASSES"):
                rule = int(counter in ("SECTORS", "ABORTED")) + others.get(counter, 0)
                self.expect(modelled == rule, f"{name}: the model counts {modelled} in {counter}, expected {rule}")
        for _ in range(2 + sum(others.values())):
            item = await self.read(tlm.REC0)
            if not item.rdata >> 31:
                break
            await self.read(tlm.REC1)
            await self.write(tlm.REC_POP, 0)
        self.expect(not self.model.records, f"{name}: {len(self.model.records)} records left in the model")

    async def consecutive(self, name, wait):
        sector = await self.begin(name)
        sender = self.start_send([sector])
        await wait(sector)
        first = await self.abort(self.tag)
        second = await self.abort(self.tag, gap=0)
        self.expect_consecutive(first, second, name)
        self.require(self.bound().first_cycle is None, f"{name}: the packet started before the second ABORT")
        await sender
        await self.end(name, first, second)

    async def held(self, name, wait):
        """Both ABORTs while the output is held, so the ABORTED packet cannot leave between them."""
        sector = await self.begin(name)
        self.ready(0)
        sender = self.start_send([sector])
        await wait(sector)
        beats = self.env.output.monitor.beats
        first = await self.abort(self.tag)
        await self.cycles(self.held_gap)
        second = await self.abort(self.tag)
        self.require(self.env.output.monitor.beats == beats, f"{name}: a beat left before the second ABORT")
        if wait == self.arriving:
            self.require(sector.last_cycle is None, f"{name}: the sector ended before the second ABORT")
        self.ready(1)
        await sender
        await self.end(name, first, second)

    async def offered(self, name):
        """The data packet is offered and held at a closed output, then both ABORTs."""
        dut = self.dut
        sector = await self.begin(name)
        self.ready(0)
        await self.send([sector])

        def offered():
            if dut.m_axis_tvalid.value != 1:
                return False
            user = int(dut.m_axis_tuser.value)
            return user & 0xFF == self.tag and not tlm.tuser_fields(user)["status_only"]

        await self.wait_for(offered)
        self.logger.info(f"{name}: TUSER 0x{int(dut.m_axis_tuser.value):09X} offered at cycle {cycle_now()}, the last "
                         f"beat of the sector at cycle {sector.last_cycle}")
        beats = self.env.output.monitor.beats
        first = await self.abort(self.tag)
        await self.cycles(self.held_gap)
        second = await self.abort(self.tag)
        self.require(self.bound().first_cycle is not None, f"{name}: the model does not see the offered packet as started")
        self.require(self.env.output.monitor.beats == beats, f"{name}: a beat of the packet left before the second ABORT")
        self.ready(1)
        await self.end(name, first, second)

    async def behind(self, name):
        """The sector's packet waits behind another packet held at a closed output, then both ABORTs."""
        sector = await self.begin(name)
        blocker = self.stim.sector(self.blocker_tag, label="blocker")
        status = self.model_result(blocker).status
        self.require(status == GOOD, f"{name}: the sector ahead is {status}, expected GOOD")
        await self.push(self.blocker_tag, expect=True)
        await self.cycles(PUSH_LEAD)
        self.ready(0)
        await self.send([blocker, sector])
        await self.cycles(self.decoded_delay)
        user = int(self.dut.m_axis_tuser.value)
        self.require(self.dut.m_axis_tvalid.value == 1 and user & 0xFF == self.blocker_tag,
                     f"{name}: m_axis does not offer the packet of tag {self.blocker_tag}")
        first = await self.abort(self.tag)
        await self.cycles(self.held_gap)
        second = await self.abort(self.tag)
        self.require(self.bound().first_cycle is None, f"{name}: the packet started before the second ABORT")
        self.ready(1)
        await self.end(name, first, second, {"SECTORS": 1, "GOOD": 1})

    async def in_progress(self, name):
        """A few beats of the data packet leave, the output closes, then both ABORTs."""
        sector = await self.begin(name)
        self.ready(1)
        await self.send([sector])
        await self.wait_for(lambda: self.bound().first_cycle is not None)
        beats = self.env.output.monitor.beats
        await self.wait_for(lambda: self.env.output.monitor.beats >= beats + self.packet_beats)
        self.ready(0)
        first = await self.abort(self.tag)
        await self.cycles(self.held_gap)
        second = await self.abort(self.tag)
        self.require(self.bound().first_cycle is not None and not self.bound().left,
                     f"{name}: the packet was not in progress at the second ABORT")
        self.ready(1)
        await self.end(name, first, second)

    async def after_left(self, name, soon):
        """The second ABORT right after the ABORTED packet left, within the tag's free window, or long after."""
        sector = await self.begin(name)
        sender = self.start_send([sector])
        if soon:
            await self.arriving(sector)
        else:
            await self.decoding(sector)
        first = await self.abort(self.tag)
        await self.wait_for(lambda: self.bound().left)
        if not soon:
            await sender
            await self.quiesce()
        second = await self.abort(self.tag, gap=0)
        lag = second.cycle - self.bound().left_cycle
        if soon:
            self.require(lag <= tlm.TAG_FREE_DELAY, f"{name}: second ABORT {lag} cycles after the packet left")
        else:
            self.require(lag > tlm.TAG_FREE_DELAY, f"{name}: second ABORT only {lag} cycles after the packet left")
        await sender
        await self.end(name, first, second)

    async def body(self):
        await self.setup_channel()
        self.source.pacing = FULL
        self.env.output.sink.ready_probability = 1.0
        self.start_irq_log()
        self.log_abort_unknown()
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_ABORT_UNKNOWN)

        # on the access right after the first ABORT
        await self.consecutive("next access, arriving", self.arriving)
        await self.consecutive("next access, decoding", self.decoding)

        # while the kill is in flight
        await self.held("arriving, output held", self.arriving)
        await self.held("decoding, output held", self.decoding)
        await self.behind("decoded, behind a held packet")
        await self.offered("packet offered, output held")
        await self.in_progress("packet in progress, output held")

        # after the ABORTED packet left
        await self.after_left("packet left, free window", soon=True)
        await self.after_left("packet left, long after", soon=False)

        # the tag is pushed once more and decodes
        sector = await self.begin("pushed again")
        await self.send([sector])
        await self.quiesce()
        users = [user for _, _, user, _ in self.env.scoreboard.packets[self.first_packet:] if user & 0xFF == self.tag]
        expected = self.model_result(sector).status
        self.expect([tlm.tuser_fields(user)["status"] for user in users] == [expected],
                    f"tag {self.tag} pushed again left as {users}, expected one packet with status {expected}")
