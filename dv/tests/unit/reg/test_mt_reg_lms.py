"""Register block tests for the noise-predictor adaptation: LMS_CTRL, LMS_STATUS, the epoch, the landing of
published predictors, the APPLY exception, seeding and the order of answers and control entries. Expected
values follow the interface specification, Registers and Parameter registers."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from test_mt_reg import MASK32, P, REC0, REC1, REC_POP, ST_GOOD, RegEnv

LMS_CTRL = 0x018
LMS_STATUS = 0x01C
APPLY = 0x0C0
STAGE_NORMAL = 0x040
STAGE_RECOVERY = 0x060
ACTIVE_NORMAL = 0x080
ACTIVE_RECOVERY = 0x0A0
STAGE_NORMAL_R1 = 0x200
STAGE_RECOVERY_R1 = 0x220
ACTIVE_NORMAL_R1 = 0x240
ACTIVE_RECOVERY_R1 = 0x260

# register index within a set: 0 to 7 the base block, 8 to 15 the reader 1 block
# DEC_CTRL holds OFFSET_B in bits 6:4
RESET_VALUES = {0: 0x00020C0A, 6: 0x01040302, 7: 0x0A280601 | P["OFFSET_B_RESET"] << 4, 8: 0x00020C0A,
                14: 0x00000002}
MASKS = {0: 0x3F3F3F3F, 1: 0x3F, 6: 0x0F0F0707, 7: 0x3F3F0777, 8: 0x3F3F3F3F, 9: 0x3F, 14: 0x7, 15: 0x3}
NP_INDICES = ((2, 3, 4, 5), (10, 11, 12, 13))

MU_RESET = P["LMS_MU_RESET"]
NP_W = P["NP_W"]
KIND_ANSWER, KIND_CONTROL = 0, 1


def reg_addr(base, base_r1, index):
    return base + 4 * index if index < 8 else base_r1 + 4 * (index - 8)


def mask(index):
    return MASKS.get(index, 0x1F1F1F1F)


def np_words(field):
    """Register words NP0 to NP3 of an 80-bit predictor field, set n's p1 at 10 n and p2 at 10 n + 5."""
    words = [0, 0, 0, 0]
    for n in range(8):
        p1 = field >> (10 * n) & 0x1F
        p2 = field >> (10 * n + 5) & 0x1F
        words[n // 2] |= p1 << (16 * (n % 2)) | p2 << (16 * (n % 2) + 8)
    return words


def np_field(words):
    field = 0
    for n in range(8):
        word = words[n // 2] >> (16 * (n % 2))
        field |= (word & 0x1F) << (10 * n) | (word >> 8 & 0x1F) << (10 * n + 5)
    return field


def publish_data(readers, epoch, np0, np1):
    return (readers << P["LPB_READERS_LSB"] | epoch << P["LPB_EPOCH_LSB"] | np0 << P["LPB_NP0_LSB"]
            | np1 << P["LPB_NP1_LSB"])


def answer(landed):
    return KIND_ANSWER << P["LAN_KIND_LSB"] | landed << P["LAN_LANDED_LSB"]


def control(seed, np0, np1):
    return (KIND_CONTROL << P["LAN_KIND_LSB"] | seed << P["LAN_SEED_LSB"] | np0 << P["LAN_NP0_LSB"]
            | np1 << P["LAN_NP1_LSB"])


def pset_np(pset):
    return pset >> P["PS_NP_LSB"] & ((1 << NP_W) - 1), pset >> P["PS_NP1_LSB"] & ((1 << NP_W) - 1)


class Adaptation:
    """The registers as the interface specification defines them: sets, LMS_CTRL, epoch and version."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.stage = [[RESET_VALUES.get(i, 0) for i in range(16)] for _ in range(2)]
        self.active = [[RESET_VALUES.get(i, 0) for i in range(16)] for _ in range(2)]
        self.enable = 0
        self.mu = MU_RESET
        self.epoch = 0
        self.version = 0

    def np(self, reader):
        return np_field([self.active[0][i] for i in NP_INDICES[reader]])

    def cfg(self):
        return self.enable << P["LCF_EN_LSB"] | self.mu << P["LCF_MU_LSB"] | self.epoch << P["LCF_EPOCH_LSB"]

    def edge(self, write=None, publish=None, apply=None):
        """One clock edge with an LMS_CTRL write value, a publish (readers, epoch, np0, np1) and an APPLY
        value; returns the entries the edge sends to mt_lms in their order."""
        entries = []
        landed = publish is not None and publish[1] == self.epoch and write is None
        if publish is not None:
            entries.append(answer(int(landed)))
        if apply is not None and apply & 1:
            for i in range(16):
                kept = any(self.enable >> r & 1 and i in NP_INDICES[r] for r in range(2))
                if not kept:
                    self.active[0][i] = self.stage[0][i]
        if apply is not None and apply & 2:
            self.active[1] = list(self.stage[1])
        if landed:
            readers, _, np0, np1 = publish
            for r, field in enumerate((np0, np1)):
                if readers >> r & 1:
                    for i, word in zip(NP_INDICES[r], np_words(field)):
                        self.active[0][i] = word
            self.version = (self.version + 1) & 0xFFFF
        if write is not None:
            seed = write & 3 & ~self.enable
            self.enable = write & 3
            self.mu = write >> 4 & 7
            self.epoch = (self.epoch + 1) & 0xFFFF
            if seed:
                entries.append(control(seed, self.np(0), self.np(1)))
        return entries


class LmsEnv(RegEnv):
    def __init__(self, dut):
        super().__init__(dut)
        self.ref = Adaptation()
        self.expected_lans = []

    def drive_publish(self, publish):
        self.dut.lms_pub_valid.value = 1
        self.dut.lms_pub_data.value = publish_data(*publish)

    async def publish(self, readers, epoch, np0, np1):
        """One publish on the next edge; checks the parameter bus and the version just before and after it."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.drive_publish((readers, epoch, np0, np1))
        await ReadOnly()
        self.check(int(dut.lms_pub_stop.value) == 0, "publish channel stopped")
        before = self.outputs()
        self.check(before == self.expected_outputs(), f"outputs before the landing edge: {before}, "
                   f"expected {self.expected_outputs()}")
        await RisingEdge(dut.clk)
        edge = self.edge()
        dut.lms_pub_valid.value = 0
        self.expected_lans += [(edge, e) for e in self.ref.edge(publish=(readers, epoch, np0, np1))]
        await ReadOnly()
        after = self.outputs()
        self.check(after == self.expected_outputs(), f"outputs after the landing edge: {after}, "
                   f"expected {self.expected_outputs()}")
        await RisingEdge(dut.clk)
        return edge

    async def write_meeting(self, addr, data, publish=None):
        """A write whose access phase ends on the edge of a publish, if one is given."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 1
        dut.paddr.value = addr
        dut.pwdata.value = data
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        if publish is not None:
            self.drive_publish(publish)
        await ReadOnly()
        slverr = int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        edge = self.edge()
        dut.psel.value = 0
        dut.penable.value = 0
        dut.lms_pub_valid.value = 0
        self.check(slverr == 0, f"write of {data:#x} to {addr:#x} ended with PSLVERR")
        write = data if addr == LMS_CTRL else None
        apply = data if addr == APPLY else None
        self.expected_lans += [(edge + i, e) for i, e in
                               enumerate(self.ref.edge(write=write, publish=publish, apply=apply))]
        await RisingEdge(dut.clk)
        return edge

    async def ctrl(self, value, publish=None):
        return await self.write_meeting(LMS_CTRL, value, publish)

    async def apply(self, value, publish=None):
        return await self.write_meeting(APPLY, value, publish)

    async def stage(self, recovery, index, value):
        base, base_r1 = (STAGE_RECOVERY, STAGE_RECOVERY_R1) if recovery else (STAGE_NORMAL, STAGE_NORMAL_R1)
        slverr, _ = await self.write(reg_addr(base, base_r1, index), value)
        self.check(slverr == 0, f"staging write {index} ended with PSLVERR")
        self.ref.stage[recovery][index] = value & mask(index)

    def outputs(self):
        dut = self.dut
        return {"np": pset_np(int(dut.cfg_pset_normal.value)), "cfg_lms": int(dut.cfg_lms.value),
                "version": int(dut.cfg_lms_version.value)}

    def expected_outputs(self):
        return {"np": (self.ref.np(0), self.ref.np(1)), "cfg_lms": self.ref.cfg(), "version": self.ref.version & 0xFF}

    async def check_all(self, what):
        """Every register of the four sets, LMS_CTRL, LMS_STATUS and the outputs against the reference."""
        ref = self.ref
        for stage, bases in ((ref.stage[0], (STAGE_NORMAL, STAGE_NORMAL_R1)),
                             (ref.stage[1], (STAGE_RECOVERY, STAGE_RECOVERY_R1)),
                             (ref.active[0], (ACTIVE_NORMAL, ACTIVE_NORMAL_R1)),
                             (ref.active[1], (ACTIVE_RECOVERY, ACTIVE_RECOVERY_R1))):
            for index in range(16):
                await self.expect(reg_addr(*bases, index), stage[index], f"{what}: {bases[0]:#x} register {index}")
        await self.expect(LMS_CTRL, ref.enable | ref.mu << 4, f"{what}: LMS_CTRL")
        await self.expect(LMS_STATUS, ref.version, f"{what}: LMS_STATUS")
        await ReadOnly()
        self.check(self.outputs() == self.expected_outputs(),
                   f"{what}: outputs {self.outputs()}, expected {self.expected_outputs()}")
        await RisingEdge(self.dut.clk)

    async def check_lans(self, what):
        """The entries to mt_lms so far, with the edges that registered them, against the reference."""
        await self.cycles(3)
        self.check(self.lans == self.expected_lans,
                   f"{what}: entries {[(e, hex(d)) for e, d in self.lans]}, expected "
                   f"{[(e, hex(d)) for e, d in self.expected_lans]}")
        self.lans = []
        self.expected_lans = []


async def start(dut):
    env = LmsEnv(dut)
    await env.start()
    return env


def random_np(rng):
    return rng.getrandbits(NP_W)


@cocotb.test()
async def test_lms_register_map(dut):
    """Reset values and fields of LMS_CTRL and LMS_STATUS, the access rules and the epoch count."""
    env = await start(dut)
    await env.check_all("after reset")
    await env.expect(LMS_CTRL, MU_RESET << 4, "LMS_CTRL after reset")

    # writable bits only, every write a new epoch, even with the value unchanged
    await env.ctrl(MASK32)
    await env.expect(LMS_CTRL, 0x73, "LMS_CTRL after writing every bit")
    await env.ctrl(MASK32)
    await env.ctrl(0x00000052)
    await env.ctrl(0)
    await env.check_all("after four writes")
    env.check(env.ref.epoch == 4, "reference epoch")
    await env.check_lans("writes from zero, twice with the same value, then 0x52 and 0")

    # LMS_STATUS is read only, its writes are refused and start no epoch
    await env.expect_write(LMS_STATUS, MASK32, False, "write to LMS_STATUS")
    await env.check_all("after a refused write")

    # TRAINING and PLACES come from mt_lms and mt_out
    for training, places in ((1, 0), (0, 1), (0, 2), (1, 3)):
        await RisingEdge(dut.clk)
        dut.lms_training.value = training
        dut.out_lms_places.value = places
        await env.expect(LMS_STATUS, training << 16 | places << 17, f"LMS_STATUS with training {training}, "
                         f"places {places}")
    dut.lms_training.value = 0
    dut.out_lms_places.value = 0

    # unaligned and neighbouring addresses stay unmapped
    for addr in (0x019, 0x01A, 0x01B, 0x01D, 0x01E, 0x020, 0x03C):
        rdata, slverr = await env.read(addr)
        env.check(slverr == 1 and rdata == 0, f"read of unmapped {addr:#x}: data {rdata:#x} slverr {slverr}")
        await env.expect_write(addr, MASK32, False, f"write to unmapped {addr:#x}")
    await env.check_all("after unmapped accesses")
    await env.check_lans("refused and unmapped accesses")
    env.finish()


@cocotb.test()
async def test_landing(dut):
    """Updates of the current epoch land on the predictors of their readers and count the version; stale and
    future epochs are dropped."""
    env = await start(dut)
    rng = random.Random(11)
    await env.ctrl(0x01)
    await env.check_lans("enable of reader 0 from reset predictors")

    np0, np1 = random_np(rng), random_np(rng)
    await env.publish(1, 1, np0, np1)
    await env.check_all("reader 0 landed")
    env.check(env.ref.np(0) == np0 and env.ref.np(1) == 0, "reference after the first landing")

    for epoch in (0, 2, 0xFFFF):
        await env.publish(1, epoch, random_np(rng), random_np(rng))
    await env.check_all("stale and future epochs")
    await env.check_lans("one landing and three drops")

    # reader 1 enabled: its seed holds both readers' active fields
    await env.ctrl(0x33)
    await env.publish(3, 2, random_np(rng), random_np(rng))
    await env.publish(2, 2, random_np(rng), random_np(rng))
    await env.publish(1, 2, random_np(rng), random_np(rng))
    await env.check_all("joint landings")
    env.check(env.ref.version == 4, "reference version")
    await env.check_lans("seed of reader 1 and three landings")
    env.finish()


@cocotb.test()
async def test_landing_meets_write(dut):
    """An LMS_CTRL write on the landing edge drops the update; the answer goes ahead of the seed it sends."""
    env = await start(dut)
    rng = random.Random(12)
    await env.ctrl(0x01)
    await env.ctrl(0x01, publish=(1, 1, random_np(rng), random_np(rng)))
    await env.check_all("update on the edge of a write that keeps the enables")
    await env.publish(1, 2, random_np(rng), random_np(rng))
    await env.ctrl(0x03, publish=(1, 2, random_np(rng), random_np(rng)))
    await env.check_all("update on the edge of a write that enables reader 1")
    await env.ctrl(0x00, publish=(1, 3, random_np(rng), random_np(rng)))
    await env.ctrl(0x01)
    await env.check_all("disable on a landing edge and enable again")
    await env.check_lans("meetings of updates and writes")
    env.finish()


@cocotb.test()
async def test_apply_exception(dut):
    """APPLY of the normal set leaves the predictors of each enabled reader, also on a landing edge; APPLY of
    the recovery set copies every field."""
    env = await start(dut)
    rng = random.Random(13)
    for enable in (0x1, 0x2, 0x3, 0x0):
        for recovery in (0, 1):
            for index in range(16):
                await env.stage(recovery, index, rng.getrandbits(32))
        await env.ctrl(enable)
        await env.apply(1)
        await env.apply(2)
        await env.check_all(f"APPLY with enables {enable:#x}")

    # APPLY and a landing on one edge both take effect
    for enable, readers in ((0x1, 1), (0x2, 2), (0x3, 3), (0x3, 1)):
        await env.ctrl(enable)
        for index in range(16):
            await env.stage(0, index, rng.getrandbits(32))
        await env.apply(1, publish=(readers, env.ref.epoch, random_np(rng), random_np(rng)))
        await env.check_all(f"APPLY on the landing edge of readers {readers}, enables {enable:#x}")
    await env.check_lans("APPLY and landings")
    env.finish()


@cocotb.test()
async def test_seeding(dut):
    """A write that enables a reader sends one control entry with the readers to seed and both readers' active
    predictors; a write that enables no new reader sends nothing."""
    env = await start(dut)
    rng = random.Random(14)
    for recovery in (0, 1):
        for index in range(16):
            await env.stage(recovery, index, rng.getrandbits(32))
    await env.apply(3)
    for value in (0x01, 0x01, 0x03, 0x02, 0x00, 0x02, 0x03, 0x00, 0x03, 0x70):
        await env.ctrl(value)
        if env.ref.enable:
            await env.publish(env.ref.enable, env.ref.epoch, random_np(rng), random_np(rng))
    await env.check_all("after the enables")
    await env.check_lans("enables and landings")

    # the seed follows the landed values exactly as the active set holds them
    await env.ctrl(0x00)
    for index in range(16):
        await env.stage(0, index, rng.getrandbits(32))
    await env.apply(1)
    await env.ctrl(0x03)
    await env.check_all("seed from a new staging set")
    await env.check_lans("seed after APPLY")
    env.finish()


@cocotb.test()
async def test_lms_reset(dut):
    """Reset clears LMS_CTRL, the epoch and the version, and the predictors go back to their reset values."""
    env = await start(dut)
    rng = random.Random(15)
    await env.ctrl(0x53)
    await env.publish(3, 1, random_np(rng), random_np(rng))
    await env.ctrl(0x63)
    await env.check_all("before reset")
    await env.check_lans("before reset")
    await env.reset()
    env.ref.reset()
    await env.check_all("after reset")
    # the epoch starts again from zero
    await env.publish(3, 0, random_np(rng), random_np(rng))
    await env.ctrl(0x01)
    await env.publish(1, 1, random_np(rng), random_np(rng))
    await env.check_all("landings after reset")
    await env.check_lans("after reset")
    env.finish()


@cocotb.test()
async def test_record_lms_fields(dut):
    """REC1 shows TRAINED and the record's version, and the other fields stay where they were."""
    env = await start(dut)
    await env.record(0x31, ST_GOOD, passes=1, iters=5, unsat=0x123, trained=1, version=0xA5)
    await env.record(0x32, ST_GOOD, unsat=0xFFF, trained=0, version=0x5A)
    await env.record(0x33, ST_GOOD, trained=1, version=0)
    for tag, unsat, trained, version in ((0x31, 0x123, 1, 0xA5), (0x32, 0xFFF, 0, 0x5A), (0x33, 0, 1, 0)):
        rdata, _ = await env.read(REC0)
        env.check(rdata & 0xFF == tag and rdata >> 31, f"REC0 of tag {tag:#x}: {rdata:#x}")
        await env.expect(REC1, unsat | trained << 12 | version << 16, f"REC1 of tag {tag:#x}")
        await env.write(REC_POP, 0)
    env.finish()


@cocotb.test()
async def test_random_adaptation(dut):
    """Random control writes, stale and current updates, staging writes and APPLYs, alone and on one edge."""
    env = await start(dut)
    rng = random.Random(int(cocotb.RANDOM_SEED))
    for step in range(120):
        choice = rng.random()
        readers = rng.choice((1, 2, 3))
        epoch = env.ref.epoch if rng.random() < 0.7 else rng.getrandbits(16)
        publish = (readers, epoch, random_np(rng), random_np(rng))
        if choice < 0.25:
            await env.ctrl(rng.getrandbits(32), publish=publish if rng.random() < 0.3 else None)
        elif choice < 0.55:
            await env.publish(*publish)
        elif choice < 0.75:
            await env.stage(rng.getrandbits(1), rng.randrange(16), rng.getrandbits(32))
        else:
            await env.apply(rng.choice((1, 2, 3)), publish=publish if rng.random() < 0.5 else None)
        if step % 30 == 29:
            await env.check_all(f"random step {step}")
            await env.check_lans(f"random step {step}")
    env.finish()


@cocotb.test()
async def test_lms_ctrl_after_reset(dut):
    """An LMS_CTRL write whose setup phase was in reset ends with PSLVERR and starts no epoch."""
    env = await start(dut)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = LMS_CTRL
    dut.pwdata.value = 0x73
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    dut.penable.value = 1
    slverr, waits = await env.end_access()
    env.check(waits == 1, f"LMS_CTRL write after reset: {waits} wait states, expected 1")
    env.check(slverr == 1, f"LMS_CTRL write in the first cycle after reset: PSLVERR {slverr}")
    await env.cycles(2)
    await env.check_all("after a write in the first cycle after reset")
    await env.check_lans("write in the first cycle after reset")
    await env.ctrl(0x73)
    await env.check_all("first write after reset")
    await env.check_lans("first write after reset")
    env.finish()
