import copy
import random

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from env import cover, save_metrics
from gating import GateMonitor
from mtmodel import tlm
from mtmodel.params import MODE_JOINT, MODE_READER0, MODE_READER1, RESET_READER1_REGS
from mtmodel.sector import FAILED, GOOD
from stimulus import EW_BOTH, EW_READER0, EW_READER1, JointStimulus, reader_regs
from stream import FULL
from test_top import (ALL_SLOTS, LINE_CYCLES_PER_SECTOR, MAX_AVERAGE_ITERATIONS, MAX_AVERAGE_PASSES,
                      MAX_CYCLES_PER_ITERATION, SectorTest, seed_for)
from timing import cycle_now

READER_MODE_OFFSET = 0x1C
READER_BLOCK_REGS = 8

# operating points of the two-reader channel; the tests check the load they need with the model
JOINT_CI_SNR_DB = 6.25
JOINT_STREAM_SNR_DB = 6.25
JOINT_STREAM_JITTER = 0.05
JOINT_STREAM_SECTORS = 24

# flagged stretches on one reader or both, where the other reader carries the bits alone
ERASURE_LENGTH = 400


def tuser_passes(user):
    return tlm.tuser_fields(user)["passes"]


class ReaderTest(SectorTest):
    """Sectors from the two-reader channel, with both blocks of a parameter set written."""

    snr_db = JOINT_CI_SNR_DB
    jitter = 0.0

    def start_of_simulation_phase(self):
        random.seed(seed_for(type(self).__name__))
        self.stim = JointStimulus(seed_for(type(self).__name__), self.snr_db, self.jitter)

    async def write_set(self, params, recovery=False, apply=True):
        """Stages both blocks of a set, then APPLY copies them together."""
        base, reader_base = ((tlm.STAGING_RECOVERY, tlm.READER1_STAGING_RECOVERY) if recovery
                             else (tlm.STAGING_NORMAL, tlm.READER1_STAGING_NORMAL))
        for index, value in enumerate(params.to_regs()):
            await self.write(base + 4 * index, value)
        for index, value in enumerate(reader_regs(params)):
            await self.write(reader_base + 4 * index, value)
        if apply:
            await self.write(tlm.APPLY, 2 if recovery else 1)

    async def set_params(self, params, apply=True):
        await self.write_set(params, apply=apply)

    async def set_recovery_params(self, params):
        await self.write_set(params, recovery=True)

    def model_result(self, item, params=None, windows=()):
        return self.stim.result(item, params or self.stim.params, windows)

    def differs(self, first, second):
        return (first.status, first.passes, first.iterations, first.dataword) \
            != (second.status, second.passes, second.iterations, second.dataword)

    def packet_user(self, tag):
        users = [user for _, _, user, _ in self.env.scoreboard.packets if user & 0xFF == tag]
        return users[-1] if users else None

    @staticmethod
    def alike_pair(results):
        """The two sectors farthest apart that the model decodes in the same passes and iterations."""
        work = [(result.passes, result.iterations) for result in results]
        pairs = [(first, last) for first in range(len(work)) for last in range(first + 1, len(work))
                 if work[first] == work[last]]
        return max(pairs, key=lambda pair: pair[1] - pair[0], default=None)

    def measure_stream(self, sectors, pair):
        """Stalls after the first sector, the input and output cycles per sector, the first latency."""
        count = len(sectors)
        first_end = sectors[0].last_cycle
        stalls = [c for c in self.source.stalls if c > first_end]
        input_rate = (sectors[-1].first_cycle - sectors[0].first_cycle) / (count - 1)
        done = sorted(c for _, c, _, _ in self.env.scoreboard.packets)
        spacing = (done[-1] - done[0]) / (count - 1) if len(done) > 1 else None

        # Packets leave a sector's decoding time after its last beat, so the output rate is taken between
        # two sectors with the same decoding work. Between any two sectors, each iteration more in the
        # later one would add about 425 cycles to the spacing without any sector waiting.
        left = [self.left_cycle(sector.tag) for sector in sectors]
        first, last = pair
        output_rate = ((left[last] - left[first]) / (last - first)
                       if left[first] is not None and left[last] is not None else None)
        return stalls, input_rate, output_rate, spacing, done[0] - first_end

    async def stream(self, count, flagged):
        """Joint-mode sectors at line rate with no backpressure, checked for load, stalls and rate."""
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        sectors = [self.stim.sector(tag, flagged=flagged.get(tag, ())) for tag in range(count)]

        # the stimulus must be at the load of use case 1 before any of it is sent
        planned = [self.model_result(sector) for sector in sectors]
        passes = sum(result.passes for result in planned) / count
        iterations = sum(result.iterations for result in planned) / count
        alone = [self.model_result(sector, self.stim.with_mode(self.stim.params, MODE_READER0))
                 for sector in sectors]
        alone_iterations = sum(result.iterations for result in alone) / count
        self.logger.info(f"{count} joint sectors at {self.snr_db} dB, jitter {self.jitter}: model averages "
                         f"{passes:.3f} passes and {iterations:.3f} iterations, reader 0 alone "
                         f"{alone_iterations:.3f} iterations")
        self.require(passes <= MAX_AVERAGE_PASSES and iterations <= MAX_AVERAGE_ITERATIONS,
                     f"model averages {passes:.3f} passes and {iterations:.3f} iterations over the stimulus")
        self.require(alone_iterations > iterations,
                     f"reader 0 alone averages {alone_iterations:.3f} iterations, no more than joint detection")

        pair = self.alike_pair(planned)
        self.require(pair is not None and pair[1] - pair[0] >= count // 2,
                     f"no two sectors at least {count // 2} apart decode alike in the model, closest {pair}")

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

        stalls, input_rate, output_rate, spacing, latency = self.measure_stream(sectors, pair or (0, count - 1))
        results = [self.model.result(sector) for sector in self.model.sectors if sector.tag < count]
        passes = sum(result.passes for result in results) / len(results)
        iterations = sum(result.iterations for result in results) / len(results)
        _, layers, per_iteration = self.iteration_cycles()
        self.logger.info(f"{count} sectors: {len(stalls)} stall cycles after the first sector, "
                         f"{input_rate:.1f} input and {output_rate} output cycles per sector between tags "
                         f"{pair}, {spacing} cycles between the first and the last packet per sector, first "
                         f"sector latency {latency} cycles, model average {passes:.3f} passes and {iterations:.3f} "
                         f"iterations, decoder {per_iteration} cycles per iteration over {layers} layers")
        save_metrics(type(self).__name__, {
            "sectors": count, "snr_db": self.snr_db, "jitter": self.jitter,
            "stalls_after_first": len(stalls), "input_cycles_per_sector": input_rate,
            "output_cycles_per_sector": output_rate, "output_pair": pair, "first_to_last_spacing": spacing,
            "first_latency": latency,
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
class JointStream(ReaderTest):
    """Joint-mode sectors at line rate, with flagged erasures on reader 0, on reader 1 and on both."""

    async def body(self):
        flagged = {1: ((0, 9000, ERASURE_LENGTH),), 2: ((1, 21000, ERASURE_LENGTH),),
                   3: ((0, 30000, ERASURE_LENGTH), (1, 30000 + ERASURE_LENGTH // 2, ERASURE_LENGTH))}
        await self.stream(5, flagged)


@pyuvm.test()
class JointStreamLineRate(ReaderTest):
    """24 joint-mode sectors with jitter at line rate, at the lowest SNR within the load of use case 1."""

    snr_db = JOINT_STREAM_SNR_DB
    jitter = JOINT_STREAM_JITTER

    async def body(self):
        await self.stream(JOINT_STREAM_SECTORS, {})


@pyuvm.test()
class Reader1Sector(ReaderTest):
    """A reader-1 sector between joint sectors, with random data and flags on reader 0's lanes."""

    # reader 1 alone decodes at this SNR
    snr_db = 9.5

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        joint = self.stim.params
        alone = self.stim.fitted(MODE_READER1)
        first = self.stim.sector(10)
        second = self.stim.sector(11, junk=(0,), label="reader 1, junk on reader 0")
        third = self.stim.sector(12, flagged=((1, 5000, ERASURE_LENGTH),))

        # reader 1 alone decodes, and reader 0's junk breaks any other mode
        result = self.model_result(second, alone)
        self.require(result.status == GOOD, f"reader-1 sector {result.status_name} in reader-1 mode")
        for mode in (MODE_READER0, MODE_JOINT):
            other = self.model_result(second, self.stim.with_mode(joint, mode))
            self.require(other.status != GOOD, f"reader-1 sector {other.status_name} in mode {mode}")
        for sector in (first, third):
            result = self.model_result(sector)
            self.require(result.status == GOOD, f"tag {sector.tag} {result.status_name} in joint mode")

        await self.set_params(joint)
        await self.run_jobs([(10, False, False), (11, True, False), (12, True, False)], FULL)
        await self.send([first])
        await self.set_params(alone)
        await self.send([second])
        await self.set_params(joint)
        await self.send([third])
        await self.quiesce()


@pyuvm.test()
class ModeApplyBetweenPasses(ReaderTest):
    """APPLY of reader-0 mode between pass 1 and pass 2 of a joint sector; the sector keeps joint mode."""

    # the parameters are fitted at 9 dB, and the two sectors come from 5.5 dB, where they need several passes
    snr_db = 9.0
    multi_pass_snr_db = 5.5

    # cycles after the last beat: pass 1 is under way, and pass 2 waits for the decoder's first invocation
    apply_delay = 1000

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        joint = self.stim.capped_params(6, 40, 10)
        reader0 = self.stim.with_mode(joint, MODE_READER0)
        hard = self.stim.sector(40, snr_db=self.multi_pass_snr_db, label="multi-pass")
        later = self.stim.sector(41, snr_db=self.multi_pass_snr_db, label="after APPLY")

        # the first sector needs a second pass in joint mode, and either sector decodes otherwise in reader-0 mode
        results = [self.model_result(sector, params) for sector in (hard, later) for params in (joint, reader0)]
        self.logger.info("model: " + ", ".join(f"{r.status_name} {r.passes} passes {r.iterations} iterations"
                                              for r in results))
        self.require(results[0].passes >= 2 and results[0].status == GOOD,
                     f"tag 40 {results[0].status_name} after {results[0].passes} passes in joint mode")
        self.require(self.differs(results[0], results[1]), "tag 40 gives the same result in reader-0 mode")
        self.require(self.differs(results[2], results[3]), "tag 41 gives the same result in joint mode")
        self.require(self.stim.later_passes_matter(hard, joint, reader0),
                     "tag 40 gives the same result with its later passes in reader-0 mode")

        await self.set_params(joint)
        await self.write(tlm.READER1_STAGING_NORMAL + READER_MODE_OFFSET, MODE_READER0)
        await self.run_jobs([(40, False, False), (41, False, False)], FULL)
        await self.send([hard])
        await self.cycles(self.apply_delay)
        item = await self.write(tlm.APPLY, 1)
        self.expect(self.left_cycle(40) is None, f"tag 40 left before the APPLY at cycle {item.cycle}")
        await self.send([later])
        await self.quiesce()

        user = self.packet_user(40)
        passes = None if user is None else tuser_passes(user)
        self.expect(passes is not None and passes >= 2, f"tag 40 left after {passes} passes, expected 2 or more")
        self.logger.info(f"APPLY at cycle {item.cycle}, {item.cycle - hard.last_cycle} cycles after the last beat "
                         f"of tag 40, which left after {passes} passes")


@pyuvm.test()
class RecoveryReaderWindow(ReaderTest):
    """A recovery with an erasure window on reader 1 only, the recovery set and windows changed right after RECOVER."""

    asperity = 20000
    length = 2000

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        normal = self.stim.capped_params(2, 8, 4)
        captured = self.stim.params
        changed = self.stim.with_mode(self.stim.retargeted(captured), MODE_READER0)
        window = (self.asperity, self.asperity + self.length - 1)
        sector = self.stim.sector(60, asperity=((1, self.asperity, self.length),), label="asperity on reader 1")

        # the job must run with the set and the reader select of its RECOVER, and any other gives another result
        first = self.model_result(sector, normal)
        right = self.model_result(sector, captured, [window + (EW_READER1,)])
        others = {"the set applied after RECOVER": self.model_result(sector, changed, [window + (EW_READER1,)]),
                  "the window on reader 0": self.model_result(sector, captured, [window + (EW_READER0,)]),
                  "the window on both readers": self.model_result(sector, captured, [window + (EW_BOTH,)]),
                  "no window": self.model_result(sector, captured)}
        self.require(first.status == FAILED, f"tag 60 {first.status_name} under the normal set")
        self.require(right.status == GOOD, f"recovery {right.status_name} with the window on reader 1")
        for name, other in others.items():
            self.require(self.differs(right, other), f"the recovery gives the same result with {name}")

        await self.set_params(normal)
        await self.set_recovery_params(captured)
        await self.run_jobs([(60, False, True)], FULL)
        await self.send([sector])
        await self.quiesce()

        # the staged recovery set is applied, and the window moved, right after RECOVER
        await self.write_set(changed, recovery=True, apply=False)
        await self.set_window(0, *window)
        await self.write(tlm.EW_READERS, EW_READER1)
        await self.write(tlm.EW_CTRL, 1)
        item = await self.recover(60, 61, expect=True)
        await self.write(tlm.APPLY, 2, gap=0)
        await self.write(tlm.EW_READERS, EW_READER0, gap=0)
        await self.set_window(0, 100, 2099)
        cover("reader_erasure", "reader1")
        await self.quiesce()
        self.expect(self.left_cycle(61) is not None and self.left_cycle(61) > item.cycle,
                    f"recovery job 61 left at cycle {self.left_cycle(61)}, RECOVER at cycle {item.cycle}")

        # the active recovery set is the one applied after RECOVER
        for index in range(READER_BLOCK_REGS):
            await self.read(tlm.READER1_ACTIVE_RECOVERY + 4 * index)


@pyuvm.test()
class ReaderRegisters(ReaderTest):
    """CAPS, EW_READERS and the reader-1 blocks: reset values, masks, read-only active blocks, APPLY, ID."""

    async def read_expect(self, addr, value, when):
        item = await self.read(addr)
        self.expect(not item.slverr and item.rdata == value,
                    f"read 0x{addr:03X} 0x{item.rdata:08X} PSLVERR {item.slverr} {when}, expected 0x{value:08X}")
        return item

    async def body(self):
        blocks = (tlm.READER1_STAGING_NORMAL, tlm.READER1_STAGING_RECOVERY, tlm.READER1_ACTIVE_NORMAL,
                  tlm.READER1_ACTIVE_RECOVERY)

        # reset values
        await self.read_expect(tlm.ID, tlm.ID_VALUE, "after reset")
        await self.read_expect(tlm.CAPS, tlm.CAPS_VALUE, "after reset")
        await self.read_expect(tlm.EW_READERS, 0, "after reset")
        for base in blocks:
            for index, value in enumerate(RESET_READER1_REGS):
                await self.read_expect(base + 4 * index, value, "after reset")

        # random staging, with every field mask and the unused mode 3
        staged = {}
        for base in (tlm.READER1_STAGING_NORMAL, tlm.READER1_STAGING_RECOVERY):
            for index in range(READER_BLOCK_REGS):
                staged[base + 4 * index] = random.getrandbits(32)
                await self.write(base + 4 * index, staged[base + 4 * index])
        await self.write(tlm.READER1_STAGING_RECOVERY + READER_MODE_OFFSET, 3)
        await self.write(tlm.EW_READERS, random.getrandbits(32))
        for addr in sorted(staged):
            await self.read(addr)
        await self.read(tlm.EW_READERS)
        for base in (tlm.READER1_ACTIVE_NORMAL, tlm.READER1_ACTIVE_RECOVERY):
            for index, value in enumerate(RESET_READER1_REGS):
                await self.read_expect(base + 4 * index, value, "before APPLY")

        # APPLY copies the reader-1 block with the rest of its set, read in the very next access
        for bit, (base, reader_base) in ((1, (tlm.ACTIVE_NORMAL, tlm.READER1_ACTIVE_NORMAL)),
                                         (2, (tlm.ACTIVE_RECOVERY, tlm.READER1_ACTIVE_RECOVERY))):
            await self.write(tlm.STAGING_NORMAL if bit == 1 else tlm.STAGING_RECOVERY, random.getrandbits(32))
            await self.write(tlm.APPLY, bit)
            for index in range(READER_BLOCK_REGS):
                await self.read(reader_base + 4 * index, gap=0)
            await self.read(base, gap=0)
        item = await self.read(tlm.READER1_ACTIVE_RECOVERY + READER_MODE_OFFSET)
        self.expect(item.rdata == 3, f"READER_MODE of the active recovery set 0x{item.rdata:08X}, expected 3")

        # the active blocks and CAPS are read-only, ID keeps its value
        for base in (tlm.READER1_ACTIVE_NORMAL, tlm.READER1_ACTIVE_RECOVERY):
            for index in range(READER_BLOCK_REGS):
                await self.write(base + 4 * index, random.getrandbits(32))
                await self.read(base + 4 * index)
        await self.write(tlm.CAPS, 0xFFFFFFFF)
        await self.write(tlm.ID, 0)
        await self.read_expect(tlm.CAPS, tlm.CAPS_VALUE, "after a write")
        await self.read_expect(tlm.ID, tlm.ID_VALUE, "after a write")

        # neighbours of the new registers stay unmapped
        for addr in (0x020, 0x134, 0x1FC, 0x280, 0x2FC, 0x211, 0x600, 0xA40, 0x012):
            await self.read(addr)
            await self.write(addr, 0xFFFFFFFF)

        # EW_READERS writes as a whole word and keeps its four bits
        for value in (0x0, 0x5, 0xA, 0xF, 0xFFFFFFF0):
            await self.write(tlm.EW_READERS, value)
            await self.read(tlm.EW_READERS)


@pyuvm.test()
class ResetUnderTrafficJoint(ReaderTest):
    """Reset with six joint sectors held in the slots, then joint traffic, with READER_MODE read in the first cycle."""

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
        item = await self.read(tlm.STATUS)
        busy = item.rdata >> 8 & ALL_SLOTS
        self.require(busy == ALL_SLOTS, f"STATUS 0x{item.rdata:08X} before the reset, expected six busy slots")
        cover("reset", "slots_full")
        await self.reset()
        leave = cycle_now()

        # the mode is back at reader 0 in the first cycle after reset, with a sample beat waiting
        cover("after_reset", "apb")
        cover("after_reset", "stream")
        self.env.output.sink.ready_probability = 0.8
        item = await self.read(tlm.READER1_STAGING_NORMAL + READER_MODE_OFFSET, gap=0)
        self.expect(item.rdata == MODE_READER0 and item.cycle == leave + 2,
                    f"READER_MODE 0x{item.rdata:08X} read at cycle {item.cycle}, reset ended at cycle {leave}")
        await sender
        await self.read(tlm.READER1_ACTIVE_NORMAL + READER_MODE_OFFSET)

        # joint traffic again
        await self.setup_channel()
        await self.run_jobs([(50, True, False), (57, False, False)], FULL)
        await self.send([self.stim.sector(50), self.stim.sector(57, flagged=((1, 100, ERASURE_LENGTH),))])
        await self.quiesce()


@pyuvm.test()
class ApplyModeEdge(ReaderTest):
    """APPLY of a new reader mode and reader 1 block ending one edge after, on, and one edge before a start beat."""

    snr_db = 9.0
    caps = (4, 16, 5)
    # start beat edge minus APPLY edge, and the SNR of the sector, which needs two passes or more with its set
    cases = ((-1, 6.0), (0, 9.0), (1, 9.0))
    first_tag = 20

    def sets(self):
        """Active sets in turn, each with another reader mode and another reader 1 target or DSHIFT."""
        joint = self.stim.capped_params(*self.caps)
        taps = joint.taps1

        def variant(mode, taps1, dshift1):
            params = copy.deepcopy(joint)
            params.mode = mode
            params.taps1 = taps1
            params.dshift1 = dshift1
            return params

        return [joint, variant(MODE_READER1, list(taps), 0),
                variant(MODE_JOINT, [taps[0] + 1, taps[1], taps[2] + 2, 0, 1], 2),
                variant(MODE_READER1, [taps[0], taps[1] + 1, taps[2] + 1, 1, 0], joint.dshift1)]

    @staticmethod
    def with_mode_of(params, other):
        changed = copy.deepcopy(params)
        changed.mode = other.mode
        return changed

    @staticmethod
    def with_reader1_of(params, other):
        changed = copy.deepcopy(params)
        changed.taps1 = list(other.taps1)
        changed.np1 = [list(pair) for pair in other.np1]
        changed.dshift1 = other.dshift1
        return changed

    def check_stimulus(self, sector, expected, other):
        """The sector's set gives a result of two passes or more that the other set, its mode or its block would change."""
        result = self.model_result(sector, expected)
        self.require(result.passes >= 2, f"tag {sector.tag} {result.status_name} after {result.passes} passes")
        others = {"the other set": other, "the other mode": self.with_mode_of(expected, other),
                  "the other reader 1 block": self.with_reader1_of(expected, other)}
        for name, params in others.items():
            self.require(self.differs(result, self.model_result(sector, params)),
                         f"tag {sector.tag} gives the same result with {name}")
        return result

    async def start_at(self, sector, offset):
        """APPLY ends two edges after it starts, and the start beat is taken one edge after the gate opens."""
        sector.gate = Event()
        sender = self.start_send([sector])
        await self.wait_for(lambda: self.dut.s_axis_tready.value == 1)
        await RisingEdge(self.dut.clk)
        apply_task = cocotb.start_soon(self.write(tlm.APPLY, 1, gap=0))
        for _ in range(1 + offset):
            await RisingEdge(self.dut.clk)
        sector.gate.set()
        item = await apply_task
        await sender
        return item

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL
        sets = self.sets()
        tags = [self.first_tag + index for index in range(len(self.cases))]
        sectors = [self.stim.sector(tag, snr_db=snr) for tag, (_, snr) in zip(tags, self.cases)]
        results = []
        for index, (sector, (offset, _)) in enumerate(zip(sectors, self.cases)):
            old, new = sets[index], sets[index + 1]
            expected, other = (new, old) if offset > 0 else (old, new)
            results.append((expected, self.check_stimulus(sector, expected, other)))

        await self.set_params(sets[0])
        await self.run_jobs([(tag, False, False) for tag in tags], FULL)
        for index, (sector, (offset, _)) in enumerate(zip(sectors, self.cases)):
            expected, result = results[index]
            await self.write_set(sets[index + 1], apply=False)
            await self.quiesce()
            item = await self.start_at(sector, offset)

            # the edges as the monitors saw them
            bound = [entry for entry in self.model.sectors if entry.tag == sector.tag]
            apply_edge = self.model.active_history[-1][0]
            start_edge = bound[-1].start_cycle if bound else None
            self.require(apply_edge == item.cycle and start_edge is not None and start_edge - apply_edge == offset,
                         f"tag {sector.tag}: APPLY ended at cycle {apply_edge}, start beat taken at cycle "
                         f"{start_edge}, expected {offset} edges apart")
            cover("apply_offset", offset)
            which = "new" if offset > 0 else "old"
            self.expect(bound and bound[-1].params == expected,
                        f"tag {sector.tag}: the model does not give the sector the {which} set, with the start beat "
                        f"{offset} edges from APPLY")
            await self.quiesce()

            user = self.packet_user(sector.tag)
            seen = None if user is None else tlm.tuser_fields(user)
            want = {"status": result.status, "passes": result.passes, "iterations": result.iterations,
                    "unsat": result.unsat}
            self.expect(seen is not None and {key: seen[key] for key in want} == want,
                        f"tag {sector.tag}, start beat {offset} edges from APPLY: packet {seen}, expected {want} "
                        f"with the {which} set")
            self.logger.info(f"tag {sector.tag}: APPLY at cycle {item.cycle}, start beat at cycle {start_edge}, "
                             f"mode {bound[-1].params.mode if bound else None}, {result.status_name} after "
                             f"{result.passes} passes and {result.iterations} iterations")
        for index in range(READER_BLOCK_REGS):
            await self.read(tlm.READER1_ACTIVE_NORMAL + 4 * index)
