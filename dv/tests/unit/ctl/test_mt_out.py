"""Output unit tests: collection beats for the outer code, rebuilt packets,
kills of a rebuilt tag, the done pulse, reset and packets of both codes,
against a reference built here from the interface specification."""

import collections
import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from ctl_env import MODE_JOINT, MODE_READER0, MODE_READER1, P, Sink, Source, bits, hd_word

GOOD, FAILED, MISCORRECTED, ABORTED, FORMAT_ERROR, RECOVERED, MISMATCH = range(7)
OUT_BEATS = 264
CODE_A, CODE_B = 0, 1
# data beats of a packet by code: 4,224 or 4,128 bytes
CODE_BEATS = {CODE_A: OUT_BEATS, CODE_B: 258}
SLOTS = 6
SLOT_NONE = 7
MASK128 = (1 << 128) - 1
# a kill of a rebuilt tag whose rebuild has ended is dropped for these cycles
LATE_CYCLES = 4


def sector_beat(tag, index):
    word = hd_word(tag, index // 2)
    return (word >> (128 * (index % 2))) & MASK128


def rebuilt_beat(tag, index):
    return random.Random(tag * 7717 + index * 13 + 5).getrandbits(128)


@dataclass
class Packet:
    tag: int
    status: int
    status_only: int
    passes: int
    iters: int
    unsat: int
    beats: list
    users: list
    first_cycle: int
    cycle: int


@dataclass
class Rebuild:
    tag: int
    status: int
    status_only: int = 0
    # beats still to move to the channel, and whether the real last has gone
    beats: collections.deque = field(default_factory=collections.deque)
    last_sent: bool = False


class OutEnv:
    def __init__(self, dut, seed=None, timeout=60000):
        self.dut = dut
        seed = int(os.environ.get("MT_SEED", "1")) if seed is None else seed
        self.rng = random.Random(seed * 104729 + 17)
        self.cycle = 0
        self.timeout = timeout
        self.errors = []
        self.tready_chance = 0.8
        self.rbt_chance = 0.7
        self.hrd_latency = (1, 4)

        self.cpl = Source(self, "sch_cpl")
        self.qab = Source(self, "reg_qab")
        self.kill_out = Source(self, "sch_kill_out")
        self.hrd_rsp = Source(self, "sbf_hrd_rsp")
        self.rcp = Source(self, "oec_rcp")
        self.rbt = Source(self, "oec_rbt")
        self.sources = [self.cpl, self.qab, self.kill_out, self.hrd_rsp, self.rcp, self.rbt]
        self.rel = Sink(self, "out_rel", 0.0)
        self.rec = Sink(self, "out_rec", 0.0)
        self.hrd_req = Sink(self, "out_hrd_req", 0.1)
        self.col = Sink(self, "out_col", 0.0)
        self.sinks = [self.rel, self.rec, self.hrd_req, self.col]

        self.members = [0] * SLOTS
        self.slot_tag = {}
        self.kill_pulse = None
        self.abort_pulse = None
        self.hold_last = False
        self.rebuilds = collections.deque()
        # adaptation: the setting driven, the shadow fields by tag, and mt_lms played by the test
        self.cfg = 0
        self.shadow = {}
        self.free_delay = (20, 80)
        self.hold_frees = False
        self.training = collections.deque()
        self.free_countdown = None
        self.free_driven = 0
        self.places = 0
        self.meetings = 0
        self.meet_armed = False
        self.meet_now = False
        self.clear_log()

    def clear_log(self):
        self.packets = []
        self.beats = []
        self.users = []
        self.first_cycle = None
        self.cols = []
        self.records = []
        self.lms_records = []
        self.rec_codes = []
        self.hrd_blocks = []
        self.releases = []
        self.rdones = []
        self.rbt_taken = []
        self.hrd_pipe = collections.deque()
        self.offered = 0
        self.kill_offered = {}
        self.tvalid_cycles = []
        self.release_values = []
        self.decisions = []

    # clock, reset and the cycle loop

    async def start(self):
        dut = self.dut
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        for name in ["m_axis_tready", "sch_live_valid", "sch_live_seq", "reg_member_map",
                     "reg_rkill_valid", "reg_rkill_tag", "reg_okill_valid", "reg_okill_tag", "cfg_lms",
                     "lms_place_free"]:
            getattr(dut, name).value = 0
        for port in self.sources + self.sinks:
            port.reset()
        await Timer(5, unit="ns")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        cocotb.start_soon(self._loop())
        await self.cycles(3)
        dut.rst_n.value = 1
        await self.cycles(2)

    async def reset_pulse(self):
        self.dut.rst_n.value = 0
        await self.cycles(3)
        for port in self.sources + self.sinks:
            port.reset()
        self.rebuilds.clear()
        self.hrd_pipe.clear()
        self.training.clear()
        self.free_countdown = None
        self.places = 0
        self.beats = []
        self.users = []
        self.dut.rst_n.value = 1
        await self.cycles(2)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, limit=20000, what="condition"):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        self.error(f"timed out waiting for {what}")
        raise AssertionError(f"timed out waiting for {what}")

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > self.timeout:
                self.error("watchdog")
                raise AssertionError("watchdog")
            in_reset = int(dut.rst_n.value) == 0
            if not in_reset:
                self._apply_transfers()
                self._stand_ins()
                for port in self.sources + self.sinks:
                    port.drive()
                ready = self.rng.random() < self.tready_chance
                if self.meet_armed:
                    # hold the last beat of the packet until the cycle of the meeting
                    ready = self.meet_now or len(self.beats) != OUT_BEATS - 1
                if self.hold_last:
                    ready = ready and len(self.beats) != OUT_BEATS - 1
                dut.m_axis_tready.value = int(ready)
                self._lms_stand_in()
            else:
                self.free_driven = 0
                dut.lms_place_free.value = 0
            dut.cfg_lms.value = self.cfg
            dut.reg_member_map.value = sum(m << (22 * s) for s, m in enumerate(self.members))
            if self.kill_pulse is not None:
                dut.reg_rkill_valid.value = 1
                dut.reg_rkill_tag.value = self.kill_pulse
            else:
                dut.reg_rkill_valid.value = 0
            dut.reg_okill_valid.value = int(self.abort_pulse is not None)
            if self.abort_pulse is not None:
                dut.reg_okill_tag.value = self.abort_pulse
            await ReadOnly()
            if in_reset:
                if int(dut.m_axis_tvalid.value) or int(dut.out_rdone.value) or int(dut.out_col_valid.value):
                    self.error("output active in reset")
                continue
            for port in self.sources + self.sinks:
                port.sample()
            self._check_places()
            if self.kill_pulse is not None:
                self.kill_offered[self.kill_pulse] = self.offered + int(dut.m_axis_tvalid.value)
                self.kill_pulse = None
            if self.abort_pulse is not None:
                self.kill_offered[self.abort_pulse] = self.offered + int(dut.m_axis_tvalid.value)
                self.abort_pulse = None
            self._sample_output()
            if int(dut.out_rdone.value):
                self.rdones.append(self.cycle)

    def _apply_transfers(self):
        if self.hrd_req.taken is not None:
            slot = bits(self.hrd_req.taken, 0, 3)
            block = bits(self.hrd_req.taken, 3, 8)
            self.hrd_blocks.append((self.slot_tag[slot], block))
            delay = self.rng.randint(*self.hrd_latency)
            self.hrd_pipe.append([delay, hd_word(self.slot_tag[slot], block)])
        if self.col.taken is not None:
            self.cols.append(self.col.taken)
        if self.rec.taken is not None:
            value = self.rec.taken
            self.records.append(dict(tag=bits(value, 0, 8), status=bits(value, 8, 3), passes=bits(value, 11, 3),
                                     iters=bits(value, 14, 6), unsat=bits(value, 20, 12),
                                     held=bits(value, 32, 1), slot=bits(value, 33, 3)))
            self.lms_records.append(dict(trained=bits(value, P["REC_TRAINED_LSB"], 1),
                                         version=bits(value, P["REC_VERSION_LSB"], 8)))
            self.rec_codes.append((bits(value, 0, 8), bits(value, P["REC_CODE_LSB"], 1)))
        if self.rel.taken is not None:
            self.releases.append(bits(self.rel.taken, 0, 3))
            self.release_values.append(self.rel.taken)
            if bits(self.rel.taken, P["REL_TRAIN_LSB"], 1):
                self.training.append(bits(self.rel.taken, 0, 3))
        if self.rbt.xfer:
            self.rbt_taken.append(self.rbt.queue[0])

    def _stand_ins(self):
        # sample buffer: words in request order after a latency
        for entry in self.hrd_pipe:
            entry[0] -= 1
        if self.hrd_pipe and self.hrd_pipe[0][0] <= 0 and len(self.hrd_rsp.queue) == int(self.hrd_rsp.xfer):
            self.hrd_rsp.queue.append(self.hrd_pipe.popleft()[1])
        # mt_oec: beats of the rebuild in progress, two at most on its channel
        if self.rebuilds:
            rebuild = self.rebuilds[0]
            if rebuild.beats and len(self.rbt.queue) - int(self.rbt.xfer) < 2 and \
                    self.rng.random() < self.rbt_chance:
                data, last = rebuild.beats.popleft()
                self.rbt.queue.append(data | last << 128)
                rebuild.last_sent = rebuild.last_sent or bool(last)

    def _lms_stand_in(self):
        """mt_lms: one sector in training at a time, each ending in one place_free pulse."""
        self.free_driven = 0
        if self.meet_now:
            # a free pulse on the edge that takes a held last beat
            self.meet_now = False
            if self.training:
                self.training.popleft()
                self.free_driven = 1
        elif self.free_countdown is None and self.training and not self.hold_frees:
            self.free_countdown = self.rng.randint(*self.free_delay)
        if self.free_countdown is not None:
            self.free_countdown -= 1
            if self.free_countdown <= 0:
                self.free_countdown = None
                self.training.popleft()
                self.free_driven = 1
        self.dut.lms_place_free.value = self.free_driven

    def _check_places(self):
        """PLACES as the interface counts it: up on a decision, down on the edge that samples a free pulse."""
        dut = self.dut
        if int(dut.out_lms_places.value) != self.places:
            self.error(f"out_lms_places {int(dut.out_lms_places.value)}, expected {self.places}")
        decide = 0
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value) and int(dut.m_axis_tlast.value):
            user = int(dut.m_axis_tuser.value)
            tag, status, status_only = bits(user, 0, 8), bits(user, 8, 3), bits(user, 11, 1)
            normal, mode, version = self.shadow.get(tag, (0, 0, 0))
            cfg = int(dut.cfg_lms.value)
            readers = {1: 0b10, 2: 0b11}.get(mode, 0b01) & bits(cfg, P["LCF_EN_LSB"], 2)
            decide = int(status == GOOD and not status_only and normal and readers != 0 and self.places < 3)
            self.decisions.append(dict(tag=tag, train=decide, readers=readers, mu=bits(cfg, P["LCF_MU_LSB"], 3),
                                       epoch=bits(cfg, P["LCF_EPOCH_LSB"], 16), version=version))
        if decide and self.free_driven:
            self.meetings += 1
        if self.meet_armed and int(dut.m_axis_tvalid.value) and int(dut.m_axis_tlast.value) and \
                not int(dut.m_axis_tready.value):
            self.meet_now = True
        self.places += decide - self.free_driven
        if not 0 <= self.places <= 3:
            self.error(f"PLACES model at {self.places}: the stand-in freed a place that was never taken")

    def _sample_output(self):
        dut = self.dut
        if not int(dut.m_axis_tvalid.value):
            return
        self.tvalid_cycles.append(self.cycle)
        if not int(dut.m_axis_tready.value):
            return
        if int(dut.m_axis_tkeep.value) != 0xFFFF:
            self.error("TKEEP not all ones")
        if not self.beats:
            self.first_cycle = self.cycle
        self.offered += 1
        self.beats.append(int(dut.m_axis_tdata.value))
        self.users.append(int(dut.m_axis_tuser.value))
        if int(dut.m_axis_tlast.value):
            user = self.users[-1]
            self.packets.append(Packet(tag=bits(user, 0, 8), status=bits(user, 8, 3), status_only=bits(user, 11, 1),
                                       passes=bits(user, 12, 3), iters=bits(user, 16, 6),
                                       unsat=bits(user, 24, 12), beats=self.beats, users=self.users,
                                       first_cycle=self.first_cycle, cycle=self.cycle))
            self.beats = []
            self.users = []
            self.offered = 0

    # stimulus

    def complete(self, slot, tag, seq, status, passes=2, iters=9, unsat=0, in_order=False, held=False, normal=0,
                 mode=0, version=0, code=CODE_A):
        self.slot_tag[slot] = tag
        self.shadow[tag] = (normal, mode, version)
        data = status in (GOOD, FAILED, MISCORRECTED)
        value = (slot | tag << P["CPL_TAG_LSB"] | seq << P["CPL_SEQ_LSB"] | status << P["CPL_STATUS_LSB"]
                 | passes << P["CPL_PASSES_LSB"] | iters << P["CPL_ITERS_LSB"] | unsat << P["CPL_UNSAT_LSB"]
                 | int(in_order) << P["CPL_IN_ORDER_LSB"] | int(held) << P["CPL_HELD_LSB"]
                 | int(data) << P["CPL_DATA_LSB"] | normal << P["CPL_NORMAL_LSB"] | mode << P["CPL_MODE_LSB"]
                 | version << P["CPL_VERSION_LSB"] | code << P["CPL_CODE_LSB"])
        self.cpl.queue.append(value)

    def release(self, slot):
        """The slot is free again once its release has been seen."""
        return slot in self.releases

    def member(self, slot, group, index, member=1):
        self.members[slot] = member | group << 1 | index << 16

    def rebuild(self, tag, status=RECOVERED, status_only=0, beats=None, code=CODE_A):
        """mt_oec hands a rebuilt completion and then streams its beats."""
        self.rcp.queue.append(tag | status << 8 | status_only << 11 | code << P["RCP_CODE_LSB"])
        self.shadow[tag] = (0, 0, 0)
        rebuild = Rebuild(tag=tag, status=status, status_only=status_only)
        if not status_only:
            length = CODE_BEATS[code]
            count = length if beats is None else beats
            for index in range(count):
                rebuild.beats.append((rebuilt_beat(tag, index), int(index == length - 1)))
        self.rebuilds.append(rebuild)
        return rebuild

    def kill(self, tag):
        """A kill by tag to mt_out and to the model of mt_oec, which stops
        reading and ends its stream with a marker unless the last beat has gone."""
        self.kill_pulse = tag
        for rebuild in self.rebuilds:
            if rebuild.tag == tag and not rebuild.status_only and not rebuild.last_sent:
                rebuild.beats.clear()
                rebuild.beats.append((0xDEAD, 1))

    def abort(self, tag, rebuilt=False):
        """An ABORT of the tag, high in the cycle after its write takes effect. mt_reg sends the kill of a
        rebuild in progress in the same cycle."""
        self.abort_pulse = tag
        if rebuilt:
            self.kill(tag)

    def rebuild_done(self):
        """The model of mt_oec ends its rebuild at the done pulse."""
        if self.rebuilds:
            self.rebuilds.popleft()

    # checks

    def check_code(self, packet, code):
        """TUSER bit 15 is the packet's code on every beat."""
        codes = {bits(user, P["OU_CODE_LSB"], 1) for user in packet.users}
        if codes != {code}:
            self.error(f"tag {packet.tag}: code bits {sorted(codes)} on its beats, expected {code}")

    def check_sector(self, packet, tag, status, passes=2, iters=9, unsat=0, cut=None, code=CODE_A):
        if packet.tag != tag:
            self.error(f"packet tag {packet.tag}, expected {tag}")
            return
        self.check_code(packet, code)
        if status in (ABORTED, FORMAT_ERROR) or cut == 0:
            expect = (1, status, 0 if cut == 0 else unsat)
            if (packet.status_only, packet.status, packet.unsat) != expect or len(packet.beats) != 1 or \
                    packet.beats[0] != 0:
                self.error(f"tag {tag}: expected one status-only beat {expect}")
            return
        if packet.status_only or packet.passes != passes or packet.iters != iters:
            self.error(f"tag {tag}: sideband {packet}")
        count = CODE_BEATS[code] if cut is None else cut + 1
        if len(packet.beats) != count:
            self.error(f"tag {tag}: {len(packet.beats)} beats, expected {count}")
        for index, data in enumerate(packet.beats[:count - 1 if cut else count]):
            if data != sector_beat(tag, index):
                self.error(f"tag {tag}: beat {index} data differs")
                break
        if cut:
            if packet.status != ABORTED:
                self.error(f"tag {tag}: cut beat status {packet.status}")
        elif packet.status != status or packet.unsat != unsat:
            self.error(f"tag {tag}: status {packet.status} unsat {packet.unsat}")

    def check_rebuilt(self, packet, tag, status, cut=None, code=CODE_A):
        """A rebuilt packet: 264 (258 in code B) beats of the rebuilt payload,
        or one status-only ABORTED beat (cut=0), or cut after `cut` data beats."""
        if packet.tag != tag:
            self.error(f"packet tag {packet.tag}, expected rebuilt {tag}")
            return
        self.check_code(packet, code)
        for user in packet.users:
            if bits(user, 12, 3) or bits(user, 16, 6) or bits(user, 24, 12):
                self.error(f"rebuilt {tag}: passes, iterations or unsatisfied not zero")
                break
        if cut == 0:
            if not packet.status_only or packet.status != ABORTED or len(packet.beats) != 1:
                self.error(f"rebuilt {tag}: expected one status-only ABORTED beat, got {len(packet.beats)} "
                           f"beats status {packet.status} status-only {packet.status_only}")
            return
        count = CODE_BEATS[code] if cut is None else cut + 1
        if packet.status_only or len(packet.beats) != count:
            self.error(f"rebuilt {tag}: {len(packet.beats)} beats, expected {count}")
            return
        for index in range(count - (1 if cut else 0)):
            if packet.beats[index] != rebuilt_beat(tag, index):
                self.error(f"rebuilt {tag}: beat {index} data differs")
                break
            if bits(packet.users[index], 8, 3) != status:
                self.error(f"rebuilt {tag}: beat {index} status {bits(packet.users[index], 8, 3)}")
                break
        if cut and (packet.status != ABORTED or packet.status_only):
            self.error(f"rebuilt {tag}: cut beat status {packet.status}")

    def check_record(self, record, tag, status, passes=0, iters=0, unsat=0, slot=SLOT_NONE, held=0):
        expect = dict(tag=tag, status=status, passes=passes, iters=iters, unsat=unsat, held=held, slot=slot)
        if record != expect:
            self.error(f"record {record}, expected {expect}")

    def expected_cols(self, packet, group, index, code=CODE_A):
        """The collection beats of a member packet, from its beats on m_axis."""
        cut = packet.status == ABORTED
        cols = []
        for number, data in enumerate(packet.beats):
            last = number == len(packet.beats) - 1
            cols.append(data | int(number == 0) << 128 | int(last) << 129 | int(last and cut) << 130
                        | group << 131 | index << 146 | code << P["COL_CODE_LSB"])
        return cols

    def check_cols(self, expected):
        if len(self.cols) != len(expected):
            self.error(f"{len(self.cols)} collection beats, expected {len(expected)}")
        for number, (got, want) in enumerate(zip(self.cols, expected)):
            if got != want:
                self.error(f"collection beat {number}: {got:#x}, expected {want:#x}")
                break

    def check_drained(self):
        if self.rbt.queue:
            self.error(f"{len(self.rbt.queue)} rebuilt beats left on the channel")
        for rebuild in self.rebuilds:
            if rebuild.beats:
                self.error(f"rebuild {rebuild.tag} has beats left")

    def finish(self):
        if self.beats:
            self.error(f"{len(self.beats)} beats of an unfinished packet")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start_env(dut, **kwargs):
    env = OutEnv(dut, **kwargs)
    await env.start()
    return env


async def settle(env, limit=3000):
    """Until the output has been idle for a while."""
    quiet = 0
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        busy = int(env.dut.m_axis_tvalid.value) or env.cpl.queue or env.rcp.queue or env.qab.queue
        quiet = 0 if busy else quiet + 1
        if quiet > 40:
            await RisingEdge(env.dut.clk)
            return
    env.error("output never went idle")


async def run_rebuild(env, tag, status=RECOVERED):
    """One rebuild to its done pulse, with the model's end of rebuild."""
    done = len(env.rdones)
    env.rebuild(tag, status)
    await env.until(lambda: len(env.rdones) > done, what=f"done pulse of rebuild {tag}")
    env.rebuild_done()


@cocotb.test()
async def test_collection(dut):
    """Every beat of a GOOD member packet, and only those, goes to mt_oec."""
    env = await start_env(dut)
    plan = [
        (0, 10, GOOD, dict(group=0x1234, index=3)),
        (1, 11, GOOD, None),
        (2, 12, FAILED, dict(group=0x0042, index=7)),
        (3, 13, MISCORRECTED, dict(group=0x0042, index=8)),
        (4, 14, FORMAT_ERROR, dict(group=0x0042, index=9)),
        (5, 15, GOOD, dict(group=0x7FFF, index=63)),
        (0, 16, GOOD, dict(group=0x0001, index=0)),
    ]
    expected = []
    for seq, (slot, tag, status, member) in enumerate(plan):
        if slot in env.slot_tag:
            await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
            env.releases.remove(slot)
        env.members[slot] = 0
        if member:
            env.member(slot, **member)
        env.complete(slot, tag, seq, status, unsat=5 if status == FAILED else 0)
        await env.until(lambda: len(env.packets) > seq, what=f"packet {tag}")
        packet = env.packets[-1]
        env.check_sector(packet, tag, status, unsat=5 if status == FAILED else 0)
        if member and status == GOOD:
            expected += env.expected_cols(packet, member["group"], member["index"])
    await settle(env)
    env.check_cols(expected)
    if len(env.records) != len(plan):
        env.error(f"{len(env.records)} records")
    env.finish()


@cocotb.test()
async def test_collection_cut(dut):
    """A member packet cut by an abort hands its cut beat with cut and last
    set. One aborted before its first beat hands nothing."""
    env = await start_env(dut)
    env.tready_chance = 0.6
    env.member(2, group=0x0555, index=12)
    env.complete(2, 20, 0, GOOD)
    await env.until(lambda: len(env.beats) >= 40, what="40 beats")
    env.kill_out.queue.append(2)
    await env.until(lambda: len(env.packets) == 1, what="cut packet")
    packet = env.packets[0]
    cut = len(packet.beats) - 1
    if not 40 <= cut <= 44:
        env.error(f"cut after {cut} beats")
    env.check_sector(packet, 20, GOOD, cut=cut)
    expected = env.expected_cols(packet, 0x0555, 12)
    await env.until(lambda: env.release(2), what="release")
    await env.cycles(5)
    env.check_cols(expected)
    if expected[-1] >> 128 & 7 != 0b110:
        env.error("the last collection beat is not cut and last")

    # aborted before its first beat: a status-only beat, no collection
    env.cols.clear()
    env.tready_chance = 0.0
    await env.cycles(2)
    env.member(3, group=0x0555, index=13)
    env.complete(3, 21, 1, GOOD)
    env.complete(4, 22, 2, GOOD)
    env.member(4, group=0x0555, index=14)
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="offer of packet 21")
    env.kill_out.queue.append(4)
    await env.cycles(4)
    env.tready_chance = 0.8
    await settle(env)
    env.check_sector(env.packets[1], 21, GOOD)
    env.check_sector(env.packets[2], 22, ABORTED, cut=0)
    env.check_cols(env.expected_cols(env.packets[1], 0x0555, 13))
    env.finish()


async def stream(env, members, packets=4):
    """Back-to-back GOOD packets with tready high; the cycle of every beat."""
    env.clear_log()
    env.tready_chance = 1.0
    env.hrd_latency = (1, 1)
    env.hrd_req.stop_chance = 0.0
    base = 40
    for number in range(packets):
        slot = number % SLOTS
        env.members[slot] = 0
        if members:
            env.member(slot, group=0x100 + number, index=number)
        env.complete(slot, base + number, number, GOOD)
    await env.until(lambda: len(env.packets) == packets, what="stream")
    return [(p.first_cycle, p.cycle) for p in env.packets], list(env.tvalid_cycles)


@cocotb.test()
async def test_collection_stream(dut):
    """Collection costs no cycle of m_axis: the same stream with and without
    membership has every beat on the same cycle, relative to its start."""
    env = await start_env(dut)
    plain, plain_valid = await stream(env, members=False)
    await settle(env)
    await env.reset_pulse()
    env.slot_tag.clear()
    collected, collected_valid = await stream(env, members=True)
    plain_spans = [last - first for first, last in plain]
    collected_spans = [last - first for first, last in collected]
    if plain_spans != collected_spans:
        env.error(f"packet spans {collected_spans} with collection, {plain_spans} without")
    gaps = [b[0] - a[0] for a, b in zip(plain, plain[1:])]
    if [b[0] - a[0] for a, b in zip(collected, collected[1:])] != gaps:
        env.error("packet starts moved with collection")
    lost = sum(1 for first, last in collected for c in range(first, last + 1) if c not in set(collected_valid))
    dut._log.info(f"spans {collected_spans}, {lost} cycles without a beat inside the packets")
    await settle(env)
    expected = []
    for number, packet in enumerate(env.packets):
        expected += env.expected_cols(packet, 0x100 + number, number)
    env.check_cols(expected)
    env.finish()


@cocotb.test()
async def test_collection_stopped(dut):
    """A stopped collection channel may hold m_axis but loses no beat."""
    env = await start_env(dut)
    env.col.stop_chance = 0.4
    for number in range(3):
        env.member(number, group=0x2A, index=number)
        env.complete(number, 60 + number, number, GOOD)
    await env.until(lambda: len(env.packets) == 3, what="packets")
    await settle(env)
    expected = []
    for number, packet in enumerate(env.packets):
        env.check_sector(packet, 60 + number, GOOD)
        expected += env.expected_cols(packet, 0x2A, number)
    env.check_cols(expected)
    env.finish()


@cocotb.test()
async def test_rebuilt_packets(dut):
    """Rebuilt packets of both statuses, with gaps on the beat channel and
    on m_axis: 264 beats, their records, one done pulse each, no collection."""
    env = await start_env(dut)
    env.members = [0x3FFFFF] * SLOTS
    for tag, status, chance in ((70, RECOVERED, 0.5), (71, MISMATCH, 1.0), (72, RECOVERED, 0.2)):
        env.rbt_chance = chance
        done = len(env.rdones)
        await run_rebuild(env, tag, status)
        packet = env.packets[-1]
        env.check_rebuilt(packet, tag, status)
        if env.rdones[done] <= packet.cycle:
            env.error(f"done pulse of {tag} before its last beat left")
        if len(env.rdones) != done + 1:
            env.error(f"{len(env.rdones) - done} done pulses for {tag}")
    await settle(env)
    env.check_drained()
    for record, (tag, status) in zip(env.records, ((70, RECOVERED), (71, MISMATCH), (72, RECOVERED))):
        env.check_record(record, tag, status)
    if len(env.records) != 3 or env.cols or len(env.rdones) != 3:
        env.error(f"{len(env.records)} records, {len(env.cols)} collection beats, {len(env.rdones)} done pulses")
    env.finish()


@cocotb.test()
async def test_rebuilt_order(dut):
    """Rebuilt completions leave in completion order among sector
    completions and queued aborts, never held back by an in-order sector."""
    env = await start_env(dut)
    env.tready_chance = 0.0
    env.complete(0, 80, 10, GOOD)
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="first offer")
    # an in-order sector that is not the oldest live one waits
    dut.sch_live_valid.value = 1
    dut.sch_live_seq.value = 5
    env.complete(1, 81, 7, GOOD, in_order=True)
    await env.cycles(3)
    env.complete(2, 82, 11, FAILED, unsat=9)
    await env.cycles(3)
    env.rebuild(90, RECOVERED)
    await env.cycles(6)
    env.qab.queue.append(91)
    await env.cycles(3)
    env.complete(3, 83, 12, GOOD)
    await env.cycles(3)
    # mt_oec never hands a second completion before the done pulse of the
    # first, but the output keeps them apart if it did
    env.rebuild(92, MISMATCH)
    await env.cycles(3)
    env.tready_chance = 0.9
    # the beats of the second rebuild follow the done pulse of the first
    await env.until(lambda: len(env.rdones) == 1, what="first done pulse")
    env.rebuild_done()
    await env.until(lambda: len(env.rdones) == 2, what="second done pulse")
    env.rebuild_done()
    await settle(env)
    order = [p.tag for p in env.packets]
    if order != [80, 82, 90, 91, 83, 92]:
        env.error(f"order {order}")
    dut.sch_live_seq.value = 7
    await env.until(lambda: len(env.packets) == 7, what="in-order packet")
    await settle(env)
    order = [p.tag for p in env.packets]
    if order != [80, 82, 90, 91, 83, 92, 81]:
        env.error(f"order {order}")
    by_tag = {p.tag: p for p in env.packets}
    env.check_rebuilt(by_tag[90], 90, RECOVERED)
    env.check_rebuilt(by_tag[92], 92, MISMATCH)
    env.check_sector(by_tag[91], 91, ABORTED, passes=0, iters=0)
    env.check_sector(by_tag[82], 82, FAILED, unsat=9)
    if [r["tag"] for r in env.records] != order:
        env.error(f"records {[r['tag'] for r in env.records]}")
    for record in env.records:
        if record["tag"] in (90, 91, 92) and record["slot"] != SLOT_NONE:
            env.error(f"slotless record {record}")
    env.finish()


@cocotb.test()
async def test_kill_states(dut):
    """A kill of a rebuilt tag in every state, each followed at once by the
    next rebuild: status-only from mt_oec, kept until a data completion
    arrives, queued, in progress, after the last beat."""
    env = await start_env(dut)
    env.members = [0x3FFFFF] * SLOTS

    # killed before the hand-over: mt_oec hands a status-only ABORTED
    env.kill(100)
    await env.cycles(5)
    await run_rebuild_only(env, 100)
    env.check_rebuilt(env.packets[-1], 100, ABORTED, cut=0)

    # the kill meets the hand-over: a data completion, then a marker
    env.kill(101)
    await env.cycles(1)
    rebuild = env.rebuild(101, RECOVERED, beats=3)
    rebuild.beats.append((0xDEAD, 1))
    await env.until(lambda: len(env.rdones) == 2, what="done of 101")
    env.rebuild_done()
    env.check_rebuilt(env.packets[-1], 101, ABORTED, cut=0)
    if len(env.rbt_taken) != 4 or not env.rbt_taken[-1] >> 128:
        env.error(f"{len(env.rbt_taken)} beats drained, expected 3 and the marker")

    # queued behind a held packet, then killed
    env.tready_chance = 0.0
    env.complete(0, 110, 0, GOOD)
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="offer of 110")
    env.rebuild(102, RECOVERED)
    await env.cycles(20)
    env.kill(102)
    await env.cycles(3)
    env.tready_chance = 0.8
    await env.until(lambda: len(env.rdones) == 3, what="done of 102")
    env.rebuild_done()
    env.check_rebuilt(env.packets[-1], 102, ABORTED, cut=0)

    # in progress: the beat on offer leaves and the next one is the cut,
    # unless the beat on offer is the last
    expect = [(100, ABORTED, 7), (101, ABORTED, 7), (102, ABORTED, 7)]
    for tag, after in ((103, 1), (104, 100), (105, 262)):
        env.rebuild(tag, MISMATCH)
        await env.until(lambda: len(env.beats) >= after, what=f"{after} beats of {tag}")
        env.kill(tag)
        await env.until(lambda: len(env.rdones) == 4 + tag - 103, what=f"done of {tag}")
        env.rebuild_done()
        packet = env.packets[-1]
        offered = env.kill_offered[tag]
        whole = offered == OUT_BEATS
        env.check_rebuilt(packet, tag, MISMATCH, cut=None if whole else offered)
        expect.append((tag, MISMATCH if whole else ABORTED, 7))
        if packet.cycle >= env.rdones[-1]:
            env.error(f"done pulse of {tag} before its cut beat left")

    # the last beat offered: the packet is whole and the kill is dropped
    env.rebuild(106, RECOVERED)
    await env.until(lambda: env.offered == OUT_BEATS - 1 and int(dut.m_axis_tvalid.value), what="last beat")
    env.kill(106)
    await env.until(lambda: len(env.rdones) == 7, what="done of 106")
    env.rebuild_done()
    env.check_rebuilt(env.packets[-1], 106, RECOVERED)
    await env.cycles(20)
    await run_rebuild(env, 106, RECOVERED)
    env.check_rebuilt(env.packets[-1], 106, RECOVERED)

    await settle(env)
    env.check_drained()
    statuses = [(r["tag"], r["status"], r["slot"]) for r in env.records if r["tag"] != 110]
    expect += [(106, RECOVERED, 7), (106, RECOVERED, 7)]
    if statuses != expect:
        env.error(f"records {statuses}")
    if len(env.rdones) != 8:
        env.error(f"{len(env.rdones)} done pulses for 8 rebuilds")
    env.finish()


def released(env, slot, what):
    """The release value of the slot's packet, taken from the log."""
    for index, value in enumerate(env.release_values):
        if bits(value, 0, 3) == slot:
            env.release_values.pop(index)
            env.releases.remove(slot)
            return value
    env.error(f"{what}: no release of slot {slot}")
    return 0


@cocotb.test()
async def test_abort_cut(dut):
    """An ABORT acts in the cycle after its write takes effect: the beat on offer leaves and the next beat is
    the cut, a packet with no beat offered and every completion of the tag still waiting leave as one
    status-only ABORTED beat, and a cut packet neither trains nor holds its slot."""
    env = await start_env(dut)
    env.cfg = lms_cfg(3, mu=2, epoch=7)
    env.free_delay = (5, 10)

    # in progress, with the output ready on every cycle or at random, and a held sector
    cases = [(0, 0x40, 104, 1.0, GOOD, False), (1, 0x41, 5, 0.8, GOOD, False), (2, 0x42, 200, 1.0, FAILED, True),
             (3, 0x43, 262, 0.8, FAILED, True), (4, 0x44, 1, 1.0, GOOD, False)]
    for slot, tag, after, chance, status, held in cases:
        env.tready_chance = chance
        count = len(env.packets)
        env.complete(slot, tag, slot, status, unsat=5 if status == FAILED else 0, held=held, normal=1,
                     mode=MODE_READER0)
        await env.until(lambda: len(env.beats) >= after, what=f"{after} beats of {tag:#x}")
        env.abort(tag)
        await env.until(lambda: len(env.packets) > count, what=f"packet {tag:#x}")
        offered = env.kill_offered[tag]
        env.check_sector(env.packets[-1], tag, status, unsat=5 if status == FAILED else 0, cut=offered)
        await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
        value = released(env, slot, f"tag {tag:#x}")
        if not bits(value, P["REL_ABORTED_LSB"], 1) or bits(value, P["REL_TRAIN_LSB"], 1):
            env.error(f"tag {tag:#x}: release {value:#x} of a cut packet")
        await env.until(lambda: len(env.records) > count, what=f"record of {tag:#x}")
        env.check_record(env.records[-1], tag, ABORTED, passes=2, iters=9, unsat=5 if status == FAILED else 0,
                         slot=slot)
        if env.decisions[-1]["train"]:
            env.error(f"tag {tag:#x}: a cut packet trains")

    # the last beat loaded: the packet is whole and the held flag stands
    env.tready_chance = 0.8
    env.hold_last = True
    count = len(env.packets)
    env.complete(5, 0x45, 5, FAILED, unsat=3, held=True)
    await env.until(lambda: len(env.beats) == OUT_BEATS - 1 and int(dut.m_axis_tvalid.value), what="last beat")
    env.abort(0x45)
    await env.cycles(4)
    env.hold_last = False
    await env.until(lambda: len(env.packets) > count, what="packet 0x45")
    env.check_sector(env.packets[-1], 0x45, FAILED, unsat=3)
    await env.until(lambda: env.release(5), what="release of slot 5")
    if bits(released(env, 5, "tag 0x45"), P["REL_ABORTED_LSB"], 1):
        env.error("tag 0x45: a whole packet released as cut")
    await env.until(lambda: len(env.records) > count, what="record of 0x45")
    env.check_record(env.records[-1], 0x45, FAILED, passes=2, iters=9, unsat=3, slot=5, held=1)

    # waiting behind a held packet, one of them in order and not yet live
    env.tready_chance = 0.0
    count = len(env.packets)
    env.complete(0, 0x50, 10, GOOD)
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="offer of 0x50")
    env.complete(1, 0x51, 11, FAILED, unsat=4, held=True)
    env.complete(2, 0x52, 12, GOOD)
    env.complete(3, 0x53, 13, GOOD, in_order=True)
    await env.cycles(10)
    env.abort(0x51)
    await env.cycles(1)
    env.abort(0x53)
    await env.cycles(3)
    env.tready_chance = 0.8
    await live_sequence(env, [(13, 0x53)])
    await settle(env)
    tags = [packet.tag for packet in env.packets[count:]]
    if sorted(tags) != [0x50, 0x51, 0x52, 0x53]:
        env.error(f"packets {[hex(t) for t in tags]}")
    for packet in env.packets[count:]:
        if packet.tag in (0x51, 0x53):
            env.check_sector(packet, packet.tag, ABORTED, cut=0)
        else:
            env.check_sector(packet, packet.tag, GOOD)
    for record in env.records[count:]:
        if record["tag"] == 0x51:
            env.check_record(record, 0x51, ABORTED, passes=2, iters=9, slot=1)

    # a completion that arrives in the cycle of the ABORT, and one that starts in it
    for delay in range(6):
        count = len(env.packets)
        for slot in range(SLOTS):
            if slot in env.releases:
                env.releases.remove(slot)
        env.release_values.clear()
        env.tready_chance = 1.0
        tag = 0x60 + delay
        env.complete(4, tag, 20 + delay, GOOD)
        await env.cycles(delay)
        env.abort(tag)
        await env.until(lambda: len(env.packets) > count, what=f"packet {tag:#x}")
        offered = env.kill_offered[tag]
        env.check_sector(env.packets[-1], tag, ABORTED if offered == 0 else GOOD, cut=offered)
        await settle(env)

    # a rebuilt packet in progress, with the output ready on every cycle
    env.tready_chance = 1.0
    done = len(env.rdones)
    env.rebuild(0x70, MISMATCH)
    await env.until(lambda: len(env.beats) >= 50, what="50 beats of rebuilt 0x70")
    env.abort(0x70, rebuilt=True)
    await env.until(lambda: len(env.rdones) > done, what="done of 0x70")
    env.rebuild_done()
    env.check_rebuilt(env.packets[-1], 0x70, MISMATCH, cut=env.kill_offered[0x70])

    await settle(env)
    env.check_drained()
    env.finish()


# cycles from an ABORT's pulse to the scheduler's kill of a completion it sent just before, and to the
# earliest completion of a job pushed with the tag after the ABORT
SCHED_KILL_DELAY = 4
REUSE_DELAY = 7


async def next_slot(env, slot):
    if slot in env.slot_tag:
        await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
        env.releases.remove(slot)


@cocotb.test()
async def test_abort_hold(dut):
    """A completion that the scheduler sent just before it saw an ABORT reaches the output after the pulse and
    ahead of the scheduler's kill. Its first beat comes more than 4 cycles after the ABORT, so it leaves as one
    status-only ABORTED beat, also with a second ABORT between. A completion of another tag in those cycles,
    and one of the tag as early as a new job of it can come, keep their status."""
    env = await start_env(dut)
    env.tready_chance = 1.0
    seq = 0

    # one ABORT, completions 1 to 3 cycles after its pulse
    for arrival in (1, 2, 3):
        for status in (FORMAT_ERROR, GOOD):
            slot = seq % SLOTS
            await next_slot(env, slot)
            count = len(env.packets)
            tag = 0xA0 + seq
            env.abort(tag)
            await env.cycles(arrival)
            env.complete(slot, tag, seq, status)
            await env.cycles(SCHED_KILL_DELAY - arrival)
            env.kill_out.queue.append(slot)
            await env.until(lambda: len(env.packets) > count, what=f"packet {tag:#x}")
            env.check_sector(env.packets[-1], tag, ABORTED, cut=0)
            await settle(env)
            seq += 1

    # a second ABORT two cycles after the first, each met by a late completion
    first, second = 0xB0, 0xB1
    first_slot, second_slot = seq % SLOTS, (seq + 1) % SLOTS
    await next_slot(env, first_slot)
    await next_slot(env, second_slot)
    count = len(env.packets)
    env.abort(first)
    await env.cycles(2)
    env.abort(second)
    await env.cycles(1)
    env.complete(first_slot, first, seq, GOOD)
    env.complete(second_slot, second, seq + 1, FORMAT_ERROR)
    await env.cycles(SCHED_KILL_DELAY - 3)
    env.kill_out.queue.append(first_slot)
    await env.cycles(2)
    env.kill_out.queue.append(second_slot)
    await env.until(lambda: len(env.packets) >= count + 2, what="packets of both aborted tags")
    await settle(env)
    for packet in env.packets[count:]:
        env.check_sector(packet, packet.tag, ABORTED, cut=0)
    if sorted(packet.tag for packet in env.packets[count:]) != [first, second]:
        env.error(f"packets {[hex(packet.tag) for packet in env.packets[count:]]}")
    seq += 2

    # another tag during the hold, and the aborted tag once a new job of it can complete
    for tag, aborted, arrival, status in ((0xC0, 0xC1, 1, GOOD), (0xC2, 0xC2, REUSE_DELAY, GOOD),
                                          (0xC3, 0xC3, REUSE_DELAY, FORMAT_ERROR)):
        slot = seq % SLOTS
        await next_slot(env, slot)
        count = len(env.packets)
        env.abort(aborted)
        await env.cycles(arrival)
        env.complete(slot, tag, seq, status)
        await env.until(lambda: len(env.packets) > count, what=f"packet {tag:#x}")
        env.check_sector(env.packets[-1], tag, status)
        await settle(env)
        seq += 1

    await settle(env)
    env.check_drained()
    env.finish()


async def run_rebuild_only(env, tag):
    done = len(env.rdones)
    env.rebuild(tag, ABORTED, status_only=1)
    await env.until(lambda: len(env.rdones) > done, what=f"done pulse of {tag}")
    env.rebuild_done()
    if env.rdones[-1] <= env.packets[-1].cycle:
        env.error(f"done pulse of {tag} before its beat left")


@cocotb.test()
async def test_late_kill(dut):
    """A kill of a tag whose rebuild has just ended is dropped; a later one
    is kept for the next rebuild of that tag."""
    env = await start_env(dut)
    env.tready_chance = 1.0
    await run_rebuild(env, 120)
    await env.until(lambda: len(env.records) == 1, what="record of 120")
    await env.cycles(1)
    env.kill(120)
    await env.cycles(10)
    await run_rebuild(env, 120)
    env.check_rebuilt(env.packets[-1], 120, RECOVERED)

    await env.until(lambda: len(env.records) == 2, what="record")
    await env.cycles(LATE_CYCLES + 2)
    env.kill(120)
    await env.cycles(10)
    env.rebuild(120, RECOVERED)
    await env.until(lambda: len(env.rdones) == 3, what="done of the killed rebuild")
    env.rebuild_done()
    env.check_rebuilt(env.packets[-1], 120, ABORTED, cut=0)
    await settle(env)
    env.check_drained()
    env.finish()


@cocotb.test()
async def test_reset_rebuilt(dut):
    """Reset during a rebuilt packet cuts it off without a record or a done
    pulse, and the next rebuild is clean."""
    env = await start_env(dut)
    env.member(0, group=3, index=1)
    env.complete(0, 130, 0, GOOD)
    env.rebuild(131, RECOVERED)
    await env.until(lambda: len(env.packets) == 1 and len(env.beats) > 50, what="rebuilt packet in progress")
    env.kill_pulse = None
    await env.reset_pulse()
    env.clear_log()
    env.slot_tag.clear()
    env.members = [0] * SLOTS
    await env.cycles(10)
    if env.records or env.rdones or env.packets:
        env.error("a record, done pulse or packet after reset")
    await run_rebuild(env, 132, MISMATCH)
    env.check_rebuilt(env.packets[-1], 132, MISMATCH)
    await settle(env)
    env.check_record(env.records[-1], 132, MISMATCH)
    env.check_drained()
    env.finish()


def lms_cfg(enable, mu=0, epoch=0):
    return enable << P["LCF_EN_LSB"] | mu << P["LCF_MU_LSB"] | epoch << P["LCF_EPOCH_LSB"]


def check_training(env, slotless=()):
    """Records and releases against the decisions taken at the last beats, in packet order."""
    if len(env.lms_records) != len(env.decisions):
        env.error(f"{len(env.lms_records)} records for {len(env.decisions)} packets")
    for record, decision in zip(env.lms_records, env.decisions):
        if record != dict(trained=decision["train"], version=decision["version"]):
            env.error(f"tag {decision['tag']}: record {record}, expected {decision}")
    slotted = [d for d in env.decisions if d["tag"] not in slotless]
    if len(env.release_values) != len(slotted):
        env.error(f"{len(env.release_values)} releases for {len(slotted)} slotted packets")
    for value, decision in zip(env.release_values, slotted):
        train = bits(value, P["REL_TRAIN_LSB"], 1)
        got = dict(train=train)
        want = dict(train=decision["train"])
        if train:
            got.update(readers=bits(value, P["REL_READERS_LSB"], 2), mu=bits(value, P["REL_MU_LSB"], 3),
                       epoch=bits(value, P["REL_EPOCH_LSB"], 16))
            want.update(readers=decision["readers"], mu=decision["mu"], epoch=decision["epoch"])
        if got != want:
            env.error(f"tag {decision['tag']}: release {got}, expected {want}")


async def drain_training(env, limit=4000):
    await env.until(lambda: not env.training and env.free_countdown is None, limit=limit, what="trainings done")
    await env.cycles(2)


@cocotb.test()
async def test_training_decision(dut):
    """Every combination of status, job kind, reader mode and enables, one at a time with room in the queue."""
    env = await start_env(dut)
    env.free_delay = (1, 3)
    tag = 0x40
    seq = 0
    for status in (GOOD, FAILED, MISCORRECTED, ABORTED, FORMAT_ERROR):
        for normal in (0, 1):
            for mode in range(4):
                for enable in range(4):
                    env.cfg = lms_cfg(enable, mu=(tag % 8), epoch=tag * 97 & 0xFFFF)
                    slot = seq % SLOTS
                    if slot in env.slot_tag:
                        await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
                        env.releases.remove(slot)
                    env.complete(slot, tag, seq, status, normal=normal, mode=mode, version=tag ^ 0xA5)
                    await env.until(lambda: len(env.packets) > seq, what=f"packet {tag}")
                    tag = tag + 1 & 0xFF
                    seq += 1
                    await drain_training(env)
    await settle(env)
    check_training(env)
    trained = sum(d["train"] for d in env.decisions)
    if trained != 9:
        env.error(f"{trained} sectors trained, expected 9 (GOOD normal jobs with an enabled reader of the mode)")
    env.finish()


@cocotb.test()
async def test_training_queue_full(dut):
    """With three places taken a GOOD sector does not train and its slot is released as before; a freed place
    is taken again by the next one."""
    env = await start_env(dut)
    env.cfg = lms_cfg(1, mu=3, epoch=0x1234)
    env.hold_frees = True
    for number in range(5):
        env.complete(number, 0x60 + number, number, GOOD, normal=1, mode=MODE_READER0, version=number)
    await env.until(lambda: len(env.release_values) == 5, what="five releases")
    await env.cycles(4)
    if int(dut.out_lms_places.value) != 3:
        env.error(f"PLACES {int(dut.out_lms_places.value)} with the queue full")
    env.hold_frees = False
    await drain_training(env)
    env.complete(5, 0x65, 5, GOOD, normal=1, mode=MODE_JOINT, version=5)
    await settle(env)
    await drain_training(env)
    check_training(env)
    if [d["train"] for d in env.decisions] != [1, 1, 1, 0, 0, 1]:
        env.error(f"decisions {[d['train'] for d in env.decisions]}")
    env.finish()


@cocotb.test()
async def test_abort_after_last_beat(dut):
    """A kill for a slot whose packet has left changes nothing: no second packet, the record and the training
    stand. A kill that cuts a GOOD packet makes it ABORTED, which never trains."""
    env = await start_env(dut)
    env.cfg = lms_cfg(3, mu=2, epoch=7)
    env.free_delay = (5, 10)
    for delay in range(0, 12):
        count = len(env.packets)
        slot = delay % SLOTS
        if slot in env.slot_tag:
            await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
            env.releases.remove(slot)
        tag = 0x80 + delay
        env.complete(slot, tag, delay, GOOD, normal=1, mode=MODE_JOINT, version=delay)
        await env.until(lambda: len(env.packets) > count, what=f"packet {tag}")
        await env.cycles(delay)
        env.kill_out.queue.append(slot)
        await settle(env)
        if len(env.packets) != count + 1:
            env.error(f"kill {delay} cycles after the last beat of {tag}: {len(env.packets) - count} packets")
        env.check_sector(env.packets[-1], tag, GOOD)
        await drain_training(env)

    # a kill that cuts the packet
    env.complete(0, 0x9F, 12, GOOD, normal=1, mode=MODE_READER0)
    await env.until(lambda: len(env.beats) >= 30, what="30 beats")
    env.kill_out.queue.append(0)
    await settle(env)
    env.check_sector(env.packets[-1], 0x9F, GOOD, cut=len(env.packets[-1].beats) - 1)
    await drain_training(env)
    check_training(env)
    if [d["train"] for d in env.decisions] != [1] * 12 + [0]:
        env.error(f"decisions {[d['train'] for d in env.decisions]}")
    env.finish()


@cocotb.test()
async def test_training_slotless(dut):
    """Slotless aborts and rebuilt packets carry version 0 and never train."""
    env = await start_env(dut)
    env.cfg = lms_cfg(3, mu=1, epoch=1)
    env.shadow[0x21] = (0, 0, 0)
    env.qab.queue.append(0x21)
    await run_rebuild(env, 0x22, MISMATCH)
    await run_rebuild(env, 0x23, RECOVERED)
    env.complete(1, 0x24, 0, GOOD, normal=1, mode=MODE_READER1, version=0x77)
    await settle(env)
    await drain_training(env)
    check_training(env, slotless=(0x21, 0x22, 0x23))
    if [(d["tag"], d["train"]) for d in env.decisions] != [(0x21, 0), (0x22, 0), (0x23, 0), (0x24, 1)]:
        env.error(f"decisions {env.decisions}")
    env.finish()


@cocotb.test()
async def test_training_random(dut):
    """Random statuses, kinds, modes, enables changing at any cycle, a stopped output and trainings of random
    length, against the decision rule at every last beat."""
    env = await start_env(dut)
    rng = random.Random(int(os.environ.get("MT_SEED", "1")) * 31 + 7)
    env.tready_chance = 0.7
    env.free_delay = (1, 400)

    async def change_cfg():
        while True:
            await env.cycles(rng.randint(1, 300))
            env.cfg = lms_cfg(rng.randrange(4), rng.randrange(8), rng.getrandbits(16))

    cocotb.start_soon(change_cfg())
    for seq in range(60):
        slot = seq % SLOTS
        if slot in env.slot_tag:
            await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
            env.releases.remove(slot)
        status = rng.choice((GOOD, GOOD, GOOD, GOOD, FAILED, MISCORRECTED, ABORTED))
        env.complete(slot, 0x40 + seq, seq, status, normal=int(rng.random() < 0.8), mode=rng.randrange(4),
                     version=rng.getrandbits(8), unsat=3 if status == FAILED else 0)
        if rng.random() < 0.1:
            env.kill_out.queue.append(slot)
        await env.cycles(rng.randint(0, 300))
    await settle(env)
    await drain_training(env, limit=40000)
    check_training(env)
    dut._log.info(f"{[d['tag'] for d in env.decisions if d['train']]} of {len(env.decisions)} trained, "
                  f"{env.meetings} decisions on the edge of a free pulse")
    env.finish()


@cocotb.test()
async def test_training_meets_free(dut):
    """A decision and a free pulse on one edge leave PLACES unchanged."""
    env = await start_env(dut)
    env.cfg = lms_cfg(1, mu=5, epoch=0x0F0F)
    env.hold_frees = True
    env.tready_chance = 0.5
    for number in range(2):
        env.complete(number, 0x30 + number, number, GOOD, normal=1, mode=MODE_READER0)
    await env.until(lambda: len(env.release_values) == 2, what="two releases")
    env.meet_armed = True
    for number in range(2, 5):
        env.complete(number, 0x30 + number, number, GOOD, normal=1, mode=MODE_READER0)
        await env.until(lambda: len(env.release_values) == number + 1, what=f"release {number}")
    env.meet_armed = False
    if env.meetings != 3:
        env.error(f"{env.meetings} decisions met a free pulse, expected 3")
    for number in range(5, 7):
        env.complete(number % SLOTS, 0x30 + number, number, GOOD, normal=1, mode=MODE_READER0)
        await env.until(lambda: len(env.release_values) == number + 1, what=f"release {number}")
    env.hold_frees = False
    await drain_training(env)
    check_training(env)
    if [d["train"] for d in env.decisions] != [1, 1, 1, 1, 1, 1, 0]:
        env.error(f"decisions {[d['train'] for d in env.decisions]}")
    env.finish()


async def live_sequence(env, pending):
    """mt_sched's live sequence number: the oldest of the in-order sectors whose packets have not left."""
    dut = env.dut
    while pending:
        left = {packet.tag for packet in env.packets}
        while pending and pending[0][1] in left:
            pending.pop(0)
        dut.sch_live_valid.value = int(bool(pending))
        dut.sch_live_seq.value = pending[0][0] if pending else 0
        await RisingEdge(dut.clk)
    dut.sch_live_valid.value = 0


def check_blocks(env, tag, code):
    """Hard-decision reads of a data packet: the information blocks of its code, once each, in order."""
    blocks = [block for read_tag, block in env.hrd_blocks if read_tag == tag]
    want = list(range(CODE_BEATS[code] // 2))
    if blocks != want:
        env.error(f"tag {tag}: blocks read {blocks[:3]}..{blocks[-3:]} ({len(blocks)}), expected 0..{want[-1]}")


async def mixed_codes(env, in_order):
    """Sectors of both codes completed out of sequence order, with gaps on m_axis."""
    rng = env.rng
    env.tready_chance = 0.7
    plan = []
    for number in range(12):
        code = CODE_B if rng.random() < 0.5 else CODE_A
        status = rng.choice((GOOD, GOOD, FAILED, MISCORRECTED))
        plan.append((number, 0x50 + number, code, status))
    plan[0] = (0, 0x50, CODE_B, GOOD)
    plan[1] = (1, 0x51, CODE_A, GOOD)
    order = list(range(len(plan)))
    # the completions of each batch of slots arrive in any order
    batches = [order[start:start + SLOTS] for start in range(0, len(order), SLOTS)]
    pending = [(seq, tag) for seq, tag, _, _ in plan] if in_order else []
    if in_order:
        cocotb.start_soon(live_sequence(env, pending))
    for batch in batches:
        rng.shuffle(batch)
        for seq in batch:
            _, tag, code, status = plan[seq]
            slot = seq % SLOTS
            if slot in env.slot_tag:
                await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
                env.releases.remove(slot)
            env.complete(slot, tag, seq, status, unsat=4 if status == FAILED else 0, in_order=in_order, code=code)
            await env.cycles(rng.randrange(0, 200))
    await env.until(lambda: len(env.packets) == len(plan), limit=40000, what="every packet")
    await settle(env)
    by_tag = {packet.tag: packet for packet in env.packets}
    for seq, tag, code, status in plan:
        env.check_sector(by_tag[tag], tag, status, unsat=4 if status == FAILED else 0, code=code)
        check_blocks(env, tag, code)
    if in_order and [packet.tag for packet in env.packets] != [tag for _, tag, _, _ in plan]:
        env.error(f"in-order packets left as {[hex(packet.tag) for packet in env.packets]}")
    if sorted(env.rec_codes) != sorted((tag, code) for _, tag, code, _ in plan):
        env.error(f"record codes {env.rec_codes}")
    lengths = {(code, len(by_tag[tag].beats)) for _, tag, code, _ in plan}
    if lengths != {(CODE_A, OUT_BEATS), (CODE_B, CODE_BEATS[CODE_B])}:
        env.error(f"packet lengths by code {sorted(lengths)}")


@cocotb.test()
async def test_code_b_completion_mode(dut):
    """Packets of both codes in completion mode: 264 or 258 beats, TLAST on the last, TUSER 15 the code on
    every beat, REC_CODE in the record, and the reads of 132 or 129 hard-decision words."""
    env = await start_env(dut)
    await mixed_codes(env, in_order=False)
    env.finish()


@cocotb.test()
async def test_code_b_in_order(dut):
    """Packets of both codes in in-order mode leave in sequence order with their own lengths and code bits."""
    env = await start_env(dut)
    await mixed_codes(env, in_order=True)
    env.finish()


@cocotb.test()
async def test_code_b_abort(dut):
    """ABORT cuts a code-B packet at the beat after the one on offer, also near its end. A code-B sector aborted
    before its first beat, or FORMAT_ERROR, is one status-only beat with the code set, and a job aborted in the
    queue has code 0."""
    env = await start_env(dut)
    env.tready_chance = 0.6
    seq = 0
    last = CODE_BEATS[CODE_B] - 1
    outcomes = set()
    for after in (1, 100, last - 3, last - 2, last - 1, last):
        slot = seq % SLOTS
        if slot in env.slot_tag:
            await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
            env.releases.remove(slot)
        tag = 0xB0 + seq
        count = len(env.packets)
        env.complete(slot, tag, seq, GOOD, code=CODE_B)
        seq += 1
        await env.until(lambda: len(env.beats) >= after and int(dut.m_axis_tvalid.value), what=f"{after} beats")
        env.kill_out.queue.append(slot)
        await env.until(lambda: len(env.packets) > count, what=f"packet {tag}")
        packet = env.packets[-1]
        cut = len(packet.beats) - 1
        if not after <= cut <= after + 3:
            env.error(f"tag {tag}: kill after {after} beats cut the packet at beat {cut}")
        # a kill that meets the last beat on offer leaves the packet whole
        whole = cut == last and packet.status != ABORTED
        env.check_sector(packet, tag, GOOD, cut=None if whole else cut, code=CODE_B)
        outcomes.add("whole" if whole else "cut")

    if outcomes != {"whole", "cut"}:
        env.error(f"kills near the end of a code-B packet gave only {outcomes}")

    # killed before its first beat, FORMAT_ERROR, and a job aborted in the queue
    env.tready_chance = 0.0
    await env.cycles(2)
    for slot in (0, 1, 2):
        if slot in env.slot_tag:
            await env.until(lambda: env.release(slot), what=f"release of slot {slot}")
            env.releases.remove(slot)
    env.complete(0, 0xC0, seq, GOOD, code=CODE_A)
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="offer of 0xC0")
    env.complete(1, 0xC1, seq + 1, GOOD, code=CODE_B)
    await env.cycles(2)
    env.kill_out.queue.append(1)
    env.complete(2, 0xC2, seq + 2, FORMAT_ERROR, passes=0, iters=0, code=CODE_B)
    env.qab.queue.append(0xC3)
    await env.cycles(4)
    env.tready_chance = 0.8
    await settle(env)
    by_tag = {packet.tag: packet for packet in env.packets}
    env.check_sector(by_tag[0xC0], 0xC0, GOOD, code=CODE_A)
    env.check_sector(by_tag[0xC1], 0xC1, ABORTED, cut=0, code=CODE_B)
    env.check_sector(by_tag[0xC2], 0xC2, FORMAT_ERROR, code=CODE_B)
    env.check_sector(by_tag[0xC3], 0xC3, ABORTED, code=CODE_A)
    codes = dict(env.rec_codes)
    expect = {0xB0 + number: 1 for number in range(6)}
    expect.update({0xC0: 0, 0xC1: 1, 0xC2: 1, 0xC3: 0})
    if codes != expect:
        env.error(f"record codes {codes}, expected {expect}")
    env.finish()


@cocotb.test()
async def test_code_b_outer(dut):
    """A code-B member packet hands 258 collection beats with COL_CODE set, beside a code-A member; a rebuilt
    code-B packet has 258 beats and the code from its completion, also when it is cut or status-only."""
    env = await start_env(dut)
    env.member(0, group=0x0B0B, index=5)
    env.member(1, group=0x0A0A, index=6)
    env.complete(0, 0xD0, 0, GOOD, code=CODE_B)
    env.complete(1, 0xD1, 1, GOOD, code=CODE_A)
    await env.until(lambda: len(env.packets) == 2, what="member packets")
    await settle(env)
    by_tag = {packet.tag: packet for packet in env.packets}
    env.check_sector(by_tag[0xD0], 0xD0, GOOD, code=CODE_B)
    env.check_sector(by_tag[0xD1], 0xD1, GOOD, code=CODE_A)
    expected = []
    for packet in env.packets:
        if packet.tag == 0xD0:
            expected += env.expected_cols(packet, 0x0B0B, 5, code=CODE_B)
        else:
            expected += env.expected_cols(packet, 0x0A0A, 6, code=CODE_A)
    env.check_cols(expected)

    # rebuilt packets of both codes
    env.members = [0x3FFFFF] * SLOTS
    env.cols.clear()
    for tag, status, code in ((0xE0, RECOVERED, CODE_B), (0xE1, MISMATCH, CODE_A), (0xE2, MISMATCH, CODE_B)):
        done = len(env.rdones)
        env.rebuild(tag, status, code=code)
        await env.until(lambda: len(env.rdones) > done, what=f"done pulse of rebuild {tag}")
        env.rebuild_done()
        env.check_rebuilt(env.packets[-1], tag, status, code=code)

    # a code-B rebuild cut near its end, and one killed before its hand-over
    env.rebuild(0xE3, RECOVERED, code=CODE_B)
    await env.until(lambda: len(env.beats) >= CODE_BEATS[CODE_B] - 3, what="beats of 0xE3")
    env.kill(0xE3)
    await env.until(lambda: len(env.rdones) == 4, what="done of 0xE3")
    env.rebuild_done()
    offered = env.kill_offered[0xE3]
    whole = offered == CODE_BEATS[CODE_B]
    env.check_rebuilt(env.packets[-1], 0xE3, RECOVERED, cut=None if whole else offered, code=CODE_B)
    env.kill(0xE4)
    await env.cycles(5)
    done = len(env.rdones)
    env.rebuild(0xE4, ABORTED, status_only=1, code=CODE_B)
    await env.until(lambda: len(env.rdones) > done, what="done of 0xE4")
    env.rebuild_done()
    env.check_rebuilt(env.packets[-1], 0xE4, ABORTED, cut=0, code=CODE_B)
    await settle(env)
    env.check_drained()
    codes = dict(env.rec_codes)
    expect = {0xD0: 1, 0xD1: 0, 0xE0: 1, 0xE1: 0, 0xE2: 1, 0xE3: 1, 0xE4: 1}
    if codes != expect or env.cols:
        env.error(f"record codes {codes}, expected {expect}; {len(env.cols)} collection beats of rebuilt packets")
    env.finish()


@cocotb.test()
async def test_read_retry_cut(dut):
    """An ABORT cuts a packet while the sample buffer stops its hard-decision reads and a read waits on a full
    read channel. The waiting read is never taken back, as the buffer checker of the channel sees, and the packet
    still leaves cut, with its release and record, after every read it asked for has been answered."""
    env = await start_env(dut)
    env.hrd_req.stop_chance = 1.0
    out = dut.u_out
    env.complete(0, 0x60, 0, GOOD)
    await env.until(lambda: int(out.req_want.value) and int(out.req_in_stop.value), what="a read behind a full channel")
    env.abort(0x60)
    waited = 0
    for _ in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        waited += int(out.req_in_stop.value)
    if not waited:
        env.error("the read channel did not stay full over the ABORT")
    env.hrd_req.stop_chance = 0.1
    await env.until(lambda: len(env.packets) > 0, what="packet 0x60")
    offered = env.kill_offered[0x60]
    env.check_sector(env.packets[-1], 0x60, ABORTED if offered == 0 else GOOD, cut=offered)
    await env.until(lambda: env.release(0), what="release of slot 0")
    await env.until(lambda: len(env.records) > 0, what="record of 0x60")
    env.check_record(env.records[-1], 0x60, ABORTED, passes=2, iters=9, slot=0)
    await settle(env)
    if env.hrd_pipe or int(out.pending_q.value):
        env.error("reads of the cut packet still in flight")
    env.finish()
