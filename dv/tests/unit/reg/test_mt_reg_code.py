"""Register block tests for code B: JOB_PUSH_B beside JOB_PUSH, the code in the job answer, OFFSET_B in every
parameter set, and the code bits of CAPS, REC0, ENC_GROUP, OEC_OPEN and CTX_STATUS. Expected values follow the
interface specification, Registers, Jobs and tags and Outer erasure code."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from test_mt_reg import (CTX_STATUS, ENC_GROUP, IRQ_JOB_REJECT, IRQ_STATUS, JOB_PUSH, OEC_OPEN, P, REC0, REC_POP,
                         RECOVER, ST_FAILED, ST_GOOD, Context, RegEnv, ctx_reg, egr, enc_group, job, oec_open,
                         open_data)

JOB_PUSH_B = 0x130
CAPS = 0x010
STATUS = 0x004
APPLY = 0x0C0
DEC_CTRL = 0x1C
STAGE_NORMAL = 0x040
STAGE_RECOVERY = 0x060
ACTIVE_NORMAL = 0x080
ACTIVE_RECOVERY = 0x0A0
QUEUE_DEPTH = 16
CODE_A, CODE_B = 0, 1
PUSH_REGISTER = {CODE_A: JOB_PUSH, CODE_B: JOB_PUSH_B}


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def dec_ctrl(offset, offset_b, pass_cap=6, iter_cap=40, budget=10):
    return offset | offset_b << 4 | pass_cap << 8 | iter_cap << 16 | budget << 24


class CodeEnv(RegEnv):
    async def record_code(self, tag, status, code, held=0, slot=7):
        """A completion record with the code field of the record channel."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.out_rec_valid.value = 1
        dut.out_rec_data.value = (tag << P["REC_TAG_LSB"] | status << P["REC_STATUS_LSB"]
                                  | held << P["REC_HELD_LSB"] | slot << P["REC_SLOT_LSB"]
                                  | code << P["REC_CODE_LSB"])
        await RisingEdge(dut.clk)
        dut.out_rec_valid.value = 0

    def answers(self):
        """Job answers and unknown answers since the last look, as (kind, tag, code)."""
        found = [(field(d, P["CMD_KIND_LSB"], 2), field(d, P["CMD_TAG_LSB"], 8), field(d, P["CMD_CODE_LSB"], 1))
                 for _, d in self.cmds]
        self.cmds = []
        return found

    async def expect_queued(self, count, what):
        rdata, slverr = await self.read(STATUS)
        self.check(not slverr and rdata & 0x1F == count, f"{what}: STATUS {rdata:#x}, expected {count} queued jobs")

    async def push(self, tag, code, accepted=True, **fields):
        await self.expect_write(PUSH_REGISTER[code], job(tag, **fields), accepted,
                                f"push of tag {tag} in code {'AB'[code]}")

    async def bind(self, tag, slot, expected_code, what):
        """Lookup of a queued tag, its answer with the expected code, and the slot freed again by a record."""
        await self.lookup(tag, slot)
        found = self.answers()
        self.check(found == [(0, tag, expected_code)],
                   f"{what}: answers {found}, expected the job answer of tag {tag} in code {'AB'[expected_code]}")


async def start(dut):
    env = CodeEnv(dut)
    await env.start()
    return env


@cocotb.test()
async def test_interleaved_pushes(dut):
    """Pushes of both codes interleaved fill the one queue, and each job answer carries the code of its push."""
    env = await start(dut)
    rng = random.Random(cocotb.RANDOM_SEED)
    for rounds in range(3):
        tags = rng.sample(range(256), QUEUE_DEPTH)
        codes = [rng.randrange(2) for _ in tags]
        codes[rounds % QUEUE_DEPTH] = CODE_A
        codes[(rounds + 1) % QUEUE_DEPTH] = CODE_B
        for count, (tag, code) in enumerate(zip(tags, codes)):
            await env.push(tag, code, in_order=rng.randrange(2), hold=rng.randrange(2))
            await env.expect_queued(count + 1, f"queued jobs after push {count + 1}")

        # bind in push order, and in a shuffled order in the second round
        order = list(range(QUEUE_DEPTH))
        if rounds == 1:
            rng.shuffle(order)
        for step, index in enumerate(order):
            slot = step % 6
            await env.bind(tags[index], slot, codes[index], f"round {rounds} job {index}")
            await env.record_code(tags[index], ST_GOOD, codes[index], slot=slot)
            await env.cycles(2)
        await env.expect_queued(0, f"queue after round {rounds}")
        for _ in range(QUEUE_DEPTH):
            await env.write(REC_POP, 0)
    env.finish()


@cocotb.test()
async def test_push_b_rejects(dut):
    """JOB_PUSH_B is rejected like JOB_PUSH on a full queue and on a tag in use, with PSLVERR and JOB_REJECT only."""
    env = await start(dut)
    await env.write(IRQ_STATUS, 0xFF)

    # a tag queued by either register is in use for both
    await env.push(10, CODE_A)
    await env.push(11, CODE_B)
    for tag, code in ((10, CODE_B), (11, CODE_A), (11, CODE_B), (10, CODE_A)):
        await env.push(tag, code, accepted=False)
        rdata, _ = await env.read(IRQ_STATUS)
        env.check(rdata & IRQ_JOB_REJECT, f"JOB_REJECT not set by the push of tag {tag} in code {'AB'[code]}")
        await env.write(IRQ_STATUS, IRQ_JOB_REJECT)
    await env.expect_queued(2, "queued jobs after rejected pushes")

    # a bound tag is in use as well
    await env.bind(10, 0, CODE_A, "tag 10 after rejected pushes of its tag")
    await env.push(10, CODE_B, accepted=False)
    await env.write(IRQ_STATUS, 0xFF)

    # full queue
    tags = list(range(100, 100 + QUEUE_DEPTH - 1))
    for count, tag in enumerate(tags):
        await env.push(tag, count % 2)
    await env.expect_queued(QUEUE_DEPTH, "full queue")
    rdata, _ = await env.read(IRQ_STATUS)
    env.check(not rdata & IRQ_JOB_REJECT, "JOB_REJECT set by accepted pushes")
    for code in (CODE_B, CODE_A):
        await env.push(200, code, accepted=False)
        rdata, _ = await env.read(IRQ_STATUS)
        env.check(rdata & IRQ_JOB_REJECT, f"JOB_REJECT not set by a push in code {'AB'[code]} to a full queue")
        await env.write(IRQ_STATUS, IRQ_JOB_REJECT)
    await env.expect_queued(QUEUE_DEPTH, "full queue after rejected pushes")

    # the rejected pushes changed no entry, and tag 200 was never queued
    await env.bind(11, 1, CODE_B, "tag 11")
    for count, tag in enumerate(tags):
        await env.bind(tag, 2 + count % 4, count % 2, f"queued tag {tag}")
        await env.record_code(tag, ST_GOOD, count % 2, slot=2 + count % 4)
    await env.lookup(200, 3)
    found = env.answers()
    env.check(found == [(1, 200, 0)], f"lookup of a tag whose pushes were rejected: answers {found}")
    env.finish()


@cocotb.test()
async def test_offset_b(dut):
    """OFFSET_B in DEC_CTRL of each set: reset value, field mask, APPLY, the normal bus and a recovery command."""
    env = await start(dut)
    reset = dec_ctrl(1, P["OFFSET_B_RESET"])
    for base in (STAGE_NORMAL, STAGE_RECOVERY, ACTIVE_NORMAL, ACTIVE_RECOVERY):
        await env.expect(base + DEC_CTRL, reset, f"DEC_CTRL at {base:#x} after reset")
    pset = int(dut.cfg_pset_normal.value)
    env.check(field(pset, P["PS_OFFSET_B_LSB"], 3) == P["OFFSET_B_RESET"], "OFFSET_B on the bus after reset")

    # OFFSET_B is three bits, bit 7 stays reserved
    await env.write(STAGE_NORMAL + DEC_CTRL, dec_ctrl(3, 5) | 0x88)
    await env.write(STAGE_RECOVERY + DEC_CTRL, dec_ctrl(2, 6))
    await env.expect(STAGE_NORMAL + DEC_CTRL, dec_ctrl(3, 5), "staging normal DEC_CTRL")
    await env.expect(ACTIVE_NORMAL + DEC_CTRL, reset, "active normal DEC_CTRL before APPLY")
    pset = int(dut.cfg_pset_normal.value)
    env.check(field(pset, P["PS_OFFSET_B_LSB"], 3) == P["OFFSET_B_RESET"], "OFFSET_B on the bus before APPLY")

    await env.write(APPLY, 1)
    await env.expect(ACTIVE_NORMAL + DEC_CTRL, dec_ctrl(3, 5), "active normal DEC_CTRL after APPLY")
    await env.expect(ACTIVE_RECOVERY + DEC_CTRL, reset, "active recovery DEC_CTRL after APPLY of the normal set")
    pset = int(dut.cfg_pset_normal.value)
    env.check(field(pset, P["PS_OFFSET_LSB"], 3) == 3 and field(pset, P["PS_OFFSET_B_LSB"], 3) == 5,
              f"offsets on the bus after APPLY: {field(pset, P['PS_OFFSET_LSB'], 3)}, "
              f"{field(pset, P['PS_OFFSET_B_LSB'], 3)}")
    await env.write(APPLY, 2)
    await env.expect(ACTIVE_RECOVERY + DEC_CTRL, dec_ctrl(2, 6), "active recovery DEC_CTRL after APPLY")

    # a recovery command takes the active recovery set with both offsets
    await env.push(30, CODE_B, hold=1)
    await env.bind(30, 4, CODE_B, "held job")
    await env.record_code(30, ST_FAILED, CODE_B, held=1, slot=4)
    await env.cycles(2)
    env.rcmds = []
    await env.expect_write(RECOVER, 30 | 31 << 8, True, "RECOVER of the held code-B job")
    env.check(len(env.rcmds) == 1, f"{len(env.rcmds)} recovery commands")
    if env.rcmds:
        data = env.rcmds[0][1]
        rc_pset = data >> P["RC_PSET_LSB"]
        env.check(field(data, P["RC_SLOT_LSB"], 3) == 4 and field(data, P["RC_TAG_LSB"], 8) == 31,
                  f"recovery command {data:#x}")
        env.check(field(rc_pset, P["PS_OFFSET_LSB"], 3) == 2 and field(rc_pset, P["PS_OFFSET_B_LSB"], 3) == 6,
                  f"offsets of the recovery command: {field(rc_pset, P['PS_OFFSET_LSB'], 3)}, "
                  f"{field(rc_pset, P['PS_OFFSET_B_LSB'], 3)}")

    # reset restores every set
    await env.reset()
    for base in (STAGE_NORMAL, STAGE_RECOVERY, ACTIVE_NORMAL, ACTIVE_RECOVERY):
        await env.expect(base + DEC_CTRL, reset, f"DEC_CTRL at {base:#x} after a reset")
    env.finish()


@cocotb.test()
async def test_code_bits(dut):
    """CAPS.CODE_B, REC0.CODE, ENC_GROUP.CODE, OEC_OPEN's code and CTX_STATUS.CODE."""
    env = await start(dut)
    await env.expect(CAPS, 0x12, "CAPS")

    # records keep their code
    for tag, code in ((5, CODE_B), (6, CODE_A), (7, CODE_B)):
        await env.record_code(tag, ST_GOOD, code)
    for tag, code in ((5, CODE_B), (6, CODE_A), (7, CODE_B)):
        await env.expect(REC0, 1 << 31 | tag | code << 25, f"REC0 of tag {tag}")
        await env.write(REC_POP, 0)

    # ENC_GROUP: the code is read back and driven, with ENABLE set or clear, and takes no part in the check
    for g, e, enable, code in ((0, 0, 0, CODE_B), (4, 1, 1, CODE_B), (4, 1, 1, CODE_A), (0, 3, 0, CODE_B)):
        value = enc_group(g, e, enable) | code << 24
        setup = await env.expect_write(ENC_GROUP, value, True, f"ENC_GROUP {value:#x}")
        env.expect_pulse("enc", setup + 1, egr(g, e, enable) | code << P["EGR_CODE_LSB"], f"ENC_GROUP {value:#x}")
        await env.expect(ENC_GROUP, value, f"ENC_GROUP read after {value:#x}")
    await env.expect_write(ENC_GROUP, enc_group(0, 1, 1), False, "ENC_GROUP with G = 0 in code A")
    await env.expect_write(ENC_GROUP, enc_group(5, 3, 1) | 1 << 24, False, "ENC_GROUP with E = 3 in code B")
    env.expect_no_pulse("enc", "rejected ENC_GROUP writes")
    await env.expect(ENC_GROUP, enc_group(0, 3, 0) | 1 << 24, "ENC_GROUP after rejected writes")

    # OEC_OPEN gives its code to mt_oec
    for group, context, code in ((0x155, 0, CODE_B), (0x156, 1, CODE_A), (0x157, 2, CODE_B)):
        setup = await env.expect_write(OEC_OPEN, oec_open(group, 8, 2, context) | code << 31, True,
                                       f"OEC_OPEN of group {group:#x}")
        env.expect_pulse("open", setup, open_data(group, 8, 2, context) | code << P["OPN_CODE_LSB"],
                         f"OEC_OPEN of group {group:#x} in code {'AB'[code]}")

    # CTX_STATUS shows the code of each context
    env.contexts = [Context(opened=1, group=0x20 + c, g=4, e=1) for c in range(4)]
    codes = [CODE_B, CODE_A, CODE_A, CODE_B]
    await RisingEdge(dut.clk)
    dut.oec_ctx_state.value = sum((c.bus() | code << P["CST_CODE_LSB"]) << (i * P["CST_W"])
                                  for i, (c, code) in enumerate(zip(env.contexts, codes)))
    for context, code in enumerate(codes):
        expected = (0x20 + context) | 1 << 15 | 4 << 16 | 1 << 22 | code << 31
        await env.expect(ctx_reg(context, CTX_STATUS), expected, f"CTX_STATUS of context {context}")

    # reset clears the group register's code
    await env.reset()
    await env.expect(ENC_GROUP, 0, "ENC_GROUP after reset")
    env.check(int(dut.cfg_enc_group.value) == 0, "cfg_enc_group after reset")
    env.finish()


@cocotb.test()
async def test_code_reset(dut):
    """Reset empties the queue of code-B jobs, and a tag pushed again by JOB_PUSH is a code-A job."""
    env = await start(dut)
    for tag in (40, 41, 42):
        await env.push(tag, CODE_B)
    await env.reset()
    await env.expect_queued(0, "queued jobs after reset")
    await env.lookup(40, 0)
    found = env.answers()
    env.check(found == [(1, 40, 0)], f"lookup after reset: answers {found}")
    for tag in (41, 42):
        await env.push(tag, CODE_A)
    await env.push(43, CODE_B)
    await env.bind(42, 1, CODE_A, "tag 42 pushed by JOB_PUSH after reset")
    await env.bind(43, 2, CODE_B, "tag 43 pushed by JOB_PUSH_B after reset")
    await env.bind(41, 3, CODE_A, "tag 41 pushed by JOB_PUSH after reset")
    env.finish()
