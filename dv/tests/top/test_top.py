import os
import random

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import Event, FallingEdge, RisingEdge

from encoder import FULL_LAST, LAST_KEEP, LONG, MIDDLE_KEEP, SHORT, PayloadItem, payload_beats, random_payload
from env import TopTest, cover, save_metrics
from gating import GateMonitor
from mtmodel import tlm
from mtmodel.params import ParamSet
from mtmodel.sector import FAILED, GOOD, run_sector
from stimulus import MISCORRECTED, NOISE, NOISELESS, Stimulus
from stream import FULL, LINE, RANDOM, SectorItem
from stream_sweep import JITTER as STREAM_JITTER
from stream_sweep import SECTORS as STREAM_SECTORS
from timing import cycle_now

SEED = int(os.environ.get("RANDOM_SEED", os.environ.get("COCOTB_RANDOM_SEED", "1")))

# cycles between a push and the start beat of its sector, past the specification's 16
PUSH_LEAD = 24

# use case 1 and 3 targets
LINE_CYCLES_PER_SECTOR = 7373
MAX_AVERAGE_PASSES = 2
MAX_AVERAGE_ITERATIONS = 8
MAX_CYCLES_PER_ITERATION = 480

# a sector at this SNR fails at the full caps of the channel's set
HARD_SNR_DB = 5.0

NUM_SLOTS = 6
ALL_SLOTS = (1 << NUM_SLOTS) - 1

# cycles after a STATUS read that showed a free slot within which the input must take beats again
GRANT_LATENCY = 8


def seed_for(name):
    return SEED * 1000 + sum(name.encode())


class SectorTest(TopTest):
    snr_db = 12.0
    jitter = 0.0

    def start_of_simulation_phase(self):
        random.seed(seed_for(type(self).__name__))
        self.stim = Stimulus(seed_for(type(self).__name__), self.snr_db, self.jitter)

    async def setup_channel(self):
        await self.set_params(self.stim.params)

    async def set_recovery_params(self, params):
        for index, value in enumerate(params.to_regs()):
            await self.write(tlm.STAGING_RECOVERY + 4 * index, value)
        await self.write(tlm.APPLY, 2)

    def model_result(self, item, params=None, windows=()):
        """The reference model's result for a sector before it is sent, to check the stimulus."""
        samples, erased = tlm.unpack_beats(item.data, item.flags)
        return run_sector(samples, erased, params or self.stim.params, erasure_windows=windows, keep_debug=False)

    def require(self, condition, text):
        """A stimulus that misses the case it was built for fails the test."""
        self.expect(condition, f"stimulus: {text}")

    def left_cycle(self, tag):
        cycles = [sector.left_cycle for sector in self.model.sectors if sector.tag == tag and sector.left]
        return cycles[-1] if cycles else None

    async def recover(self, held, new, expect=None):
        item = await self.write(tlm.RECOVER, held | (new << 8))
        if expect is not None:
            self.expect(bool(item.slverr) == (not expect),
                        f"RECOVER of tag {held} as {new} {'rejected' if item.slverr else 'accepted'}, "
                        f"expected {'accepted' if expect else 'rejected'}")
        return item

    async def set_window(self, index, first, last):
        await self.write(tlm.EW0 + 4 * index, first | (last << 16))

    async def abort_queued(self, tags):
        """Aborts queued jobs and waits for their status-only packets."""
        target = len(self.env.scoreboard.packets) + len(tags)
        for tag in tags:
            await self.abort(tag)
        await self.wait_for(lambda: len(self.env.scoreboard.packets) >= target, 20_000, 16)

    async def run_jobs(self, jobs, pacing=LINE):
        """Pushes every job, waits past the push window, then sends the sectors."""
        self.source.pacing = pacing
        for tag, in_order, hold in jobs:
            await self.push(tag, in_order, hold, expect=True)
        await self.cycles(PUSH_LEAD)


class EncoderTest(SectorTest):
    def payload(self, fault="good"):
        return PayloadItem("payload", payload_beats(random_payload(random), fault, random), fault)

    async def encode(self, items):
        await self.encoder.send(items)


@pyuvm.test()
class StreamLineRate(SectorTest):
    """Back-to-back sectors at line rate, no backpressure; measures stalls and cycles per sector."""

    # the lowest SNR of the model sweep in stream_sweep.py at which 24 sectors stay within the load
    snr_db = 9.25
    jitter = STREAM_JITTER

    def start_of_simulation_phase(self):
        # The CI set keeps its four sectors at 9 dB without jitter, where the output rate of four
        # sectors is held to the target as before.
        if not self.long:
            self.snr_db = 9.0
            self.jitter = 0.0
        super().start_of_simulation_phase()

    async def body(self):
        count = STREAM_SECTORS if self.long else 4
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        sectors = [self.stim.sector(tag) for tag in range(count)]

        # the stimulus must be at the load of use case 1 before any of it is sent
        planned = [self.model_result(sector) for sector in sectors]
        planned_passes = sum(result.passes for result in planned) / count
        planned_iterations = sum(result.iterations for result in planned) / count
        self.logger.info(f"{count} sectors at {self.snr_db} dB, jitter {self.jitter}: model averages "
                         f"{planned_passes:.3f} passes and {planned_iterations:.3f} iterations")
        self.require(planned_passes <= MAX_AVERAGE_PASSES and planned_iterations <= MAX_AVERAGE_ITERATIONS,
                     f"model averages {planned_passes:.3f} passes and {planned_iterations:.3f} iterations "
                     f"over the stimulus")

        gates = GateMonitor(self)
        cocotb.start_soon(gates.run())
        await self.run_jobs([(tag, False, False) for tag in range(min(count, tlm.QUEUE_DEPTH))])
        since = gates.snapshot()
        sender = self.start_send(sectors)
        for tag in range(tlm.QUEUE_DEPTH, count):
            await self.wait_for(lambda: len(self.model.queue) < tlm.QUEUE_DEPTH - 2, step=16)
            await self.push(tag, expect=True)
        await sender
        await self.quiesce()
        gate_figures = {}
        gates.report(type(self).__name__, since, gate_figures)

        first_end = sectors[0].last_cycle
        stalls = [c for c in self.source.stalls if c > first_end]
        starts = [s.first_cycle for s in sectors]
        done = sorted(c for _, c, _, _ in self.env.scoreboard.packets)
        input_rate = (starts[-1] - starts[0]) / (count - 1)
        output_rate = (done[-1] - done[0]) / (count - 1) if len(done) > 1 else None
        self.logger.info(f"{count} sectors: {len(stalls)} stall cycles after the first sector, "
                         f"{input_rate:.1f} input cycles per sector, "
                         f"{output_rate} output cycles per sector, "
                         f"first sector latency {done[0] - sectors[0].last_cycle} cycles")

        # averages of the sectors as the block received them
        results = [self.model.result(sector) for sector in self.model.sectors if sector.tag < count]
        passes = sum(result.passes for result in results) / len(results)
        iterations = sum(result.iterations for result in results) / len(results)
        cycles, layers, per_iteration = self.iteration_cycles()
        self.logger.info(f"model average {passes:.3f} passes and {iterations:.3f} iterations, "
                         f"decoder {per_iteration} cycles per iteration over {layers} layers")
        save_metrics(type(self).__name__, {
            "sectors": count, "snr_db": self.snr_db, "jitter": self.jitter,
            "stalls_after_first": len(stalls), "input_cycles_per_sector": input_rate,
            "output_cycles_per_sector": output_rate, "first_latency": done[0] - sectors[0].last_cycle,
            "model_passes": passes, "model_iterations": iterations, **gate_figures})
        self.require(len(results) == count and passes <= MAX_AVERAGE_PASSES
                     and iterations <= MAX_AVERAGE_ITERATIONS,
                     f"{len(results)} sectors received, model averages {passes:.3f} passes and "
                     f"{iterations:.3f} iterations")
        self.expect(not stalls, f"input stalled on {len(stalls)} cycles after the first sector, "
                                f"first at cycle {stalls[0] if stalls else None}")
        self.expect(input_rate <= LINE_CYCLES_PER_SECTOR,
                    f"{input_rate:.1f} cycles per sector at the input, the target is 7,373")
        self.expect(output_rate is not None and output_rate <= LINE_CYCLES_PER_SECTOR,
                    f"{output_rate} cycles per sector at the output, the target is 7,373")
        self.expect(per_iteration is not None and per_iteration <= MAX_CYCLES_PER_ITERATION,
                    f"decoder averages {per_iteration} cycles per iteration, the target is 480")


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
class ResetUnderTraffic(EncoderTest):
    """Reset with six slots full and a codeword leaving, then in mid-sector, with accesses right after it."""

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

        # one codeword leaving and the next payload arriving when reset is asserted
        self.encoder.sink.ready_probability = 0.3
        cut = [self.payload(), self.payload()]
        writer = cocotb.start_soon(self.encode(cut))
        base = self.encoder.output_monitor.beats
        await self.wait_for(lambda: self.encoder.output_monitor.beats >= base + 10, step=4)
        cover("reset", "slots_full")
        await self.reset()
        leave = cycle_now()
        await writer
        if self.encoder.output_monitor.dropped:
            cover("reset", "encoder")
        self.require(self.encoder.output_monitor.dropped == 1 and cut[1].cut,
                     f"{self.encoder.output_monitor.dropped} codewords cut by reset, second payload "
                     f"{'cut' if cut[1].cut else 'whole'}")

        # a waiting sample beat, an encoder beat and an ID read in the first cycle after reset
        cover("after_reset", "stream")
        cover("after_reset", "apb")
        cover("after_reset", "encoder")
        self.env.output.sink.ready_probability = 0.8
        self.encoder.source.gap_probability = 0.0
        after = self.payload()
        writer = cocotb.start_soon(self.encode([after]))
        item = await self.read(tlm.ID, gap=0)
        self.expect(item.rdata == tlm.ID_VALUE, f"ID read 0x{item.rdata:08X} in the first cycle after reset")
        self.expect(item.cycle == leave + 2, f"ID read completed at cycle {item.cycle}, reset ended at {leave}")
        await sender
        await writer
        await self.quiesce()
        await self.read(tlm.STATUS)
        self.expect(self.model.enc_checked == 1, f"{self.model.enc_checked} codewords checked, expected 1")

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
class SlotsFullInput(SectorTest):
    """Six sectors held by a closed output; the input takes at most two beats of the next sector, then waits."""

    async def body(self):
        await self.setup_channel()
        tags = list(range(140, 146))
        self.env.output.sink.ready_probability = 0.0
        await self.run_jobs([(tag, False, False) for tag in tags + [146]], FULL)
        sectors = [self.stim.sector(tag) for tag in tags]
        seventh = self.stim.sector(146)
        sender = self.start_send(sectors + [seventh])
        await self.wait_for(lambda: sectors[-1].last_cycle is not None, step=16)
        await self.cycles(2000)
        item = await self.read(tlm.STATUS)
        busy = (item.rdata >> 8) & ALL_SLOTS
        self.expect(busy == ALL_SLOTS, f"STATUS 0x{item.rdata:08X} with six sectors held, expected every slot busy")
        held_beats = seventh.accepted
        self.expect(held_beats <= 2,
                    f"{held_beats} beats of the seventh sector taken with STATUS busy 0x{busy:02X}, "
                    f"at most two may wait in the input buffer")

        # the first packet frees a slot and the rest of the seventh sector goes in
        self.env.output.sink.ready_probability = 1.0
        await sender
        first_left = min(cycle for cycle in (self.left_cycle(tag) for tag in tags) if cycle is not None)
        self.expect(seventh.last_cycle is not None and seventh.last_cycle > first_left,
                    f"last beat of the seventh sector at cycle {seventh.last_cycle}, first packet left at "
                    f"cycle {first_left}")
        await self.quiesce()


@pyuvm.test()
class HardSectorInOrder(SectorTest):
    """A low-SNR sector at the full caps among easy ones, in in-order and in completion mode."""

    snr_db = 9.0

    async def watch_stalls(self):
        """Reads STATUS while a beat waits; the input may stall only with every slot busy."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not (dut.rst_n.value == 1 and dut.s_axis_tvalid.value == 1 and dut.s_axis_tready.value == 0):
                continue
            item = await self.read(tlm.STATUS, gap=0)
            self.stall_reads += 1
            busy = (item.rdata >> 8) & ALL_SLOTS
            if busy == ALL_SLOTS:
                self.full_reads += 1
                continue
            await self.cycles(GRANT_LATENCY)
            if dut.s_axis_tvalid.value == 1 and dut.s_axis_tready.value == 0:
                self.expect(False, f"input stalled at cycle {item.cycle} with STATUS 0x{item.rdata:08X}, "
                                   f"{bin(busy).count('1')} of {NUM_SLOTS} slots busy")

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        await self.setup_channel()
        self.stall_reads = 0
        self.full_reads = 0
        watcher = cocotb.start_soon(self.watch_stalls())
        for in_order in (True, False):
            base = 110 if in_order else 120
            tags = list(range(base, base + 9))
            hard = base + 1
            sectors = [self.stim.sector(tag, snr_db=HARD_SNR_DB if tag == hard else None,
                                        label="hard" if tag == hard else "good") for tag in tags]
            result = self.model_result(sectors[1])
            self.require(result.status == FAILED and (result.passes == self.stim.params.pass_limit
                                                      or result.iterations == self.stim.params.iter_limit),
                         f"hard sector {result.status_name} after {result.passes} passes, "
                         f"{result.iterations} iterations")
            await self.run_jobs([(tag, in_order, False) for tag in tags], LINE)
            stalls_before = len(self.source.stalls)
            reads_before = self.stall_reads
            full_before = self.full_reads
            await self.send(sectors)
            await self.quiesce()

            # later sectors wait for the hard one in in-order mode, and pass it in completion mode
            hard_left = self.left_cycle(hard)
            later = [self.left_cycle(tag) for tag in tags if tag > hard]
            passed = sum(1 for cycle in later if cycle is not None and hard_left is not None and cycle < hard_left)
            if in_order:
                self.expect(passed == 0, f"{passed} in-order sectors left before the hard sector")
            else:
                self.expect(passed > 0, "no later sector completed around the hard sector")
            stalls = len(self.source.stalls) - stalls_before
            mode = "in_order" if in_order else "completion"
            self.logger.info(f"{mode}: hard sector {result.status_name} with {result.unsat} unsatisfied checks, "
                             f"{passed} later sectors passed it, {stalls} stall cycles, "
                             f"{self.stall_reads - reads_before} STATUS reads during stalls, "
                             f"{self.full_reads - full_before} of them with every slot busy")
            save_metrics(type(self).__name__, {f"{mode}_stall_cycles": stalls, f"{mode}_passed_hard": passed,
                                               f"{mode}_hard_unsatisfied": result.unsat,
                                               f"{mode}_status_reads": self.stall_reads - reads_before,
                                               f"{mode}_full_reads": self.full_reads - full_before})
        watcher.kill()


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
        for addr in (0x020, 0x03C, 0x0C4, 0x134, 0x170, 0x180, 0xFFC, 0x002):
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


@pyuvm.test()
class Encoder(EncoderTest):
    """Random payloads against the model and H c = 0, and wrong lengths that set ENC_ERROR."""

    async def body(self):
        count = 200 if self.long else 6
        self.encoder.sink.ready_probability = 0.7
        start = cycle_now()
        await self.encode([self.payload() for _ in range(count)])
        await self.quiesce()
        self.expect(self.model.enc_checked == count, f"{self.model.enc_checked} codewords checked, "
                                                     f"expected {count}")
        save_metrics(type(self).__name__, {"codewords": self.model.enc_checked,
                                           "cycles_per_codeword": (cycle_now() - start) / count})

        # every framing fault is followed by a good payload, and ENC_ERROR is cleared after each
        faults = (SHORT, LONG, LAST_KEEP, MIDDLE_KEEP, FULL_LAST)
        for fault in faults * (3 if self.long else 1):
            checked = self.model.enc_checked
            await self.encode([self.payload(fault), self.payload()])
            await self.quiesce()
            self.expect(self.model.enc_checked == checked + 1,
                        f"{self.model.enc_checked - checked} codewords after a {fault} payload and a good one")
            item = await self.read(tlm.IRQ_STATUS)
            self.expect(item.rdata & tlm.IRQ_ENC_ERROR, f"ENC_ERROR clear after a {fault} payload")
            await self.write(tlm.IRQ_STATUS, tlm.IRQ_ENC_ERROR)

        self.require(self.model.enc_errors == len(faults) * (3 if self.long else 1),
                     f"{self.model.enc_errors} payloads seen as wrong by the model")

        # a good payload alone leaves ENC_ERROR clear
        await self.encode([self.payload()])
        await self.quiesce()
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(not item.rdata & tlm.IRQ_ENC_ERROR, "ENC_ERROR set after a good payload")


@pyuvm.test()
class EncoderWithReads(EncoderTest):
    """Encoder payloads while sectors are read, with backpressure on both outputs."""

    async def body(self):
        await self.setup_channel()
        self.env.output.sink.ready_probability = 0.8
        self.encoder.sink.ready_probability = 0.8
        tags = list(range(80, 84 if self.long else 82))
        payloads = [self.payload() for _ in range(8 if self.long else 4)]
        payloads.insert(2, self.payload(SHORT))
        await self.run_jobs([(tag, tag % 2 == 1, False) for tag in tags], LINE)
        reader = self.start_send([self.stim.sector(tag) for tag in tags])
        writer = cocotb.start_soon(self.encode(payloads))
        await reader
        await writer
        await self.quiesce()
        self.expect(self.model.enc_checked == len(payloads) - 1,
                    f"{self.model.enc_checked} codewords checked, expected {len(payloads) - 1}")


@pyuvm.test()
class FirstPassConvergence(SectorTest):
    """Noiseless sectors: the detector output is already a codeword, so zero iterations are counted."""

    async def body(self):
        await self.setup_channel()
        tags = (90, 91, 92)
        sectors = [self.stim.sector(tag, NOISELESS) for tag in tags]
        for sector in sectors:
            result = self.model_result(sector)
            self.require(result.status == GOOD and result.passes == 1 and result.iterations == 0,
                         f"noiseless sector tag {sector.tag} {result.status_name}, {result.passes} passes, "
                         f"{result.iterations} iterations")
        await self.run_jobs([(90, False, False), (91, True, False), (92, True, False)], FULL)
        await self.send(sectors)
        await self.quiesce()


@pyuvm.test()
class AbortDecoding(SectorTest):
    """Abort of the sector inside the decoder while the next sector waits for the decoder."""

    async def body(self):
        # one invocation takes the whole iteration cap, so the hard sector stays in the decoder
        params = self.stim.capped_params(6, 40, 40)
        await self.set_params(params)
        hard = self.stim.sector(24, snr_db=HARD_SNR_DB, label="hard")
        successor = self.stim.sector(25)
        result = self.model_result(hard, params)
        self.require(result.status == FAILED and result.passes == 1 and result.iterations == 40,
                     f"hard sector {result.status_name} after {result.passes} passes and {result.iterations} "
                     f"iterations")
        await self.run_jobs([(24, False, False), (25, True, False), (26, False, False)], FULL)
        sender = self.start_send([hard, successor])
        await self.wait_for(lambda: successor.last_cycle is not None, step=16)

        # past the successor's detector pass, while the hard sector is still in its iterations
        await self.cycles(3000)
        item = await self.abort(24)
        await sender
        await self.wait_for(lambda: self.left_cycle(25) is not None, limit=60_000, step=16)
        left = self.left_cycle(25)
        self.logger.info(f"abort at cycle {item.cycle}, successor left at cycle {left}")
        # the successor needs a few iterations, far less than the 40 that the hard sector had left
        self.expect(left is not None and left - item.cycle < 12_000,
                    f"successor left {None if left is None else left - item.cycle} cycles after the abort")
        await self.send([self.stim.sector(26)])
        await self.quiesce()


@pyuvm.test()
class ApplyMidSector(SectorTest):
    """Target and offset changes applied while a sector arrives or decodes take effect at the next sector."""

    snr_db = 9.0

    def changed(self):
        params = ParamSet.from_regs(self.stim.params.to_regs())
        params.taps = [params.taps[0], params.taps[1] + 2, params.taps[2] + 1, 1, 0]
        params.offset = params.offset - 1 if params.offset else 1
        return params

    async def apply_during(self, params, condition):
        await self.wait_for(condition, step=8)
        regs = params.to_regs()
        for index in (0, 1, 7):
            await self.write(tlm.STAGING_NORMAL + 4 * index, regs[index])
        return await self.write(tlm.APPLY, 1)

    async def body(self):
        old = self.stim.params
        new = self.changed()
        sectors = [self.stim.sector(tag) for tag in (130, 131, 132)]
        for sector, used, other in zip(sectors, (old, new, old), (new, old, new)):
            first, second = self.model_result(sector, used), self.model_result(sector, other)
            self.require((first.status, first.passes, first.iterations, first.dataword)
                         != (second.status, second.passes, second.iterations, second.dataword),
                         f"tag {sector.tag} gives the same result with either set")
        await self.set_params(old)
        await self.run_jobs([(130, False, False), (131, True, False), (132, False, False)], LINE)
        base = self.env.samples.monitor.beats
        sender = self.start_send(sectors[:2])

        # in the middle of the first sector
        item = await self.apply_during(new, lambda: self.env.samples.monitor.beats >= base + 2000)
        self.expect(sectors[0].last_cycle is None, f"APPLY at cycle {item.cycle} came after the sector ended")
        await sender

        # right after the last beat of the second sector, while it is detected and decoded
        await self.apply_during(old, lambda: True)
        await self.send(sectors[2:])
        await self.quiesce()


class RecoveryTest(SectorTest):
    snr_db = 12.0

    def window(self, first, length=2000):
        return first, first + length - 1

    def raised(self):
        return self.stim.params

    def normal(self):
        return self.stim.capped_params(2, 8, 4)


@pyuvm.test()
class RecoveryWindows(RecoveryTest):
    """A held sector with a thermal asperity, recovered without and then with an erasure window."""

    asperity = 20000

    async def body(self):
        first, last = self.window(self.asperity)
        sector = self.stim.asperity_sector(60, first)
        retry = self.stim.capped_params(3, 12, 6)
        spare = (36800, 36863)
        outcomes = (self.model_result(sector, self.normal()), self.model_result(sector, retry),
                    self.model_result(sector, self.raised(), [(first, last), spare]))
        self.require([result.status for result in outcomes] == [FAILED, FAILED, GOOD],
                     f"outcomes {[result.status_name for result in outcomes]}, expected FAILED, FAILED, GOOD")

        await self.set_params(self.normal())
        await self.set_recovery_params(retry)
        await self.run_jobs([(60, False, True), (63, False, False)], FULL)
        await self.send([sector])
        await self.quiesce()

        # rejected: a new tag that is queued, a tag that is not held
        await self.recover(60, 63, expect=False)
        await self.recover(59, 64, expect=False)

        # first recovery without windows fails and is held again, with new jobs in the other slots
        await self.write(tlm.EW_CTRL, 0)
        await self.set_window(1, 100, 2099)
        await self.recover(60, 61, expect=True)
        await self.push(60, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(63), self.stim.sector(60)])
        await self.quiesce()

        # second recovery with raised caps, EW0 over the asperity and EW1 over a quiet stretch
        await self.set_recovery_params(self.raised())
        await self.set_window(0, first, last)
        await self.set_window(1, *spare)
        await self.write(tlm.EW_CTRL, 3)
        await self.recover(61, 62, expect=True)
        await self.quiesce()
        await self.push(61, expect=True)
        await self.abort(61)
        await self.write(tlm.TAG_UNRESERVE, 61)


@pyuvm.test()
class RecoveryTwoWindows(RecoveryTest):
    """Two recoveries in flight, each with the erasure window that stood at its own RECOVER."""

    asperities = (20000, 8000)

    async def body(self):
        windows = [self.window(first) for first in self.asperities]
        sectors = [self.stim.asperity_sector(tag, first) for tag, first in zip((70, 71), self.asperities)]
        for sector, own, other in zip(sectors, windows, windows[::-1]):
            failed = self.model_result(sector, self.normal())
            right = self.model_result(sector, self.raised(), [own])
            wrong = self.model_result(sector, self.raised(), [other])
            self.require(failed.status == FAILED and right.status == GOOD and wrong.status != GOOD,
                         f"tag {sector.tag}: {failed.status_name} first, {right.status_name} with its window, "
                         f"{wrong.status_name} with the other")

        await self.set_params(self.normal())
        await self.set_recovery_params(self.raised())
        await self.run_jobs([(70, False, True), (71, False, True)], FULL)
        await self.send(sectors)
        await self.quiesce()

        # the second RECOVER changes EW0 while the first recovery is still in flight
        await self.write(tlm.EW_CTRL, 1)
        await self.set_window(0, *windows[0])
        await self.recover(70, 72, expect=True)
        await self.set_window(0, *windows[1])
        second = await self.recover(71, 73, expect=True)
        await self.write(tlm.EW_CTRL, 0)
        await self.quiesce()
        left = self.left_cycle(72)
        self.expect(left is not None and left > second.cycle,
                    f"the first recovery left at cycle {left}, before the second RECOVER at cycle {second.cycle}")


@pyuvm.test()
class ResetIdle(SectorTest):
    """Reset of an idle block, with a push in the first cycle after it."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        await self.run_jobs([(150, False, False)], FULL)
        await self.send([self.stim.sector(150)])
        await self.quiesce()

        # idle as the block reports it: no job queued, nothing held, at most the granted input slot busy
        item = await self.read(tlm.STATUS)
        queued = item.rdata & 0x1F
        busy = (item.rdata >> 8) & ALL_SLOTS
        held = (item.rdata >> 16) & ALL_SLOTS
        self.require(queued == 0 and held == 0 and bin(busy).count("1") <= 1 and not self.model.expected,
                     f"STATUS 0x{item.rdata:08X} before the reset, the block is not idle")
        cover("reset", "idle")
        await self.reset()
        leave = cycle_now()

        item = await self.write(tlm.JOB_PUSH, 151, gap=0)
        cover("after_reset", "apb")
        self.expect(not item.slverr and item.cycle == leave + 2,
                    f"push in the first cycle after reset completed at cycle {item.cycle} with PSLVERR "
                    f"{item.slverr}, reset ended at cycle {leave}")

        # the parameters are back at their reset values, and the tag of the old job is free
        await self.read(tlm.STAGING_NORMAL + 0x1C)
        await self.read(tlm.ACTIVE_NORMAL + 0x1C)
        await self.setup_channel()
        await self.push(150, expect=True)
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(151), self.stim.sector(150)])


@pyuvm.test()
class ResetMidPacket(SectorTest):
    """Reset while a packet is half sent on m_axis; the rest never appears and the tag is free again."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.5
        await self.setup_channel()
        await self.run_jobs([(152, False, False)], FULL)
        monitor = self.env.output.monitor
        base = monitor.beats
        dropped = monitor.dropped
        await self.send([self.stim.sector(152)])
        await self.wait_for(lambda: monitor.beats >= base + tlm.OUT_BEATS // 2)
        await self.reset()
        leave = cycle_now()

        item = await self.read(tlm.ID, gap=0)
        cover("after_reset", "apb")
        self.expect(item.rdata == tlm.ID_VALUE and item.cycle == leave + 2,
                    f"ID read 0x{item.rdata:08X} completed at cycle {item.cycle}, reset ended at cycle {leave}")
        self.require(monitor.dropped == dropped + 1 and monitor.beats - base < tlm.OUT_BEATS,
                     f"{monitor.beats - base} beats left before the reset, {monitor.dropped - dropped} "
                     f"packets cut")
        cover("reset", "output")

        self.env.output.sink.ready_probability = 0.8
        await self.setup_channel()
        await self.run_jobs([(152, True, False), (153, False, False)], FULL)
        await self.send([self.stim.sector(152), self.stim.sector(153)])


@pyuvm.test()
class AbortCompleted(SectorTest):
    """Abort of an in-order sector that has finished decoding and waits behind an older sector."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        params = self.stim.params
        slow = self.stim.sector(160, NOISE, label="slow")
        waiting = self.stim.sector(161)
        later = self.stim.sector(162)
        outcomes = [self.model_result(sector) for sector in (slow, waiting, later)]
        self.require(outcomes[0].status == FAILED and outcomes[0].iterations == params.iter_limit,
                     f"slow sector {outcomes[0].status_name} after {outcomes[0].iterations} iterations")
        self.require(all(result.status == GOOD and result.passes == 1 for result in outcomes[1:]),
                     f"sectors 161 and 162 {[(r.status_name, r.passes) for r in outcomes[1:]]}, "
                     f"expected GOOD in one pass")

        await self.run_jobs([(160, True, False), (161, True, False), (162, False, False)], FULL)
        sender = self.start_send([slow, waiting, later])

        # The decoder takes the oldest waiting sector, so once 162 has left after a single pass, 161,
        # which also converges in its first pass, has finished decoding. Its in-order packet waits for 160.
        await self.wait_for(lambda: self.left_cycle(162) is not None, limit=100_000, step=4)
        self.require(self.left_cycle(160) is None and self.left_cycle(161) is None,
                     f"tags 160 and 161 left at cycles {self.left_cycle(160)} and {self.left_cycle(161)}, "
                     f"before the abort")
        self.require(self.model.mark_completed(161), "tag 161 is not a completed sector in the model")
        await self.abort(161)
        await sender
        await self.quiesce()


@pyuvm.test()
class AbortLastBeat(SectorTest):
    """Abort that lands while the last beat of its packet waits on m_axis; the whole packet leaves."""

    async def hold_last_beat(self, tag):
        """Takes beats until the last beat of the packet of tag is offered, and holds that one."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            user = int(dut.m_axis_tuser.value) if dut.m_axis_tvalid.value == 1 else None
            if user is not None and dut.m_axis_tlast.value == 1 and user & 0xFF == tag \
                    and not tlm.tuser_fields(user)["status_only"]:
                dut.m_axis_tready.value = 0
                return
            dut.m_axis_tready.value = 1

    async def body(self):
        # the test drives m_axis_tready itself, and the sink at probability one never changes it
        self.env.output.sink.ready_probability = 1.0
        dut = self.dut
        await self.setup_channel()
        for round_, lag in enumerate((1, 3)):
            tag = 170 + round_
            await self.run_jobs([(tag, False, False)], FULL)
            await self.send([self.stim.sector(tag)])
            await self.hold_last_beat(tag)
            beats = self.env.output.monitor.beats

            # the ABORT access ends on the rising edge after its access phase is seen
            task = cocotb.start_soon(self.abort(tag, gap=0))
            while not (dut.psel.value == 1 and dut.penable.value == 1):
                await FallingEdge(dut.clk)
            for _ in range(lag):
                await FallingEdge(dut.clk)
            dut.m_axis_tready.value = 1
            item = await task
            await self.wait_for(lambda: self.left_cycle(tag) is not None, limit=100)
            left = self.left_cycle(tag)
            self.require(left is not None and left - item.cycle == lag
                         and self.env.output.monitor.beats == beats + 1,
                         f"last beat of tag {tag} at cycle {left}, {lag} edges after the abort at "
                         f"cycle {item.cycle} expected")
            await self.quiesce()


@pyuvm.test()
class ApplyAfterStart(SectorTest):
    """APPLY of an OFFSET two LSB lower ending two edges after a start beat; that sector keeps the old one."""

    snr_db = 8.5

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        old = self.stim.params
        new = ParamSet.from_regs(old.to_regs())
        new.offset = old.offset - 2
        first = self.stim.sector(180)
        second = self.stim.sector(181)
        for sector in (first, second):
            with_old, with_new = self.model_result(sector, old), self.model_result(sector, new)
            self.require((with_old.status, with_old.passes, with_old.iterations, with_old.dataword)
                         != (with_new.status, with_new.passes, with_new.iterations, with_new.dataword),
                         f"tag {sector.tag} gives the same result with OFFSET {old.offset} and {new.offset}")

        await self.set_params(old)
        await self.set_params(new, apply=False)
        await self.run_jobs([(180, False, False), (181, False, False)], FULL)
        first.gate = Event()
        sender = self.start_send([first])
        await self.wait_for(lambda: self.dut.s_axis_tready.value == 1)

        # the start beat is taken one edge after the gate, and APPLY ends two edges after it starts
        await RisingEdge(self.dut.clk)
        first.gate.set()
        await RisingEdge(self.dut.clk)
        item = await self.write(tlm.APPLY, 1, gap=0)
        await sender
        offset = first.first_cycle - item.cycle
        cover("apply_offset", offset)
        self.require(offset == -2, f"start beat at cycle {first.first_cycle}, APPLY at cycle {item.cycle}")
        await self.send([second])
        await self.quiesce()


@pyuvm.test()
class RegisterDecode(SectorTest):
    """Unaligned and aliased addresses, writes to the active sets, reads of command registers and write strobes."""

    async def write(self, addr, data, gap=None, strobe=0xF):
        item = await super().write(addr, data, gap, strobe)
        self.items.append(item)
        return item

    async def read(self, addr, gap=None):
        item = await super().read(addr, gap)
        self.items.append(item)
        return item

    def targets(self):
        """Every writable address with data whose effect a later read or push would show."""
        targets = [(tlm.APPLY, 3), (tlm.JOB_PUSH, 9 | 1 << 8), (tlm.ABORT, 1), (tlm.RECOVER, 1 | 10 << 8),
                   (tlm.RELEASE, 1), (tlm.TAG_UNRESERVE, 2), (tlm.REC_POP, 0), (tlm.COUNT_CLEAR, 0),
                   (tlm.IRQ_STATUS, tlm.IRQ_MASK), (tlm.IRQ_ENABLE, tlm.IRQ_MASK), (tlm.EW_CTRL, 2)]
        targets += [(addr, random.getrandbits(32)) for addr in (tlm.EW0, tlm.EW1)]
        targets += [(base + 4 * index, random.getrandbits(32))
                    for base in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY) for index in range(8)]
        return targets

    async def body(self):
        self.items = []

        # a queued job, a reserved tag with its record, JOB_REJECT, and staging sets unlike the active ones
        await self.push(1, expect=True)
        await self.push(2, expect=True)
        await self.abort_queued([2])
        await self.push(1, expect=False)
        for base in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY):
            for index in range(8):
                await self.write(base + 4 * index, random.getrandbits(32))
        await self.write(tlm.EW0, random.getrandbits(32))
        await self.write(tlm.EW_CTRL, 1)
        await self.quiesce()

        # Unaligned and aliased addresses end with PSLVERR, read zero and do nothing. The aliases with bit 9
        # set that fall in the reader-1 blocks are registers now, and the model checks them as such.
        for addr, data in self.targets():
            for wrong in (addr + 1, addr + 2, addr + 3, addr | 0x200, addr | 0x400, addr | 0x800):
                await self.write(wrong, data)
                await self.read(wrong)

        # writes to the active sets and reads of command registers, REC_POP with a record waiting
        for base in (tlm.ACTIVE_NORMAL, tlm.ACTIVE_RECOVERY):
            for index in range(8):
                await self.write(base + 4 * index, random.getrandbits(32))
        for addr in (tlm.RECOVER, tlm.RELEASE, tlm.REC_POP, tlm.REC_POP):
            await self.read(addr)
        await self.quiesce()

        # nothing changed
        for addr in [tlm.IRQ_ENABLE, tlm.EW0, tlm.EW1, tlm.EW_CTRL, tlm.REC1] + [
                base + 4 * index for base in (tlm.STAGING_NORMAL, tlm.STAGING_RECOVERY, tlm.ACTIVE_NORMAL,
                                              tlm.ACTIVE_RECOVERY) for index in range(8)]:
            await self.read(addr)
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata & 0x1F == 1 and item.rdata >> 24 & 1,
                    f"STATUS 0x{item.rdata:08X}, expected one queued job and a record available")
        self.expect(item.rdata & 0xFE0000E0 == 0, f"STATUS 0x{item.rdata:08X} has unlisted bits set")
        item = await self.read(tlm.IRQ_STATUS)
        expected = tlm.IRQ_RECORD | tlm.IRQ_JOB_REJECT
        self.expect(item.rdata == expected, f"IRQ_STATUS 0x{item.rdata:02X}, expected 0x{expected:02X}")
        item = await self.read(tlm.REC0)
        expected = 1 << 31 | 2 | tlm.ABORTED << 8
        self.expect(item.rdata == expected, f"REC0 0x{item.rdata:08X}, expected 0x{expected:08X}")
        item = await self.read(tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("ABORTED"))
        self.expect(item.rdata == 1, f"ABORTED counter {item.rdata}, expected 1")
        await self.check_irq("with IRQ_ENABLE clear")
        await self.push(2, expect=False)
        await self.push(9, expect=True)
        await self.push(1, expect=False)

        # PSTRB is ignored, so every write is a full word
        for index, strobe in enumerate((0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6)):
            await self.write(tlm.STAGING_NORMAL + 4 * index, random.getrandbits(32), strobe=strobe)
            await self.read(tlm.STAGING_NORMAL + 4 * index)
        await self.write(tlm.EW1, random.getrandbits(32), strobe=0x1)
        await self.read(tlm.EW1)
        item = await self.write(tlm.JOB_PUSH, 20, strobe=0x0)
        self.expect(not item.slverr, "push of tag 20 with PSTRB 0 rejected")
        await self.write(tlm.IRQ_STATUS, tlm.IRQ_JOB_REJECT, strobe=0x0)

        # five bits of queued jobs show a full queue
        tags = [1, 9, 20] + list(range(21, 21 + tlm.QUEUE_DEPTH - 3))
        for tag in tags[3:]:
            await self.push(tag, expect=True)
        await self.quiesce()
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata & 0x1F == tlm.QUEUE_DEPTH, f"STATUS 0x{item.rdata:08X} with 16 jobs queued")
        for tag in tags:
            await self.abort(tag)
        await self.quiesce()
        for tag in tags + [2]:
            await self.write(tlm.TAG_UNRESERVE, tag)

        # every access phase after reset takes one cycle
        slow = [item for item in self.items if item.waits]
        self.expect(not slow, f"{len(slow)} accesses waited on PREADY, first {slow[0] if slow else None}")


@pyuvm.test()
class IrqCauses(EncoderTest):
    """Every IRQ_STATUS bit from its own cause, the irq pin under each enable, clears one bit at a time, COUNT_CLEAR."""

    async def expect_status(self, expected, when):
        await self.quiesce()
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(item.rdata == expected, f"IRQ_STATUS 0x{item.rdata:02X} {when}, expected 0x{expected:02X}")
        await self.check_irq(when)

    async def expect_counters(self, expected, when):
        await self.quiesce()
        for index, name in enumerate(tlm.COUNTER_NAMES):
            item = await self.read(tlm.COUNTERS + 4 * index)
            self.expect(item.rdata == expected.get(name, 0),
                        f"counter {name} {item.rdata} {when}, expected {expected.get(name, 0)}")

    async def slotless_aborts(self, tags):
        for tag in tags:
            await self.push(tag, expect=True)
        await self.abort_queued(tags)
        for tag in tags:
            await self.write(tlm.TAG_UNRESERVE, tag)

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL
        await self.write(tlm.IRQ_ENABLE, 0)

        # each cause sets its own bit, with irq low while nothing is enabled
        await self.abort(200)
        status = tlm.IRQ_ABORT_UNKNOWN
        await self.expect_status(status, "after an abort of a free tag")
        await self.push(3, expect=True)
        await self.push(3, expect=False)
        status |= tlm.IRQ_JOB_REJECT
        await self.expect_status(status, "after a rejected push")
        await self.abort_queued([3])
        await self.write(tlm.TAG_UNRESERVE, 3)
        status |= tlm.IRQ_RECORD
        await self.expect_status(status, "after a slotless ABORTED packet")
        await self.send([self.stim.sector(77, label="unknown")])
        status |= tlm.IRQ_UNKNOWN_TAG
        await self.expect_status(status, "after a sector with an unknown tag")
        await self.encode([self.payload(SHORT)])
        status |= tlm.IRQ_ENC_ERROR
        await self.expect_status(status, "after a short payload")
        first = list(range(100, 100 + tlm.RECORD_DEPTH))
        await self.slotless_aborts(first)
        status |= tlm.IRQ_RECORD_OVERFLOW
        await self.expect_status(status, "after 17 records")
        await self.expect_counters({"ABORTED": 17, "UNKNOWN": 1, "RECORD_DROPS": 1}, "after 17 packets")

        # every bit alone drives irq
        for bit in range(6):
            await self.write(tlm.IRQ_ENABLE, 1 << bit)
            await self.check_irq(f"with IRQ_ENABLE 0x{1 << bit:02X}")
        await self.write(tlm.IRQ_ENABLE, 0)
        await self.check_irq("with IRQ_ENABLE clear")

        # zeros and unlisted bits clear nothing, then one bit at a time
        await self.write(tlm.IRQ_STATUS, 0)
        await self.write(tlm.IRQ_STATUS, ~tlm.IRQ_MASK & tlm.MASK32)
        await self.expect_status(status, "after writes of zero and of unlisted bits")
        for bit in range(6):
            await self.write(tlm.IRQ_ENABLE, 1 << bit)
            await self.write(tlm.IRQ_STATUS, 1 << bit)
            status &= ~(1 << bit)
            await self.expect_status(status, f"after bit {bit} was cleared with only it enabled")
            await self.write(tlm.IRQ_ENABLE, tlm.IRQ_MASK)
            await self.check_irq(f"with every bit enabled after bit {bit} was cleared")

        # the oldest sixteen records are kept, in packet order
        for tag in [3] + first[:-1]:
            item = await self.read(tlm.REC0)
            expected = 1 << 31 | tag | tlm.ABORTED << 8
            self.expect(item.rdata == expected, f"REC0 0x{item.rdata:08X}, expected 0x{expected:08X}")
            await self.write(tlm.REC_POP, 0)
        item = await self.read(tlm.REC0)
        self.expect(not item.rdata >> 31, f"REC0 0x{item.rdata:08X} valid after sixteen pops")

        # COUNT_CLEAR, then counting from zero
        await self.write(tlm.COUNT_CLEAR, 0)
        await self.expect_counters({}, "after COUNT_CLEAR")
        await self.slotless_aborts([4])
        await self.expect_counters({"ABORTED": 1}, "after one more packet")
        await self.expect_status(tlm.IRQ_RECORD, "after one more packet")
        item = await self.read(tlm.REC0)
        expected = 1 << 31 | 4 | tlm.ABORTED << 8
        self.expect(item.rdata == expected, f"REC0 0x{item.rdata:08X}, expected 0x{expected:08X}")
        await self.write(tlm.IRQ_ENABLE, 0)


@pyuvm.test()
class RecordDropIrq(SectorTest):
    """A packet whose record is dropped at a full FIFO sets RECORD as well as RECORD_OVERFLOW."""

    async def body(self):
        tags = list(range(120, 120 + tlm.RECORD_DEPTH))
        for tag in tags:
            await self.push(tag, expect=True)
        await self.abort_queued(tags)
        await self.quiesce()
        await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_RECORD)
        await self.check_irq("with IRQ_STATUS cleared")

        await self.push(140, expect=True)
        await self.abort_queued([140])
        await self.quiesce()
        item = await self.read(tlm.IRQ_STATUS)
        expected = tlm.IRQ_RECORD | tlm.IRQ_RECORD_OVERFLOW
        self.expect(item.rdata == expected, f"IRQ_STATUS 0x{item.rdata:02X} after a packet whose record was "
                                            f"dropped, expected 0x{expected:02X}")
        await self.check_irq("with RECORD enabled after a packet whose record was dropped")
        item = await self.read(tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("RECORD_DROPS"))
        self.expect(item.rdata == 1, f"RECORD_DROPS {item.rdata}, expected 1")
        for tag in tags + [140]:
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class ErasureFlags(SectorTest):
    """Erasure flags on s_axis_tuser in two lanes of every beat at both ends of a sector, where the lanes matter."""

    lanes = (0, 1)
    stretches = ((0, 1599), (35264, 36863))

    async def body(self):
        params = self.stim.capped_params(2, 8, 4)
        sector = self.stim.striped_erasures(190, self.lanes, self.stretches)
        result = self.model_result(sector, params)
        self.require(result.status == GOOD, f"sector {result.status_name} with its own flags")
        samples, _ = tlm.unpack_beats(sector.data, sector.flags)
        length = len(samples)
        others = (("no flags", np.zeros(length, dtype=bool)),
                  ("mirrored lanes", self.stim.stripe([7 - lane for lane in self.lanes], self.stretches, length)),
                  ("next lanes", self.stim.stripe([lane + 1 for lane in self.lanes], self.stretches, length)))
        for name, erased in others:
            other = run_sector(samples, erased, params, keep_debug=False)
            self.require((other.status, other.passes, other.iterations, other.dataword)
                         != (result.status, result.passes, result.iterations, result.dataword),
                         f"the sector gives the same result with {name}")

        await self.set_params(params)
        await self.run_jobs([(190, False, False)], LINE)
        await self.send([sector])
        await self.quiesce()


@pyuvm.test()
class ZeroCaps(SectorTest):
    """PASS_CAP, ITER_CAP and BUDGET of zero each act as one, on one sector sent under three tags."""

    snr_db = 8.5

    # the caps with one field zero, and the same field at its largest value
    cases = (((0, 40, 3), (7, 40, 3)), ((6, 0, 10), (6, 63, 10)), ((6, 40, 0), (6, 40, 63)))

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        base = self.stim.sector(0)
        for index, (zero, largest) in enumerate(self.cases):
            tag = 195 + index
            sector = SectorItem("sector", tag, base.data, base.flags, True, None, f"caps {zero}")
            params = self.stim.capped_params(*zero)
            results = [self.model_result(sector, caps) for caps in (params, self.stim.capped_params(*largest))]
            summary = [(result.status, result.passes, result.iterations, result.dataword) for result in results]
            self.require(summary[0] != summary[1],
                         f"caps {zero}: {[(r.status_name, r.passes, r.iterations) for r in results]} with zero "
                         f"and with the largest value")
            await self.set_params(params)
            await self.run_jobs([(tag, False, False)], FULL)
            await self.send([sector])
            await self.quiesce()


@pyuvm.test()
class ResetAccessEdge(SectorTest):
    """Accesses set up before the block leaves reset wait while PREADY is low, end with PSLVERR two edges after
    it and have no effect."""

    async def reset_with_access(self, addr, write, data, lead):
        """Reset, with an access whose setup phase ends lead edges before the block leaves reset."""
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
            self.check_reset_outputs("in reset")
        dut.rst_n.value = 1
        task = None
        for edge in range(2):
            if edge == 1 - lead:
                task = cocotb.start_soon(self.apb.access(addr, write, data, gap=0))
            await RisingEdge(dut.clk)
            self.check_reset_outputs("before the second edge after reset")
        leave = cycle_now()
        self.model.left_reset(leave)
        item = await task
        self.expect(item.slverr == 1 and item.cycle == leave + 2 and item.waits == 1 + lead,
                    f"{item} set up {lead} edges before the block left reset at cycle {leave} completed at "
                    f"cycle {item.cycle} after {item.waits} wait states, expected PSLVERR at cycle {leave + 2}")
        return item

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.push(5, expect=True)
        normal = list(tlm.STAGING_NORMAL + 4 * index for index in range(8))
        cases = ((tlm.JOB_PUSH, True, 6, 0), (normal[7], True, 0x3F3F0707, 1), (tlm.ID, False, 0, 0),
                 (tlm.JOB_PUSH, True, 7, 1), (normal[0], True, 0x01010101, 0), (tlm.IRQ_ENABLE, True, tlm.IRQ_MASK, 1))
        for addr, write, data, lead in cases:
            await self.reset_with_access(addr, write, data, lead)
            await self.cycles(8)

        # reset emptied the queue, and the accesses left every register at its reset value
        await self.quiesce()
        item = await self.read(tlm.STATUS)
        self.expect(item.rdata & 0x1F == 0, f"STATUS 0x{item.rdata:08X} after reset, expected no queued job")
        for addr, value in zip(normal, tlm.TOP_RESET_REGS):
            item = await self.read(addr)
            self.expect(item.rdata == value, f"register 0x{addr:03X} 0x{item.rdata:08X}, expected 0x{value:08X}")
        item = await self.read(tlm.IRQ_ENABLE)
        self.expect(item.rdata == 0, f"IRQ_ENABLE 0x{item.rdata:02X}, expected 0")
        for tag in (5, 6, 7):
            await self.push(tag, expect=True)
        await self.setup_channel()
        await self.cycles(PUSH_LEAD)
        await self.send([self.stim.sector(6)])
        await self.quiesce()
        for tag in (5, 7):
            await self.abort(tag)
        await self.quiesce()
        for tag in (5, 7):
            await self.write(tlm.TAG_UNRESERVE, tag)


@pyuvm.test()
class RecoverRules(SectorTest):
    """RECOVER onto its own held tag, RELEASE and RECOVER of a queued tag, and SECTORS beside a recovery job."""

    async def expect_sectors(self, count, when):
        await self.quiesce()
        item = await self.read(tlm.COUNTERS + 4 * tlm.COUNTER_NAMES.index("SECTORS"))
        self.expect(item.rdata == count, f"SECTORS {item.rdata} {when}, expected {count}")

    async def expect_status(self, queued, held, when):
        await self.quiesce()
        item = await self.read(tlm.STATUS)
        seen = (item.rdata & 0x1F, bin(item.rdata >> 16 & ALL_SLOTS).count("1"))
        self.expect(seen == (queued, held), f"STATUS 0x{item.rdata:08X} {when}, expected {queued} queued and "
                                            f"{held} held")

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        fast = self.stim.fast_fail_params()
        held = self.stim.sector(40, NOISE)
        result = self.model_result(held, fast)
        self.require(result.status == FAILED, f"noise sector {result.status_name}")
        await self.set_params(fast)
        await self.set_recovery_params(fast)
        await self.run_jobs([(40, False, True), (41, True, False)], FULL)
        await self.send([held])
        await self.expect_status(1, 1, "with tag 40 held and tag 41 queued")

        # the held tag is in use, and a queued tag is not held
        await self.recover(40, 40, expect=False)
        item = await self.write(tlm.RELEASE, 41)
        self.expect(item.slverr, "RELEASE of queued tag 41 accepted")
        await self.recover(41, 42, expect=False)
        await self.expect_status(1, 1, "after the rejected RECOVER and RELEASE")

        # an accepted RECOVER frees the held tag, and the new tag is in use while the job runs
        await self.recover(40, 42, expect=True)
        await self.push(42, expect=False)
        await self.cycles(PUSH_LEAD)
        await self.push(40, expect=True)
        await self.expect_status(2, 1, "with recovery job 42 held again")
        await self.expect_sectors(1, "after one bound sector and one recovery job")
        item = await self.write(tlm.RELEASE, 42)
        self.expect(not item.slverr, "RELEASE of held tag 42 rejected")

        # the queued jobs still bind, in-order 41 first
        await self.send([self.stim.sector(41), self.stim.sector(40)])
        await self.expect_sectors(3, "after three bound sectors and one recovery job")


@pyuvm.test()
class EncoderOverlap(EncoderTest):
    """The encoder takes the next payload while it sends the previous codeword."""

    async def body(self):
        self.encoder.sink.ready_probability = 1.0
        self.encoder.source.gap_probability = 0.0
        await self.cycles(32)
        payloads = [self.payload() for _ in range(3)]
        await self.encode(payloads)
        await self.quiesce()
        codewords = self.env.scoreboard.codewords
        self.expect(len(codewords) == len(payloads), f"{len(codewords)} codewords, expected {len(payloads)}")
        for index, (payload, (_, last)) in enumerate(zip(payloads[1:], codewords)):
            self.expect(payload.first_cycle is not None and payload.first_cycle < last,
                        f"payload {index + 1} started at cycle {payload.first_cycle}, after codeword {index} "
                        f"ended at cycle {last}")


@pyuvm.test()
class WindowBounds(RecoveryTest):
    """Erasure windows take in their first and last samples, seen in a recovery whose result moves with every bound."""

    asperity = 20000
    windows = ((20000, 20999), (21001, 21223))

    async def body(self):
        fast = self.stim.fast_fail_params()
        sector = self.stim.asperity_sector(64, self.asperity)
        samples, erased = tlm.unpack_beats(sector.data, sector.flags)

        def outcome(windows):
            result = run_sector(samples, erased, fast, erasure_windows=windows, keep_debug=False)
            return result.status, result.unsat, result.dataword

        result = self.model_result(sector, fast)
        self.require(result.status == FAILED, f"sector {result.status_name} at caps of one")
        expected = outcome(self.windows)
        for index in range(2):
            for end in range(2):
                for step in (-1, 1):
                    moved = [list(window) for window in self.windows]
                    moved[index][end] += step
                    self.require(outcome([tuple(window) for window in moved]) != expected,
                                 f"windows {moved} give the result of {self.windows}")

        await self.set_params(fast)
        await self.set_recovery_params(fast)
        await self.run_jobs([(64, False, True)], FULL)
        await self.send([sector])
        await self.quiesce()
        for index, (first, last) in enumerate(self.windows):
            await self.set_window(index, first, last)
        await self.write(tlm.EW_CTRL, 3)
        await self.recover(64, 65, expect=True)
        await self.quiesce()
        item = await self.write(tlm.RELEASE, 65)
        self.expect(not item.slverr, "RELEASE of the failed recovery job rejected")


@pyuvm.test()
class RecordPopMeet(SectorTest):
    """REC_POP swept across the record push of a slotless abort, with one older record waiting."""

    # every lag of REC_POP behind the last beat of the packet in this range is tried
    lags = range(-2, 20)

    async def slotless(self, tag):
        await self.push(tag, expect=True)
        await self.abort_queued([tag])
        await self.write(tlm.TAG_UNRESERVE, tag)

    async def body(self):
        tag, older = 200, 201
        await self.slotless(older)
        seen = set()
        for round_ in range(96):
            if seen.issuperset(self.lags):
                break
            await self.cycles(PUSH_LEAD)
            await self.push(tag, expect=True)
            await self.abort(tag, gap=0)
            await self.cycles(round_ % 24)
            pop = await self.write(tlm.REC_POP, 0, gap=0)
            await self.quiesce()
            seen.add(pop.cycle - self.left_cycle(tag))

            # the pop took the older record whichever edge the push came on
            item = await self.read(tlm.REC0)
            expected = 1 << 31 | tag | tlm.ABORTED << 8
            self.expect(item.rdata == expected, f"REC0 0x{item.rdata:08X} with REC_POP {round_ % 24} cycles after "
                                                f"the abort of tag {tag}, expected 0x{expected:08X}")
            await self.write(tlm.REC_POP, 0)
            item = await self.read(tlm.REC0)
            self.expect(not item.rdata >> 31, f"REC0 0x{item.rdata:08X} valid after the record of tag {tag} was "
                                              f"popped")
            await self.write(tlm.TAG_UNRESERVE, tag)
            await self.slotless(older)

        self.logger.info(f"REC_POP minus last beat of the packet: {sorted(seen)}")
        missing = sorted(set(self.lags) - seen)
        self.require(not missing, f"REC_POP never {missing} cycles after the last beat of the packet")
