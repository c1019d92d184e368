import json
import os
import random

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from env import TopTest, cover
from mtmodel import tlm
from mtmodel.params import ParamSet
from stimulus import MISCORRECTED, NOISE, Stimulus
from stream import FULL, LINE, RANDOM
from timing import cycle_now

SEED = int(os.environ.get("RANDOM_SEED", os.environ.get("COCOTB_RANDOM_SEED", "1")))

# cycles between a push and the start beat of its sector, past the specification's 16
PUSH_LEAD = 24


def seed_for(name):
    return SEED * 1000 + sum(name.encode())


def metrics_file():
    return os.environ.get("MT_TOP_METRICS")


def save_metrics(name, values):
    path = metrics_file()
    if not path:
        return
    data = {}
    if os.path.exists(path):
        with open(path) as handle:
            data = json.load(handle)
    data[name] = values
    with open(path, "w") as handle:
        json.dump(data, handle, indent=1)


class SectorTest(TopTest):
    snr_db = 12.0

    def start_of_simulation_phase(self):
        random.seed(seed_for(type(self).__name__))
        self.stim = Stimulus(seed_for(type(self).__name__), self.snr_db)

    async def setup_channel(self):
        await self.set_params(self.stim.params)

    async def run_jobs(self, jobs, pacing=LINE):
        """Pushes every job, waits past the push window, then sends the sectors."""
        self.source.pacing = pacing
        for tag, in_order, hold in jobs:
            await self.push(tag, in_order, hold, expect=True)
        await self.cycles(PUSH_LEAD)


@pyuvm.test()
class StreamLineRate(SectorTest):
    """Back-to-back sectors at line rate, no backpressure; measures stalls and cycles per sector."""

    snr_db = 10.0

    async def body(self):
        count = 24 if self.long else 4
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        sectors = [self.stim.sector(tag) for tag in range(count)]
        await self.run_jobs([(tag, False, False) for tag in range(min(count, tlm.QUEUE_DEPTH))])
        sender = self.start_send(sectors)
        for tag in range(tlm.QUEUE_DEPTH, count):
            await self.wait_for(lambda: len(self.model.queue) < tlm.QUEUE_DEPTH - 2, step=16)
            await self.push(tag, expect=True)
        await sender
        await self.quiesce()

        first_end = sectors[0].last_cycle
        stalls = [c for c in self.source.stalls if c > first_end]
        starts = [s.first_cycle for s in sectors]
        done = sorted(c for _, c, _, _ in self.env.scoreboard.packets)
        input_rate = (starts[-1] - starts[0]) / (count - 1)
        output_rate = (done[-1] - done[0]) / (count - 1) if len(done) > 1 else None
        self.logger.info(f"{count} sectors: {len(stalls)} stall cycles after the first sector, "
                         f"{input_rate:.0f} input cycles per sector, "
                         f"{output_rate} output cycles per sector, "
                         f"first sector latency {done[0] - sectors[0].last_cycle} cycles")
        save_metrics(type(self).__name__, {
            "sectors": count, "stalls_after_first": len(stalls), "input_cycles_per_sector": input_rate,
            "output_cycles_per_sector": output_rate, "first_latency": done[0] - sectors[0].last_cycle})
        self.expect(not stalls, f"input stalled on {len(stalls)} cycles after the first sector, "
                                f"first at cycle {stalls[0] if stalls else None}")
        self.expect(output_rate is not None and output_rate <= 7373,
                    f"{output_rate} cycles per sector at the output, the target is 7,373")


@pyuvm.test()
class MixedStatuses(SectorTest):
    """In-order and completion jobs with backpressure, a FAILED, a MISCORRECTED and a held sector."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.6
        await self.setup_channel()
        jobs = [(30, True, False), (31, True, False), (32, False, False), (33, True, False)]
        sectors = [self.stim.sector(30), self.stim.sector(31, MISCORRECTED), self.stim.sector(32),
                   self.stim.sector(33)]
        await self.run_jobs(jobs, RANDOM)
        await self.send(sectors)
        await self.quiesce()

        # a failing sector with hold-on-fail, then release
        await self.set_params(self.stim.fast_fail_params())
        await self.run_jobs([(34, True, True), (35, True, False)])
        await self.send([self.stim.sector(34, NOISE), self.stim.sector(35)])
        await self.quiesce()
        await self.push(34, expect=False)
        await self.write(tlm.RELEASE, 34)
        await self.write(tlm.RELEASE, 34)
        await self.cycles(PUSH_LEAD)
        await self.push(34, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(34, NOISE)])
        await self.quiesce()

        # abort of a held tag releases it without a packet
        await self.run_jobs([(36, False, True)])
        await self.send([self.stim.sector(36, NOISE)])
        await self.quiesce()
        await self.abort(36)
        await self.cycles(PUSH_LEAD)
        await self.push(36, expect=True)


@pyuvm.test()
class Framing(SectorTest):
    """Short, long, missing-start, extra-start and unknown-tag sectors, each followed by a good one."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        await self.setup_channel()
        stim = self.stim
        await self.run_jobs([(1, False, False), (2, False, False), (3, False, False), (4, False, False),
                             (5, False, False), (6, False, False), (7, True, False), (8, True, False),
                             (9, False, False)], FULL)
        await self.send([
            stim.sector(1, beats=3000, label="short"),
            stim.sector(2),
            stim.sector(3, beats=tlm.SECTOR_BEATS + 2, label="long"),
            stim.sector(4),
            stim.sector(5, start=False, label="no start"),
            stim.sector(6),
            stim.sector(5),
            stim.sector(7, beats=2000, last_at=-1, label="cut by start"),
            stim.sector(8),
            stim.sector(99, label="unknown"),
            stim.sector(9),
        ])
        await self.quiesce()

        # TLAST missing on beat 4,608 of the last sector, with nothing after it
        await self.run_jobs([(10, False, False)], FULL)
        await self.send([stim.sector(10, last_at=-1, label="no tlast")])
        await self.quiesce()


@pyuvm.test()
class DuplicateTags(SectorTest):
    """Pushes of tags in use and to a full queue are rejected, and a freed tag can be pushed again."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.8
        await self.setup_channel()
        await self.push(40, expect=True)
        await self.push(40, expect=False)
        await self.cycles(PUSH_LEAD)
        sector = self.stim.sector(40)
        sender = self.start_send([sector])
        await self.wait_for(lambda: sector.first_cycle is not None)
        await self.push(40, expect=False)
        await sender
        await self.quiesce()
        await self.cycles(16)
        await self.push(40, expect=True)

        # a full queue
        for tag in range(41, 41 + tlm.QUEUE_DEPTH - 1):
            await self.push(tag, expect=True)
        await self.push(60, expect=False)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(40, label="from full queue")])
        for tag in range(41, 41 + tlm.QUEUE_DEPTH - 1):
            await self.abort(tag)
        await self.quiesce()
        for tag in range(41, 41 + tlm.QUEUE_DEPTH - 1):
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class ApplyStraddle(SectorTest):
    """Staging writes and APPLY around sector starts; each sector runs with the set active at its start."""

    snr_db = 9.0

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL
        normal = self.stim.params
        capped = self.stim.fast_fail_params()
        await self.set_params(normal)
        tags = [70, 71, 72, 73, 74, 75]
        await self.run_jobs([(tag, False, False) for tag in tags], FULL)

        # staging writes while a sector arrives, APPLY only after the next start
        first = self.stim.sector(70)
        sender = self.start_send([first])
        await self.wait_for(lambda: first.first_cycle is not None)
        regs = capped.to_regs()
        for index in range(4):
            await self.write(tlm.STAGING_NORMAL + 4 * index, regs[index])
        await sender
        second = self.stim.sector(71)
        sender = self.start_send([second])
        for index in range(4, 8):
            await self.write(tlm.STAGING_NORMAL + 4 * index, regs[index])
        await self.wait_for(lambda: second.first_cycle is not None)
        await self.write(tlm.APPLY, 1)
        await sender

        # APPLY ending one edge before, on, and one or two edges after the start beat
        sets = [normal, capped]
        for which, (tag, offset) in enumerate(zip(tags[2:], (-1, 0, 1, 2))):
            await self.set_params(sets[which % 2], apply=False)
            await self.quiesce()
            sector = self.stim.sector(tag)
            sector.gate = Event()
            sender = self.start_send([sector])
            await self.wait_for(lambda: self.dut.s_axis_tready.value == 1)
            await RisingEdge(self.dut.clk)
            apply_task = cocotb.start_soon(self.write(tlm.APPLY, 1, gap=0))
            # APPLY ends two edges from now, and the start beat is taken one edge after the gate
            for _ in range(1 + offset):
                await RisingEdge(self.dut.clk)
            sector.gate.set()
            item = await apply_task
            await sender
            cover("apply_offset", sector.first_cycle - item.cycle)
            self.logger.info(f"tag {tag}: APPLY at cycle {item.cycle}, start beat at {sector.first_cycle}")
        await self.quiesce()


@pyuvm.test()
class AbortBinding(SectorTest):
    """Abort of a tag within a few cycles of its start beat; the tag leaves once as ABORTED."""

    async def abort_near_start(self, sector, tag, distance):
        """Ends the ABORT access the given number of edges after the start beat is taken."""
        await self.wait_for(lambda: self.dut.s_axis_tready.value == 1)
        await RisingEdge(self.dut.clk)
        if distance <= 1:
            # the access ends two edges from now, the start beat one edge after the gate
            abort_task = cocotb.start_soon(self.abort(tag, gap=0))
            for _ in range(1 - distance):
                await RisingEdge(self.dut.clk)
            sector.gate.set()
            return await abort_task
        sector.gate.set()
        await self.wait_for(lambda: sector.first_cycle is not None)
        for _ in range(distance - 2):
            await RisingEdge(self.dut.clk)
        return await self.abort(tag, gap=0)

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        await self.setup_channel()
        distances = (-1, 0, 1, 3, 6) if self.long else (0, 3)
        for round_, distance in enumerate(distances):
            base = 5 + 10 * round_
            await self.run_jobs([(base, False, False), (base + 1, False, False), (base + 2, True, False)], FULL)
            aborted = self.stim.sector(base)
            aborted.gate = Event()
            sender = self.start_send([aborted, self.stim.sector(base + 1), self.stim.sector(base + 2)])
            item = await self.abort_near_start(aborted, base, distance)
            await sender
            self.logger.info(f"tag {base}: abort at cycle {item.cycle}, start beat at {aborted.first_cycle}")
            await self.quiesce()

            # the tag is free again and no slot is lost
            await self.read(tlm.STATUS)
            await self.run_jobs([(base, False, False)], FULL)
            await self.send([self.stim.sector(base)])
            await self.quiesce()
        if self.long:
            tags = list(range(100, 108))
            await self.run_jobs([(tag, False, False) for tag in tags], LINE)
            await self.send([self.stim.sector(tag) for tag in tags])


@pyuvm.test()
class AbortStalledSector(SectorTest):
    """A sector stops after 2,000 beats and is aborted; the ABORTED packet needs no further input."""

    async def body(self):
        await self.setup_channel()
        await self.run_jobs([(8, False, False), (9, False, False)], FULL)
        await self.send([self.stim.unterminated(8, 2000)])
        await self.cycles(200)
        await self.abort(8)
        await self.wait_packets(1, limit=20_000)
        await self.send([self.stim.sector(9)])
        await self.quiesce()
        await self.run_jobs([(8, True, False)], FULL)
        await self.send([self.stim.sector(8)])


@pyuvm.test()
class AbortQueuedReuse(SectorTest):
    """A queued job is aborted; its tag stays reserved until its sector arrives or TAG_UNRESERVE."""

    async def body(self):
        await self.setup_channel()
        await self.run_jobs([(7, False, False), (13, False, False)], FULL)
        await self.abort(7)
        await self.wait_packets(1, limit=20_000)
        await self.push(7, expect=False)
        await self.send([self.stim.sector(7, label="reserved")])
        await self.quiesce()
        await self.push(7, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(7)])
        await self.quiesce()

        # TAG_UNRESERVE ends a reservation and does nothing to a queued tag
        await self.push(12, expect=True)
        await self.abort(12)
        await self.wait_packets(1, limit=20_000)
        await self.push(12, expect=False)
        await self.write(tlm.TAG_UNRESERVE, 12)
        await self.write(tlm.TAG_UNRESERVE, 13)
        await self.cycles(PUSH_LEAD)
        await self.push(12, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(13), self.stim.sector(12)])


@pyuvm.test()
class AbortStates(SectorTest):
    """Abort while decoding with a successor arriving, abort of a packet in progress, abort of a free tag."""

    async def body(self):
        await self.setup_channel()
        self.env.output.sink.ready_probability = 1.0
        await self.run_jobs([(20, False, False), (21, False, False)], FULL)
        first = self.stim.sector(20)
        sender = self.start_send([first, self.stim.sector(21)])
        await self.wait_for(lambda: first.last_cycle is not None)
        await self.cycles(100)
        await self.abort(20)
        await sender
        await self.quiesce()

        # hold the output nearly closed so the abort meets the packet
        self.env.output.sink.ready_probability = 0.02
        await self.run_jobs([(22, False, False)], FULL)
        beats = self.env.output.monitor.beats
        await self.send([self.stim.sector(22)])
        await self.wait_for(lambda: self.env.output.monitor.beats >= beats + 4, step=4)
        await self.abort(22)
        self.env.output.sink.ready_probability = 0.7
        await self.quiesce()
        await self.abort(22)
        await self.abort(250)


@pyuvm.test()
class ResetUnderTraffic(SectorTest):
    """Reset with six slots full and in mid-sector, with an access and a beat in the first cycle after it."""

    async def body(self):
        await self.setup_channel()
        tags = list(range(50, 56))
        self.env.output.sink.ready_probability = 0.0
        await self.run_jobs([(tag, False, False) for tag in tags], FULL)
        sectors = [self.stim.sector(tag) for tag in tags]
        stalled = self.stim.sector(56, label="unknown after reset")
        sender = self.start_send(sectors + [stalled])
        await self.wait_for(lambda: sectors[-1].last_cycle is not None, step=16)
        await self.cycles(500)
        cover("reset", "slots_full")
        await self.reset()

        # the stalled start beat and an ID read are presented in the first cycle after reset
        cover("after_reset", "stream")
        cover("after_reset", "apb")
        self.env.output.sink.ready_probability = 0.8
        item = await self.read(tlm.ID, gap=0)
        self.expect(item.rdata == tlm.ID_VALUE, f"ID read 0x{item.rdata:08X} in the first cycle after reset")
        await sender
        await self.quiesce()
        await self.read(tlm.STATUS)

        # reset in mid-sector, the rest of the sector is discarded
        await self.run_jobs([(58, True, False)], FULL)
        partial = self.stim.sector(58)
        base = self.env.samples.monitor.beats
        sender = self.start_send([partial])
        await self.wait_for(lambda: self.env.samples.monitor.beats >= base + 2000, step=8)
        cover("reset", "input")
        await self.reset()
        await self.push(59, expect=True)
        await self.push(58, in_order=True, expect=True)
        await sender
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(59), self.stim.sector(58)])


@pyuvm.test()
class HardSectorInOrder(SectorTest):
    """A noise sector at the full caps among easy ones; the input stalls only with six sectors in flight."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        await self.setup_channel()
        for in_order in (True, False):
            base = 110 if in_order else 120
            tags = list(range(base, base + 9))
            await self.run_jobs([(tag, in_order, False) for tag in tags], LINE)
            sectors = [self.stim.sector(tag, NOISE if tag == base + 1 else "good") for tag in tags]
            stalls_before = len(self.source.stalls)
            await self.send(sectors)
            await self.quiesce()

            starts = [s.start_cycle for s in self.model.sectors if s.tag in tags]
            for cycle in self.source.stalls[stalls_before:]:
                in_flight = sum(1 for s in self.model.sectors
                                if s.tag in tags and s.start_cycle <= cycle
                                and (s.left_cycle is None or s.left_cycle >= cycle - tlm.MEET_WINDOW))
                if in_flight < 6:
                    self.expect(False, f"input stalled at cycle {cycle} with {in_flight} sectors in flight")
                    break
            self.logger.info(f"{'in-order' if in_order else 'completion'}: "
                             f"{len(self.source.stalls) - stalls_before} stall cycles, "
                             f"sectors started at {starts}")


@pyuvm.test()
class Registers(SectorTest):
    """Reset values, field masks, access errors, IRQ_ENABLE and the irq pin."""

    async def body(self):
        for addr in (tlm.ID, tlm.IRQ_ENABLE, tlm.EW0, tlm.EW1, tlm.EW_CTRL):
            await self.read(addr)
        for base in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY, tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY):
            for index in range(8):
                await self.read(base + 4 * index)
        for addr in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY):
            for index in range(8):
                await self.write(addr + 4 * index, random.getrandbits(32))
        for addr in (tlm.EW0, tlm.EW1, tlm.EW_CTRL, tlm.IRQ_ENABLE):
            await self.write(addr, random.getrandbits(32))
        await self.write(tlm.APPLY, 2)
        for base in (tlm.STAGING_NORMAL, tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY):
            for index in range(8):
                await self.read(base + 4 * index)
        await self.write(tlm.APPLY, 1)
        for index in range(8):
            await self.read(tlm.ACTIVE_NORMAL + 4 * index)
        for addr in (tlm.EW0, tlm.EW1, tlm.EW_CTRL, tlm.IRQ_ENABLE):
            await self.read(addr)

        # access errors
        for addr in (tlm.ID, tlm.STATUS, tlm.ACTIVE_NORMAL, tlm.REC0, tlm.COUNTERS):
            await self.write(addr, 0xFFFFFFFF)
        for addr in (tlm.APPLY, tlm.JOB_PUSH, tlm.ABORT, tlm.REC_POP, tlm.COUNT_CLEAR, tlm.TAG_UNRESERVE):
            await self.read(addr)
        for addr in (0x010, 0x03C, 0x0C4, 0x12C, 0x168, 0x180, 0xFFC, 0x002):
            await self.read(addr)
            await self.write(addr, 0)
        await self.read(tlm.ID)

        # interrupt from a rejected push and an unknown abort
        await self.write(tlm.IRQ_ENABLE, 0)
        await self.push(1, expect=True)
        await self.push(1, expect=False)
        await self.abort(2)
        await self.write(tlm.RELEASE, 3)
        await self.write(tlm.RECOVER, 3 | (4 << 8))
        await self.cycles(8)
        self.expect(self.dut.irq.value == 0, "irq high with IRQ_ENABLE clear")
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_JOB_REJECT)
        await self.cycles(8)
        self.expect(self.dut.irq.value == 1, "irq low with JOB_REJECT set and enabled")
        await self.write(tlm.COUNT_CLEAR, 0)
        await self.abort(1)
