import copy

import cocotb
import pyuvm
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge

from env import cover, save_metrics
from mtmodel import tlm
from mtmodel.channel import ThermalAsperity, fit_predictors, fit_two_reader_predictors
from mtmodel.params import MODE_READER0, MODE_READER1
from mtmodel.sector import ABORTED, FAILED, FORMAT_ERROR, GOOD
from mtmodel.sector import MISCORRECTED as MISCORRECTED_STATUS
from stimulus import MISCORRECTED, NOISE, JointStimulus
from stream import FULL, LINE
from stream_sweep import JITTER as STREAM_JITTER
from stream_sweep import SECTORS as STREAM_SECTORS
from test_readers import JOINT_STREAM_JITTER, JOINT_STREAM_SNR_DB, ReaderTest
from test_top import (ALL_SLOTS, GRANT_LATENCY, HARD_SNR_DB, LINE_CYCLES_PER_SECTOR, NUM_SLOTS, PUSH_LEAD,
                      SectorTest, seed_for)
from timing import cycle_now

EN0 = 0b01
EN1 = 0b10
BOTH = 0b11

# the use-case-1 operating point of the stream tests
STREAM_SNR_DB = 9.25

# At the use-case-1 point the fitted predictors are all within one LSB of zero, so the tests that need
# the adaptation to move use this noisier channel, where the fit reaches six LSB and zero predictors
# still decode.
MOVING_SNR_DB = 12.0
MOVING_JITTER = 0.15
JOINT_MOVING_SNR_DB = 10.0
JOINT_MOVING_JITTER = 0.20

TRAINING_TARGET = 2300
CONVERGENCE_SECTORS = 24

# a record reader every few hundred cycles keeps the 16-deep FIFO from dropping
POP_INTERVAL = 256
IDLE_POLL = 64
IDLE_LIMIT = 60_000

# cycles to wait for a packet, past a full decode at the caps
PACKET_WAIT = 120_000

# a packet held at the output while the slots behind it decode
HOLD_CYCLES = 30_000


def ctrl_word(readers, mu=tlm.LMS_MU_RESET):
    return readers | mu << tlm.LMS_MU_LSB


def signed5(value):
    value &= 0x1F
    return value - 32 if value & 0x10 else value


def coefficients(regs):
    """The eight (p1, p2) sets of four predictor registers."""
    pairs = []
    for value in regs:
        for half in range(2):
            pairs.append((signed5(value >> 16 * half), signed5(value >> (16 * half + 8))))
    return pairs


def zeroed(params):
    changed = copy.deepcopy(params)
    changed.np = [[0, 0] for _ in range(8)]
    changed.np1 = [[0, 0] for _ in range(8)]
    return changed


def pairs_of(sets):
    return [tuple(pair) for pair in sets]


def distance(first, second):
    return max(abs(a - b) for pair_a, pair_b in zip(first, second) for a, b in zip(pair_a, pair_b))


def rec_status(rec0):
    return rec0 >> 8 & 7


def rec_trained(rec1):
    return bool(rec1 >> tlm.REC1_TRAINED_BIT & 1)


def rec_version(rec1):
    return rec1 >> tlm.REC1_VERSION_LSB & tlm.REC1_VERSION_MASK


class LmsTest(SectorTest):
    """Sectors with the adaptation on, records read as they come, and the predictors read back at the end."""

    snr_db = MOVING_SNR_DB
    jitter = MOVING_JITTER

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.popping = False
        self.pop_lock = Lock()
        self.pop_task = None
        self.polling = False
        self.versions = []
        self.records = []

    # registers

    async def lms_ctrl(self, readers, mu=tlm.LMS_MU_RESET, gap=None):
        return await self.write(tlm.LMS_CTRL, ctrl_word(readers, mu), gap)

    async def version(self, gap=None):
        item = await self.read(tlm.LMS_STATUS, gap)
        return item.rdata & tlm.LMS_VERSION_MASK

    async def read_predictors(self):
        """Both readers' active predictor sets; the model checks every read."""
        sets = []
        for base in (tlm.ACTIVE_NORMAL, tlm.READER1_ACTIVE_NORMAL):
            regs = [(await self.read(base + 4 * index)).rdata for index in tlm.NP_REGS]
            sets.append(coefficients(regs))
        return sets

    def model_predictors(self):
        """The model's active predictor sets now, once it knows the version exactly."""
        cycle = cycle_now()
        versions = self.model.lms_candidates(cycle)
        if versions is None or len(versions) != 1:
            self.expect(False, f"the model cannot place the version now, candidates {versions}")
            return None
        return [list(pairs) for pairs in self.model.lms_predictors(cycle, versions[0])]

    async def check_predictors(self, when):
        sets = await self.read_predictors()
        expected = self.model_predictors()
        if expected is not None:
            self.expect(sets == expected, f"active predictors {when}: {sets}, the model has {expected}")
        return sets

    # records

    def start_popping(self):
        self.popping = True
        if self.pop_task is None:
            self.pop_task = cocotb.start_soon(self.pop_loop())

    async def pause_popping(self):
        self.popping = False
        async with self.pop_lock:
            pass

    async def pop_loop(self):
        while True:
            if self.popping:
                await self.pop_records()
            await self.cycles(POP_INTERVAL)

    async def pop_records(self):
        async with self.pop_lock:
            for _ in range(tlm.RECORD_DEPTH + 1):
                item = await self.read(tlm.REC0)
                if not item.rdata >> 31:
                    return
                rec1 = await self.read(tlm.REC1)
                self.records.append((item.rdata, rec1.rdata))
                await self.write(tlm.REC_POP, 0)

    def record_of(self, tag):
        records = [(rec0, rec1) for rec0, rec1 in self.records if rec0 & 0xFF == tag]
        return records[-1] if records else (None, None)

    # training

    def start_polling(self, gap=0):
        self.polling = True
        cocotb.start_soon(self.poll_versions(gap))

    async def poll_versions(self, gap):
        """VERSION read after read, with the cycle at which each new value was first seen."""
        while self.polling:
            item = await self.read(tlm.LMS_STATUS, gap=gap)
            version = item.rdata & tlm.LMS_VERSION_MASK
            if not self.versions or self.versions[-1][1] != version:
                self.versions.append((item.cycle, version))

    def training_times(self):
        """Cycles to the first read that showed each landed update, from its last beat and from the later
        of its last beat and the landing before it."""
        times = []
        previous = None
        for update in self.model.lms_landings:
            seen = [cycle for cycle, version in self.versions
                    if cycle > update.last_cycle and (version - update.version) & 0x8000 == 0]
            if seen:
                start = max(update.last_cycle, previous or 0)
                times.append((update.sector.tag, seen[0] - update.last_cycle, seen[0] - start))
                previous = seen[0]
        return times

    async def lms_idle(self, limit=IDLE_LIMIT):
        """Reads LMS_STATUS until no place is taken and nothing is in training."""
        for _ in range(0, limit, IDLE_POLL):
            item = await self.read(tlm.LMS_STATUS)
            if not item.rdata >> tlm.LMS_TRAINING_BIT & 0x7:
                return item
            await self.cycles(IDLE_POLL)
        self.expect(False, f"training still in progress after {limit} cycles")
        return None

    async def settle(self):
        """Every packet out, training over, every record read, and the predictors checked."""
        await self.quiesce()
        await self.lms_idle()
        await self.pop_records()
        await self.read(tlm.LMS_CTRL)
        return await self.check_predictors("at the end")

    async def finish(self):
        self.polling = False
        await self.settle()
        await self.pause_popping()
        await super().finish()

    # stimulus

    async def stream(self, sectors, pacing=LINE):
        """Pushes the jobs as the queue drains and sends the sectors."""
        await self.run_jobs([(sector.tag, False, False) for sector in sectors[:tlm.QUEUE_DEPTH]], pacing)
        sender = self.start_send(sectors)
        for sector in sectors[tlm.QUEUE_DEPTH:]:
            await self.wait_for(lambda: len(self.model.queue) < tlm.QUEUE_DEPTH - 2, step=16)
            await self.push(sector.tag, expect=True)
        await sender

    def require_good(self, sectors, params):
        for sector in sectors:
            result = self.model_result(sector, params)
            self.require(result.status == GOOD, f"tag {sector.tag} {result.status_name} with {params.np}")

    def untrained_good(self):
        """Records of GOOD data packets whose sector did not train."""
        return [rec0 & 0xFF for rec0, rec1 in self.records
                if rec_status(rec0) == GOOD and not rec_trained(rec1)]


class LmsEdgeTest(LmsTest):
    """Accesses and start beats placed on exact edges around a sector's last beat and its landing."""

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.next_tag = 1

    def tag(self):
        tag = self.next_tag
        self.next_tag = self.next_tag % 250 + 1
        return tag

    async def at_edge(self, cycle):
        while cycle_now() < cycle:
            await RisingEdge(self.dut.clk)

    async def write_at(self, addr, data, cycle):
        """A write whose access ends on the edge at cycle, two edges after its setup starts."""
        await self.at_edge(cycle - 2)
        item = await self.write(addr, data, gap=0)
        self.require(item.cycle == cycle, f"write 0x{addr:03X} ended at cycle {item.cycle}, planned {cycle}")
        return item

    async def start_at(self, item, cycle):
        """Sends a sector whose start beat transfers on the edge at cycle, one edge after its gate opens."""
        item.gate = Event()
        sender = self.start_send([item])
        await self.at_edge(cycle - 1)
        item.gate.set()
        await sender
        self.require(item.first_cycle == cycle, f"start beat of tag {item.tag} at cycle {item.first_cycle}, "
                                                f"planned {cycle}")
        return item.first_cycle

    async def good_packet(self, tag=None):
        """One GOOD sector; returns its tag and the edge of its packet's last beat."""
        tag = self.tag() if tag is None else tag
        await self.run_jobs([(tag, False, False)], FULL)
        await self.send([self.stim.sector(tag)])
        await self.wait_for(lambda: self.left_cycle(tag) is not None, limit=PACKET_WAIT, step=1)
        return tag, self.left_cycle(tag)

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

    async def release_at(self, cycle):
        """Lets the held beat transfer on the edge at cycle."""
        await self.at_edge(cycle - 1)
        await FallingEdge(self.dut.clk)
        self.dut.m_axis_tready.value = 1

    async def coarse_landing(self):
        """Trains one sector and returns its last beat and the two VERSION reads around its landing."""
        before = await self.version()
        tag, last = await self.good_packet()
        previous = last
        while cycle_now() < last + IDLE_LIMIT:
            item = await self.read(tlm.LMS_STATUS, gap=0)
            if item.rdata & tlm.LMS_VERSION_MASK != before:
                return last, previous, item.cycle
            previous = item.cycle
        self.expect(False, f"the update of tag {tag} never landed")
        return last, None, None

    async def probe(self, offset):
        """Trains one sector and binds a short sector offset edges after its last beat; True if its
        record shows the new version."""
        await self.lms_idle()
        before = await self.version()
        tag, last = await self.good_packet()
        probe = self.tag()
        await self.push(probe, expect=True)
        await self.start_at(self.stim.sector(probe, beats=2, label="probe"), last + offset)
        await self.quiesce()
        await self.lms_idle()
        await self.pop_records()
        _, rec1 = self.record_of(probe)
        self.require(rec1 is not None, f"no record of probe tag {probe}")
        return rec1 is not None and rec_version(rec1) == (before + 1) & tlm.REC1_VERSION_MASK

    async def landing_offset(self):
        """Edges from a last beat to the landing of its update, exact to the edge.

        A start beat on the landing edge gets the old version, so the first offset whose probe shows the
        new one is one past the landing. The back-to-back reads bound it first, whatever their latency.
        """
        await self.lms_idle()
        last, previous, seen = await self.coarse_landing()
        self.require(seen is not None, "no landing seen")
        offsets = list(range(previous - last - 1, seen - last + 1))
        outcomes = {}
        for offset in offsets:
            outcomes[offset] = await self.probe(offset)
        newer = [offset for offset in offsets if outcomes[offset]]
        self.require(newer and all(outcomes[offset] for offset in offsets if offset >= newer[0]),
                     f"probe outcomes by offset {outcomes} are not old then new")
        landing = newer[0] - 1 if newer else None
        self.logger.info(f"update lands {landing} edges after the last beat, probes {outcomes}")
        return landing


@pyuvm.test()
class LmsReader0(LmsTest):
    """Reader-0 adaptation from all-zero predictors over GOOD sectors, every record read."""

    async def body(self):
        count = 6
        self.env.output.sink.ready_probability = 0.8
        start = zeroed(self.stim.params)
        sectors = [self.stim.sector(tag) for tag in range(1, count + 1)]
        self.require_good(sectors, start)
        await self.set_params(start)
        self.start_popping()
        self.start_polling(gap=32)
        await self.lms_ctrl(EN0)
        await self.read(tlm.LMS_CTRL)
        await self.stream(sectors)
        sets = await self.settle()
        self.polling = False

        self.expect(self.model.lms_version == count, f"the model landed {self.model.lms_version} updates, "
                                                     f"expected one for each of the {count} GOOD sectors")
        self.expect(not self.untrained_good(), f"GOOD sectors {self.untrained_good()} did not train")
        self.require(sets[0] != pairs_of(start.np), "reader 0's predictors never left zero")
        self.expect(sets[1] == pairs_of(start.np1), f"reader 1's predictors {sets[1]} changed")
        save_metrics(type(self).__name__, {"updates": self.model.lms_version, "reader0": sets[0]})


@pyuvm.test()
class LmsJoint(LmsTest, ReaderTest):
    """Joint-mode adaptation of both readers, then sectors whose mode selects no enabled reader."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        joint = zeroed(self.stim.params)
        sectors = [self.stim.sector(tag) for tag in range(1, 5)]
        self.require_good(sectors, joint)
        await self.set_params(joint)
        self.start_popping()
        await self.lms_ctrl(BOTH)
        await self.stream(sectors)
        sets = await self.settle()
        self.expect(self.model.lms_version == 4, f"the model landed {self.model.lms_version} updates, expected 4")
        self.expect(not self.untrained_good(), f"GOOD sectors {self.untrained_good()} did not train")
        self.require(sets[0] != pairs_of(joint.np) and sets[1] != pairs_of(joint.np1),
                     f"predictors {sets} did not move for both readers")

        # reader-0 mode with EN1 alone selects no enabled reader, reader-1 mode with it trains reader 1
        await self.lms_ctrl(EN1)
        cases = ((10, MODE_READER0, False), (11, MODE_READER1, True))
        for tag, mode, trains in cases:
            params = self.stim.with_mode(self.stim.params, mode)
            sector = self.stim.sector(tag, junk=(1,) if mode == MODE_READER0 else (0,))
            self.require_good([sector], params)
            await self.set_params(params)
            before = self.model.lms_version
            await self.stream([sector])
            await self.settle()
            _, rec1 = self.record_of(tag)
            self.expect(self.model.lms_version == before + int(trains),
                        f"mode {mode} with EN1: the model landed {self.model.lms_version - before} updates")
            self.expect(rec1 is not None and rec_trained(rec1) == trains,
                        f"mode {mode} with EN1: REC1 {rec1}, expected TRAINED {int(trains)}")


@pyuvm.test()
class LmsOff(LmsTest):
    """Adaptation off: no sector trains, VERSION and LMS_STATUS stay zero, the predictors stay as applied."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.8
        params = self.stim.params
        await self.set_params(params)
        self.start_popping()

        # MU alone does not turn the adaptation on
        await self.write(tlm.LMS_CTRL, 0x7 << tlm.LMS_MU_LSB | 0x0C)
        await self.read(tlm.LMS_CTRL)
        sectors = [self.stim.sector(tag) for tag in range(1, 4)] + [self.stim.sector(4, MISCORRECTED)]
        await self.stream(sectors)
        sets = await self.settle()
        item = await self.read(tlm.LMS_STATUS)
        self.expect(item.rdata == 0, f"LMS_STATUS 0x{item.rdata:08X} with the adaptation off")
        self.expect(sets[0] == pairs_of(params.np), f"reader 0's predictors {sets[0]} changed")
        for rec0, rec1 in self.records:
            self.expect(rec1 >> tlm.REC1_TRAINED_BIT == 0, f"REC1 0x{rec1:08X} of tag {rec0 & 0xFF} with the "
                                                          f"adaptation off")
        self.expect(len(self.records) == len(sectors), f"{len(self.records)} records read")
        self.expect(not self.model.lms_updates, "the model trained with the adaptation off")


@pyuvm.test()
class LmsQueueFull(LmsTest):
    """Five GOOD packets released back to back: three train, two find every place taken and free their slots."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.0
        await self.set_params(self.stim.params)
        await self.lms_ctrl(EN0)
        tags = list(range(20, 25))
        sectors = [self.stim.sector(tag) for tag in tags]
        self.require_good(sectors, self.stim.params)
        await self.stream(sectors, FULL)
        await self.cycles(HOLD_CYCLES)

        # the output opens and the packets leave one after the other
        self.env.output.sink.ready_probability = 1.0
        self.dut.m_axis_tready.value = 1
        await self.wait_for(lambda: all(self.left_cycle(tag) is not None for tag in tags), limit=20_000, step=1)
        item = await self.read(tlm.LMS_STATUS, gap=0)
        await self.cycles(tlm.TAG_FREE_DELAY)
        status = await self.read(tlm.STATUS, gap=0)
        places = item.rdata >> tlm.LMS_PLACES_LSB & 3
        busy = status.rdata >> 8 & ALL_SLOTS
        self.logger.info(f"after the fifth packet: LMS_STATUS 0x{item.rdata:08X}, STATUS 0x{status.rdata:08X}")
        for tag in tags[3:]:
            self.require(self.model.lms_full(self.left_cycle(tag)),
                         f"the reads do not show three places taken at the last beat of tag {tag}")
        self.expect(places == tlm.LMS_PLACES, f"LMS_STATUS 0x{item.rdata:08X} after five packets, expected three "
                                              f"places taken")
        self.expect(bin(busy).count("1") <= places, f"STATUS busy 0x{busy:02X} with {places} sectors in training, "
                                                    f"the untrained slots must be free")

        await self.pop_records()
        for tag, trains in zip(tags, (True, True, True, False, False)):
            _, rec1 = self.record_of(tag)
            self.expect(rec1 is not None and rec_trained(rec1) == trains,
                        f"tag {tag}: REC1 {rec1}, expected TRAINED {int(trains)}")

        # once the queue drains a GOOD sector trains again
        await self.lms_idle()
        self.start_popping()
        await self.stream([self.stim.sector(25)], FULL)
        await self.settle()
        _, rec1 = self.record_of(25)
        self.expect(rec1 is not None and rec_trained(rec1), f"tag 25 after the queue drained: REC1 {rec1}")


@pyuvm.test()
class LmsAbortAfterLast(LmsEdgeTest):
    """ABORT of a trained sector's tag one to four edges after its last beat: no second packet, it still trains."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.set_params(self.stim.params)
        await self.lms_ctrl(EN0)
        for lag in (1, 2, 3, 4):
            tag = 170 + lag
            before = self.model.lms_version
            await self.run_jobs([(tag, False, False)], FULL)
            await self.send([self.stim.sector(tag)])
            await self.hold_last_beat(tag)
            last = cycle_now() + 4
            await self.release_at(last)
            item = await self.write_at(tlm.ABORT, tag, last + lag)
            await self.wait_for(lambda: self.left_cycle(tag) is not None, limit=16)
            self.require(self.left_cycle(tag) == last, f"last beat of tag {tag} at cycle {self.left_cycle(tag)}, "
                                                       f"planned {last}")
            self.require(item.cycle - last <= tlm.TAG_FREE_DELAY, f"abort {item.cycle - last} edges after the "
                                                                  f"last beat")
            await self.quiesce()
            await self.lms_idle()
            await self.pop_records()
            _, rec1 = self.record_of(tag)
            self.expect(rec1 is not None and rec_trained(rec1), f"lag {lag}: REC1 {rec1}, expected TRAINED 1")
            self.expect(self.model.lms_version == before + 1, f"lag {lag}: the model landed "
                                                               f"{self.model.lms_version - before} updates")
            packets = [packet for packet in self.env.scoreboard.packets if packet[2] & 0xFF == tag]
            self.expect(len(packets) == 1, f"lag {lag}: {len(packets)} packets of tag {tag}")
            await self.read(tlm.IRQ_STATUS)
            await self.write(tlm.IRQ_STATUS, tlm.IRQ_ABORT_UNKNOWN)
            await self.cycles(PUSH_LEAD)


@pyuvm.test()
class LmsAbortCut(LmsTest):
    """ABORT that cuts a GOOD packet: the packet ends ABORTED and the sector does not train."""

    async def body(self):
        self.env.output.sink.ready_probability = 0.25
        await self.set_params(self.stim.params)
        await self.lms_ctrl(EN0)
        self.start_popping()
        sector = self.stim.sector(40)
        self.require_good([sector], self.stim.params)
        await self.stream([sector], FULL)
        await self.wait_for(lambda: self.model.expected.get(40) is not None
                            and self.model.expected[40].first_cycle is not None, limit=PACKET_WAIT, step=1)
        await self.cycles(100)
        await self.abort(40)
        await self.quiesce()
        await self.lms_idle()
        await self.pop_records()
        rec0, rec1 = self.record_of(40)
        self.expect(rec0 is not None and rec_status(rec0) == ABORTED, f"record of the cut packet REC0 {rec0}")
        self.expect(rec1 is not None and not rec_trained(rec1), f"cut packet REC1 {rec1}, expected TRAINED 0")
        self.expect(self.model.lms_version == 0, "the model trained on a cut packet")

        # the next GOOD sector trains
        self.env.output.sink.ready_probability = 0.8
        await self.stream([self.stim.sector(41)], FULL)
        await self.settle()
        self.expect(self.model.lms_version == 1, f"the model landed {self.model.lms_version} updates, expected 1")


@pyuvm.test()
class LmsNoTrain(LmsTest):
    """FAILED, MISCORRECTED, ABORTED, FORMAT_ERROR and a GOOD recovery job never train; erased samples do."""

    snr_db = 12.0
    jitter = 0.0
    asperity = 20000

    async def body(self):
        self.env.output.sink.ready_probability = 0.8
        normal = self.stim.capped_params(2, 8, 4)
        raised = self.stim.params
        await self.set_params(normal)
        await self.set_recovery_params(raised)
        await self.lms_ctrl(EN0)
        self.start_popping()

        # a held sector that only an erasure window over its asperity decodes
        first, last = self.asperity, self.asperity + 1999
        held = self.stim.asperity_sector(50, first)
        failing = self.stim.sector(51, NOISE)
        wrong = self.stim.sector(52, MISCORRECTED)
        erased = self.stim.sector(53, asperity=ThermalAsperity(9000, 400, flagged=True), label="flagged")
        outcomes = {50: (self.model_result(held, normal), FAILED), 51: (self.model_result(failing, normal), FAILED),
                    52: (self.model_result(wrong, normal), MISCORRECTED_STATUS),
                    53: (self.model_result(erased, normal), GOOD)}
        for tag, (result, status) in outcomes.items():
            self.require(result.status == status, f"tag {tag} {result.status_name}")
        recovered = self.model_result(held, raised, [(first, last)])
        self.require(recovered.status == GOOD, f"held sector {recovered.status_name} with its window")

        await self.run_jobs([(50, False, True), (51, False, False), (52, False, False), (53, False, False),
                             (54, False, False), (55, False, False)], FULL)
        aborted = self.stim.sector(55)
        sender = self.start_send([held, failing, wrong, erased, self.stim.sector(54, beats=3000, label="short"),
                                  aborted])
        await self.wait_for(lambda: aborted.accepted > 1000, limit=PACKET_WAIT, step=16)
        await self.abort(55)
        await sender
        await self.quiesce()

        # the recovery job decodes GOOD and does not train
        await self.set_window(0, first, last)
        await self.write(tlm.EW_CTRL, 1)
        await self.recover(50, 56, expect=True)
        await self.quiesce()
        await self.write(tlm.EW_CTRL, 0)
        await self.lms_idle()
        await self.pop_records()

        expected = {50: FAILED, 51: FAILED, 52: MISCORRECTED_STATUS, 53: GOOD, 54: FORMAT_ERROR, 55: ABORTED, 56: GOOD}
        for tag, status in expected.items():
            rec0, rec1 = self.record_of(tag)
            self.expect(rec0 is not None and rec_status(rec0) == status, f"tag {tag} REC0 {rec0}, expected status "
                                                                         f"{status}")
            trains = tag == 53
            self.expect(rec1 is not None and rec_trained(rec1) == trains,
                        f"tag {tag} REC1 {rec1}, expected TRAINED {int(trains)}")
        self.expect(self.model.lms_version == 1, f"the model landed {self.model.lms_version} updates, expected 1")


@pyuvm.test()
class LmsControlWrites(LmsEdgeTest):
    """LMS_CTRL written on the edges around a last beat and around the landing of its update."""

    snr_db = 12.0
    jitter = 0.0

    async def around_last_beat(self, offset, value):
        """A write offset edges from the last beat; returns the tag, the write and the last beat."""
        await self.lms_idle()
        tag = self.tag()
        await self.run_jobs([(tag, False, False)], FULL)
        await self.send([self.stim.sector(tag)])
        await self.hold_last_beat(tag)
        last = cycle_now() + 6
        writer = cocotb.start_soon(self.write_at(tlm.LMS_CTRL, value, last + offset))
        await self.release_at(last)
        item = await writer
        await self.wait_for(lambda: self.left_cycle(tag) is not None, limit=16)
        self.require(self.left_cycle(tag) == last, f"last beat at cycle {self.left_cycle(tag)}, planned {last}")
        return tag, item, last

    async def outcome(self, tag, before):
        """TRAINED of the sector and the updates landed since before, once training is over."""
        await self.quiesce()
        await self.lms_idle()
        await self.pop_records()
        after = await self.version()
        _, rec1 = self.record_of(tag)
        return (rec1 is not None and rec_trained(rec1)), (after - before) & tlm.LMS_VERSION_MASK

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        await self.set_params(self.stim.params)
        await self.lms_ctrl(EN0)
        seen = {}

        # The enables, MU and epoch of a sector are those before its last-beat edge. A write on that edge
        # or after it, while the update is still in training, drops the update.
        for value in (ctrl_word(EN0, 3), ctrl_word(0)):
            for offset in (-1, 0, 1):
                await self.lms_ctrl(EN0)
                before = await self.version()
                tag, item, last = await self.around_last_beat(offset, value)
                trained, landed = await self.outcome(tag, before)
                enabled = value & EN0 if item.cycle < last else EN0
                expected = (bool(enabled), int(bool(enabled) and item.cycle < last))
                seen[f"last{offset:+d}_{value:02x}"] = (trained, landed)
                self.expect((trained, landed) == expected,
                            f"LMS_CTRL 0x{value:02X} at cycle {item.cycle}, last beat at {last}: TRAINED "
                            f"{int(trained)} and {landed} updates landed, expected {int(expected[0])} and "
                            f"{expected[1]}")

        # in the middle of the training, and around the landing edge: a write on it or before it wins and
        # drops the update
        await self.lms_ctrl(EN0)
        landing = await self.landing_offset()
        if landing is not None:
            for offset in (-landing // 2, -2, -1, 0, 1, 2):
                await self.lms_idle()
                before = await self.version()
                tag, last = await self.good_packet()
                item = await self.write_at(tlm.LMS_CTRL, ctrl_word(EN0), last + landing + offset)
                trained, landed = await self.outcome(tag, before)
                expected = int(item.cycle > last + landing)
                seen[f"landing{offset:+d}"] = (trained, landed)
                cover("lms_landing_write", offset)
                self.expect(trained and landed == expected,
                            f"LMS_CTRL write at cycle {item.cycle}, landing edge {last + landing}: TRAINED "
                            f"{int(trained)}, {landed} updates landed, expected {expected}")

            # the landing edge has not moved over the sweep
            self.expect(not await self.probe(landing) and await self.probe(landing + 1),
                        f"the landing is no longer {landing} edges after the last beat")
        save_metrics(type(self).__name__, {"landing_offset": landing,
                                           "outcomes": {name: list(value) for name, value in seen.items()}})


@pyuvm.test()
class LmsMeetings(LmsEdgeTest):
    """An update landing with a start beat, with APPLY, both readers at once, APPLY on and off, and seeding."""

    snr_db = 12.0
    jitter = 0.0

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        params = self.stim.params
        await self.set_params(params)
        await self.lms_ctrl(EN0)
        landing = await self.landing_offset()
        self.require(landing is not None, "no landing edge")
        if landing is None:
            return

        # a GOOD sector bound on the landing edge gets the old predictors, one edge later the new
        for offset, newer in ((0, False), (1, True)):
            await self.lms_idle()
            before = await self.version()
            _, last = await self.good_packet()
            tag = self.tag()
            await self.push(tag, expect=True)
            await self.start_at(self.stim.sector(tag), last + landing + offset)
            await self.quiesce()
            await self.lms_idle()
            await self.pop_records()
            _, rec1 = self.record_of(tag)
            want = (before + int(newer)) & tlm.REC1_VERSION_MASK
            cover("lms_meeting", f"start_{offset}")
            self.expect(rec1 is not None and rec_version(rec1) == want,
                        f"start beat {offset} edges after the landing edge: REC1 {rec1}, expected VERSION {want}")

        # APPLY on the landing edge: the update keeps reader 0, APPLY copies every other field
        staged = copy.deepcopy(params)
        staged.offset = params.offset - 1 if params.offset else 1
        staged.np = [[3, -1] for _ in range(8)]
        for offset in (-1, 0, 1):
            await self.lms_idle()
            await self.set_params(staged, apply=False)
            for index, value in enumerate(staged.reader1_regs()):
                await self.write(tlm.READER1_STAGING_NORMAL + 4 * index, value ^ (0x0101 if index in (2, 5) else 0))
            _, last = await self.good_packet()
            await self.write_at(tlm.APPLY, 1, last + landing + offset)
            await self.quiesce()
            await self.lms_idle()
            cover("lms_meeting", f"apply_{offset}")
            await self.check_predictors(f"after APPLY {offset} edges from the landing")
            for index in range(8):
                await self.read(tlm.ACTIVE_NORMAL + 4 * index)
            staged.offset = params.offset

        # APPLY with the adaptation off copies reader 0's predictors, with it on keeps them
        for readers in (0, EN0):
            await self.lms_ctrl(readers)
            staged.np = [[readers - 2, 1] for _ in range(8)]
            await self.set_params(staged)
            sets = await self.check_predictors(f"after APPLY with EN0 {readers}")
            copied = sets[0] == pairs_of(staged.np)
            self.expect(copied == (readers == 0), f"APPLY with EN0 {readers}: reader 0's predictors {sets[0]}")

        # seeding: disable, stage, apply, enable, then one update from the applied predictors
        await self.lms_ctrl(0)
        staged.np = [[5, -2] for _ in range(8)]
        await self.set_params(staged)
        await self.lms_ctrl(EN0)
        before = self.model.lms_version
        await self.good_packet()
        await self.quiesce()
        await self.lms_idle()
        await self.check_predictors("after seeding")
        self.expect(self.model.lms_version == before + 1, "no update after seeding")


@pyuvm.test()
class LmsJointMeeting(LmsEdgeTest, ReaderTest):
    """Both readers of a joint-mode sector land on one edge, and VERSION counts them once."""

    async def changes(self, last, register):
        """Reads one predictor register of each reader in turn; returns the cycle each first changed."""
        bases = (tlm.ACTIVE_NORMAL + 4 * register, tlm.READER1_ACTIVE_NORMAL + 4 * register)
        first = {}
        changed = {}
        while len(changed) < 2 and cycle_now() < last + 3 * TRAINING_TARGET:
            for reader, base in enumerate(bases):
                item = await self.read(base, gap=0)
                first.setdefault(reader, item.rdata)
                if item.rdata != first[reader] and reader not in changed:
                    changed[reader] = item.cycle
        return first, changed

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        joint = zeroed(self.stim.params)
        await self.set_params(joint)
        await self.lms_ctrl(BOTH)
        for round_ in range(3):
            await self.lms_idle()
            before = await self.version()
            landed = self.model.lms_version
            _, last = await self.good_packet()
            register = tlm.NP_REGS[1]
            old, changed = await self.changes(last, register)
            await self.quiesce()
            await self.lms_idle()
            await self.pop_records()
            after = await self.version()
            self.expect((after - before) & tlm.LMS_VERSION_MASK == 1, f"round {round_}: VERSION {before} to {after}")

            # which of the two registers the update changes, from the model
            if self.model.lms_version != landed + 1:
                continue
            update = self.model.lms_landings[-1]
            moved = {reader for reader in (0, 1)
                     if tlm.predictor_regs(update.published[reader])[register - tlm.NP_REGS[0]] != old[reader]}
            self.expect(set(changed) == moved, f"round {round_}: registers changed for readers {sorted(changed)}, "
                                               f"the update changes readers {sorted(moved)}")
            if len(changed) == 2:
                cover("lms_meeting", "joint")
                self.expect(abs(changed[0] - changed[1]) <= 2,
                            f"round {round_}: reader 0's predictors changed at cycle {changed[0]}, reader 1's at "
                            f"{changed[1]}")


@pyuvm.test()
class LmsReset(LmsEdgeTest):
    """Reset with a sector in training, then an access and a start beat in the first cycle after it."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        start = zeroed(self.stim.params)
        await self.set_params(start)
        await self.lms_ctrl(EN0)
        _, last = await self.good_packet()
        item = await self.read(tlm.LMS_STATUS, gap=0)
        self.require(item.rdata >> tlm.LMS_TRAINING_BIT & 0x7, f"LMS_STATUS 0x{item.rdata:08X} right after the "
                                                                f"last beat, nothing in training")
        await self.cycles(500)
        cover("lms_reset", "training")
        await self.reset()
        leave = cycle_now()

        # a start beat and an LMS_STATUS read in the first cycle after reset
        unknown = self.stim.sector(77, label="unknown after reset")
        unknown.gate = Event()
        sender = self.start_send([unknown])
        unknown.gate.set()
        item = await self.read(tlm.LMS_STATUS, gap=0)
        await sender
        self.expect(item.rdata == 0 and item.cycle == leave + 2, f"LMS_STATUS 0x{item.rdata:08X} at cycle "
                                                                 f"{item.cycle}, reset ended at {leave}")
        self.logger.info(f"start beat offered on the first edge after reset at cycle {leave + 1}, taken at "
                         f"cycle {unknown.first_cycle}")
        # the bin counts a start beat on offer from the first edge, which the input takes once a slot is granted
        cover("lms_reset", "start_beat")
        item = await self.read(tlm.LMS_CTRL)
        self.expect(item.rdata == ctrl_word(0), f"LMS_CTRL 0x{item.rdata:08X} after reset")
        sets = await self.check_predictors("after reset")
        self.expect(all(pair == (0, 0) for reader in sets for pair in reader), f"predictors {sets} after reset")

        # training starts again from the reset predictors
        await self.lms_ctrl(EN0)
        self.start_popping()
        await self.good_packet()
        await self.settle()
        self.expect(self.model.lms_version == 1, f"the model landed {self.model.lms_version} updates after reset")


class LmsStreamTest(LmsTest):
    """A stream at line rate with the adaptation on: every GOOD sector trains, no stall, and the training time."""

    readers = EN0
    source_test = "StreamLineRate"

    def start_of_simulation_phase(self):
        # the sectors of the stream test without the adaptation, so that the two runs compare
        super().start_of_simulation_phase()
        self.stim = type(self.stim)(seed_for(self.source_test), self.snr_db, self.jitter)

    def output_rate(self, sectors):
        done = sorted(c for _, c, _, _ in self.env.scoreboard.packets)
        return (done[-1] - done[0]) / (len(sectors) - 1) if len(done) > 1 else None

    async def run_stream(self, count, start):
        self.env.output.sink.ready_probability = 1.0
        sectors = [self.stim.sector(tag) for tag in range(count)]
        await self.set_params(start)
        await self.lms_ctrl(self.readers)
        self.start_popping()
        self.start_polling(gap=0)
        await self.stream(sectors)
        await self.quiesce()
        await self.lms_idle()
        self.polling = False
        await self.pop_records()

        first_end = sectors[0].last_cycle
        stalls = [c for c in self.source.stalls if c > first_end]
        input_rate = (sectors[-1].first_cycle - sectors[0].first_cycle) / (count - 1)
        output_rate = self.output_rate(sectors)
        times = self.training_times()
        worst = max((time for _, time, _ in times), default=None)
        worst_queued = max((time for _, _, time in times), default=None)
        good = sum(1 for rec0, _ in self.records if rec_status(rec0) == GOOD)
        self.logger.info(f"{count} sectors: {len(stalls)} stall cycles after the first, {input_rate:.1f} input and "
                         f"{output_rate} output cycles per sector, {len(times)} updates, worst training "
                         f"{worst} cycles")
        save_metrics(type(self).__name__, {
            "sectors": count, "snr_db": self.snr_db, "jitter": self.jitter, "stalls_after_first": len(stalls),
            "input_cycles_per_sector": input_rate, "output_cycles_per_sector": output_rate,
            "good": good, "updates": self.model.lms_version, "worst_training_cycles": worst,
            "worst_training_after_previous": worst_queued, "training_cycles": [time for _, time, _ in times]})
        self.expect(not self.untrained_good(), f"GOOD sectors {self.untrained_good()} did not train")
        self.expect(self.model.lms_version == good, f"{self.model.lms_version} updates for {good} GOOD sectors")
        self.expect(len(times) == self.model.lms_version, f"{len(times)} of {self.model.lms_version} landings seen")
        self.expect(not stalls, f"input stalled on {len(stalls)} cycles after the first sector")
        self.expect(input_rate <= LINE_CYCLES_PER_SECTOR, f"{input_rate:.1f} input cycles per sector")
        self.expect(output_rate is not None and output_rate <= LINE_CYCLES_PER_SECTOR,
                    f"{output_rate} output cycles per sector")
        self.expect(worst is not None and worst <= TRAINING_TARGET,
                    f"training took up to {worst} cycles, the target is {TRAINING_TARGET}")


@pyuvm.test()
class LmsStream(LmsStreamTest):
    snr_db = STREAM_SNR_DB
    jitter = STREAM_JITTER

    async def body(self):
        await self.run_stream(STREAM_SECTORS, self.stim.params)


@pyuvm.test()
class LmsJointStream(LmsStreamTest, ReaderTest):
    snr_db = JOINT_STREAM_SNR_DB
    jitter = JOINT_STREAM_JITTER
    readers = BOTH
    source_test = "JointStreamLineRate"

    def output_rate(self, sectors):
        """Between the two sectors farthest apart that decoded with the same work, as JointStreamLineRate."""
        results = [self.model.result(sector) for sector in self.model.sectors if sector.tag < len(sectors)]
        pair = self.alike_pair(results)
        if pair is None:
            return None
        left = [self.left_cycle(sector.tag) for sector in sectors]
        first, last = pair
        return (left[last] - left[first]) / (last - first)

    async def body(self):
        await self.run_stream(STREAM_SECTORS, self.stim.params)


class LmsConvergenceTest(LmsTest):
    """Trains from the predictors in place until a count of sectors has trained, then compares with the fit."""

    snr_db = STREAM_SNR_DB
    jitter = STREAM_JITTER

    async def train_sectors(self, stimulus, first_tag, trained, limit):
        """Sends sectors at line rate until trained more updates land or limit sectors are sent."""
        target = self.model.lms_version + trained
        tag = first_tag
        while self.model.lms_version < target and tag < first_tag + limit:
            batch = [stimulus.sector(tag + index) for index in range(min(4, first_tag + limit - tag))]
            await self.stream(batch)
            await self.quiesce()
            await self.lms_idle()
            await self.pop_records()
            tag += len(batch)
        return self.model.lms_version - (target - trained)

    def first_within(self, fits, since):
        """The first update since the given version whose published sets are within one LSB of the fits."""
        for update in self.model.lms_landings[since:]:
            if all(distance(update.published[reader], fits[reader]) <= 1 for reader in update.published):
                return update.version - since
        return None

    async def converge(self, name, stimulus, fits, first_tag):
        since = self.model.lms_version
        trained = await self.train_sectors(stimulus, first_tag, CONVERGENCE_SECTORS, CONVERGENCE_SECTORS + 8)
        sets = await self.check_predictors(f"after {name}")
        within = self.first_within(fits, since)
        gaps = {reader: distance(sets[reader], fits[reader]) for reader in fits}
        self.logger.info(f"{name}: {trained} trained sectors, fit {fits}, predictors {sets}, first within one LSB "
                         f"after {within} updates")
        save_metrics(type(self).__name__, {f"{name}_trained": trained, f"{name}_first_within": within,
                                           f"{name}_distance": gaps})
        self.require(trained >= CONVERGENCE_SECTORS, f"{name}: only {trained} sectors trained")
        self.expect(all(gap <= 1 for gap in gaps.values()), f"{name}: after {trained} trained sectors the "
                                                            f"predictors are {gaps} LSB from the fit")


@pyuvm.test()
class LmsConvergence(LmsConvergenceTest):
    """From all-zero predictors at the use-case-1 point with jitter, reader 0 and then both readers in joint mode."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        fit = fit_predictors(self.stim.channel).quantized
        self.start_popping()
        await self.set_params(zeroed(self.stim.params))
        await self.lms_ctrl(EN0)
        await self.converge("reader0", self.stim, {0: fit}, 0)

        joint = JointStimulus(seed_for(type(self).__name__) + 1, JOINT_STREAM_SNR_DB, JOINT_STREAM_JITTER)
        fits = fit_two_reader_predictors(joint.channel)
        await self.lms_ctrl(0)
        await self.write_joint(zeroed(joint.params))
        await self.lms_ctrl(BOTH)
        await self.converge("joint", joint, {0: fits[0].quantized, 1: fits[1].quantized}, 100)

    async def write_joint(self, params):
        for index, value in enumerate(params.to_regs()):
            await self.write(tlm.STAGING_NORMAL + 4 * index, value)
        for index, value in enumerate(params.reader1_regs()):
            await self.write(tlm.READER1_STAGING_NORMAL + 4 * index, value)
        await self.write(tlm.APPLY, 1)


@pyuvm.test()
class LmsTracking(LmsConvergenceTest):
    """Converged at the use-case-1 point, then the channel's noise changes and the predictors follow it."""

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_popping()
        await self.set_params(zeroed(self.stim.params))
        await self.lms_ctrl(EN0)
        await self.converge("before", self.stim, {0: fit_predictors(self.stim.channel).quantized}, 0)

        old = fit_predictors(self.stim.channel).quantized
        self.stim.channel.change_noise(snr_db=MOVING_SNR_DB, jitter=MOVING_JITTER)
        new = fit_predictors(self.stim.channel).quantized
        self.require(distance(old, new) >= 3, f"the new noise moves the fit by only {distance(old, new)} LSB")
        await self.converge("after", self.stim, {0: new}, 100)


# At these jitters the fit reaches 2 LSB at the use-case-1 SNR of each mode. Reader 0 alone decodes every
# sector from all-zero predictors, while joint mode loses a few of them until the predictors move.
JITTER_READER0 = 0.10
JITTER_JOINT = 0.12
FIT_LEAST = 2

# trained sectors past the target, to see that the predictors stay within 1 LSB
SETTLED_MARGIN = 4


def settling(values, fits):
    """Trained sectors after which every published set stays within 1 LSB of the fits, None if never."""
    distances = [max(distance(sets[reader], fits[reader]) for reader in fits) for sets in values]
    if distances[-1] > 1:
        return None, distances
    outside = [count for count, gap in enumerate(distances) if gap > 1]
    return (outside[-1] + 1 if outside else 0), distances


class LmsConvergenceJitterTest(LmsConvergenceTest):
    """From all-zero predictors with a jitter at which the fit is away from zero, the predictors read back after
    every landing."""

    readers = EN0

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.watching = False
        self.readbacks = {}

    def fits(self):
        return {0: fit_predictors(self.stim.channel).quantized}

    async def watch_landings(self):
        """Reads the predictors whenever VERSION has moved, and keeps them where VERSION did not move across
        the reads."""
        known = None
        while self.watching:
            before = await self.version()
            if before == known:
                await self.cycles(IDLE_POLL)
                continue
            sets = await self.read_predictors()
            after = await self.version()
            if after == before:
                self.readbacks[before] = (sets, cycle_now())
                known = before

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        fits = {reader: pairs_of(fit) for reader, fit in self.fits().items()}
        largest = max(abs(value) for sets in fits.values() for pair in sets for value in pair)
        self.require(largest >= FIT_LEAST, f"the fit {fits} reaches only {largest} LSB")
        start = zeroed(self.stim.params)
        await self.set_params(start)
        self.start_popping()
        zero = await self.check_predictors("before training")
        self.require(self.model.lms_version == 0, f"{self.model.lms_version} updates before training")
        self.readbacks[0] = (zero, cycle_now())

        # train with the predictors read after each landing
        self.watching = True
        watcher = cocotb.start_soon(self.watch_landings())
        await self.lms_ctrl(self.readers)
        wanted = CONVERGENCE_SECTORS + SETTLED_MARGIN
        trained = await self.train_sectors(self.stim, 0, wanted, wanted + 8)
        self.watching = False
        await watcher
        final = await self.check_predictors("after training")
        self.readbacks.setdefault(self.model.lms_version, (final, cycle_now()))

        # read-back sets against the model's predictors of the same version
        for version, (sets, cycle) in sorted(self.readbacks.items()):
            expected = [list(pairs) for pairs in self.model.lms_predictors(cycle, version)]
            self.expect(sets == expected, f"predictors read at cycle {cycle} with VERSION {version}: {sets}, "
                                          f"the model has {expected}")
        missed = [version for version in range(trained + 1) if version not in self.readbacks]
        values = [self.readbacks[version][0] if version in self.readbacks
                  else [list(pairs) for pairs in self.model.lms_predictors(cycle_now(), version)]
                  for version in range(trained + 1)]
        settled, distances = settling(values, fits)

        not_good = sum(1 for rec0, _ in self.records if rec_status(rec0) != GOOD)
        self.logger.info(f"{trained} trained sectors, {not_good} not GOOD, fit {fits}, distance after each update "
                         f"{distances}, within 1 LSB for good after {settled}, versions not read back {missed}")
        save_metrics(type(self).__name__, {"snr_db": self.snr_db, "jitter": self.jitter, "fit_largest": largest,
                                           "trained": trained, "not_good": not_good, "settled_after": settled,
                                           "distances": distances, "versions_not_read": missed})
        self.require(trained >= wanted, f"only {trained} sectors trained")
        self.expect(not self.untrained_good(), f"GOOD sectors {self.untrained_good()} did not train")
        self.expect(settled is not None and settled <= CONVERGENCE_SECTORS,
                    f"the predictors stay within 1 LSB of the fit only after {settled} trained sectors, the target "
                    f"is {CONVERGENCE_SECTORS}")


@pyuvm.test()
class LmsConvergenceJitter(LmsConvergenceJitterTest):
    """Reader-0 mode at the use-case-1 SNR with a jitter of 0.10."""

    jitter = JITTER_READER0


@pyuvm.test()
class LmsJointConvergenceJitter(LmsConvergenceJitterTest, ReaderTest):
    """Both readers in joint mode at the joint use-case-1 SNR with a jitter of 0.12."""

    snr_db = JOINT_STREAM_SNR_DB
    jitter = JITTER_JOINT
    readers = BOTH

    def fits(self):
        return {reader: fit.quantized for reader, fit in enumerate(self.stim.fits)}


@pyuvm.test()
class LmsJointTracking(LmsConvergenceTest, ReaderTest):
    """As LmsTracking with both readers in joint mode, the channel moved to 10 dB with a jitter of 0.20."""

    snr_db = JOINT_STREAM_SNR_DB
    jitter = JOINT_STREAM_JITTER

    def quantized_fits(self):
        fits = fit_two_reader_predictors(self.stim.channel)
        return {reader: pairs_of(fit.quantized) for reader, fit in enumerate(fits)}

    async def body(self):
        self.env.output.sink.ready_probability = 1.0
        self.start_popping()
        await self.set_params(zeroed(self.stim.params))
        await self.lms_ctrl(BOTH)
        old = self.quantized_fits()
        await self.converge("before", self.stim, old, 0)

        self.stim.channel.change_noise(snr_db=JOINT_MOVING_SNR_DB, jitter=JOINT_MOVING_JITTER)
        new = self.quantized_fits()
        moved = max(distance(old[reader], new[reader]) for reader in old)
        self.require(moved >= 3, f"the new noise moves the fit by only {moved} LSB")
        await self.converge("after", self.stim, new, 100)


@pyuvm.test()
class LmsHardSector(LmsTest):
    """Use case 2 with the adaptation on: a hard sector among easy ones, in in-order and completion mode."""

    snr_db = 9.0
    jitter = 0.0

    async def watch_stalls(self):
        """Reads STATUS while a beat waits; the input may stall only with every slot busy."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not (dut.rst_n.value == 1 and dut.s_axis_tvalid.value == 1 and dut.s_axis_tready.value == 0):
                continue
            item = await self.read(tlm.STATUS, gap=0)
            busy = (item.rdata >> 8) & ALL_SLOTS
            if busy == ALL_SLOTS:
                continue
            await self.cycles(GRANT_LATENCY)
            if dut.s_axis_tvalid.value == 1 and dut.s_axis_tready.value == 0:
                self.expect(False, f"input stalled at cycle {item.cycle} with STATUS 0x{item.rdata:08X}, "
                                   f"{bin(busy).count('1')} of {NUM_SLOTS} slots busy")

    async def body(self):
        self.env.output.sink.ready_probability = 0.9
        await self.set_params(self.stim.params)
        await self.lms_ctrl(EN0)
        self.start_popping()
        watcher = cocotb.start_soon(self.watch_stalls())
        for in_order in (True, False):
            base = 110 if in_order else 120
            tags = list(range(base, base + 9))
            hard = base + 1
            sectors = [self.stim.sector(tag, snr_db=HARD_SNR_DB if tag == hard else None,
                                        label="hard" if tag == hard else "good") for tag in tags]
            result = self.model_result(sectors[1])
            self.require(result.status == FAILED, f"hard sector {result.status_name}")
            stalls_before = len(self.source.stalls)
            await self.run_jobs([(tag, in_order, False) for tag in tags], LINE)
            await self.send(sectors)
            await self.quiesce()
            await self.lms_idle()
            await self.pop_records()
            mode = "in_order" if in_order else "completion"
            save_metrics(type(self).__name__, {f"{mode}_stall_cycles": len(self.source.stalls) - stalls_before,
                                               f"{mode}_updates": self.model.lms_version})
            self.expect(not self.untrained_good(), f"{mode}: GOOD sectors {self.untrained_good()} did not train")
        watcher.kill()
