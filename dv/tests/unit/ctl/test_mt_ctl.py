"""Control cluster tests: mt_reg, mt_sched and mt_out with stand-ins for the
sample buffer, the detector, the decoder and the hard-decision reads."""

import collections
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from ctl_env import (ABORT, ACTIVE_NORMAL, ACTIVE_NORMAL_R1, ACTIVE_RECOVERY, ACTIVE_RECOVERY_R1, APPLY, CAPS,
                     CLOCK_CTRL, CODE_A, CODE_B, LMS_CTRL, LMS_STATUS,
                     COUNT_CLEAR, COUNTERS, EW0, EW1, EW_CTRL, EW_READERS, FAILED, FORMAT_ERROR, GOOD, ID,
                     IRQ_ABORT_UNKNOWN, IRQ_ENABLE, IRQ_ENC_ERROR, IRQ_JOB_REJECT, IRQ_RECORD,
                     IRQ_RECORD_OVERFLOW, IRQ_STATUS, IRQ_UNKNOWN_TAG, JOB_PUSH, JOB_PUSH_B, MISCORRECTED, ABORTED,
                     MODE_JOINT, MODE_READER0, MODE_READER1, R1_RESET, READER_MODE, REC0, REC1, REC_POP,
                     RECOVER, RELEASE, STAGE_NORMAL, STAGE_NORMAL_R1, STAGE_RECOVERY, STAGE_RECOVERY_R1,
                     STATUS, TAG_UNRESERVE, P, PARAM_RESET, CtlEnv, Pset, Sector, bits, param_mask, r1_mask)
from mtmodel.params import RESET_READER1_REGS, RESET_REGS, ParamSet


def dec_ctrl(offset, pass_cap, iter_cap, budget):
    return offset | pass_cap << 8 | iter_cap << 16 | budget << 24


async def apply_set(env, regs):
    for index, value in enumerate(regs):
        await env.write(STAGE_NORMAL + 4 * index, value)
    await env.write(APPLY, 1)


async def expect_reg(env, addr, value, what=None):
    rdata, slverr = await env.read(addr)
    if slverr or rdata != value:
        env.error(f"{what or hex(addr)}: read {rdata:#x} slverr {slverr}, expected {value:#x}")


async def irq_bits(env):
    rdata, _ = await env.read(IRQ_STATUS)
    return rdata


async def start_env(dut, poll=True, **kwargs):
    env = CtlEnv(dut, **kwargs)
    await env.start()
    if poll:
        cocotb.start_soon(env.record_poller())
    return env


@cocotb.test()
async def test_registers(dut):
    """Reset values, access rules, staging and APPLY, IRQ_STATUS and irq, counters."""
    env = CtlEnv(dut, timeout=20000)
    env.record_poll = False
    await env.start()

    await expect_reg(env, ID, 0x4D540100, "ID")
    await expect_reg(env, STATUS, 0, "STATUS")
    await expect_reg(env, IRQ_STATUS, 0, "IRQ_STATUS")
    await expect_reg(env, IRQ_ENABLE, 0, "IRQ_ENABLE")
    for base in (STAGE_NORMAL, STAGE_RECOVERY, ACTIVE_NORMAL, ACTIVE_RECOVERY):
        for index, value in enumerate(PARAM_RESET):
            await expect_reg(env, base + 4 * index, value, f"set {base:#x} register {index}")
    if tuple(RESET_REGS) != PARAM_RESET:
        env.error("the model's parameter reset values differ from the register specification")
    if bits(int(dut.cfg_pset_normal.value), P["PS_OSCALE_LSB"], P["OSCALE_W"]) != 1:
        env.error("OSCALE of the reset normal set is not 1 on the parameter bus")
    for addr in (EW0, EW1, EW_CTRL, REC0, REC1):
        await expect_reg(env, addr, 0)
    for index in range(10):
        await expect_reg(env, COUNTERS + 4 * index, 0, f"counter {index}")

    # staging takes only the listed fields, APPLY copies one set at a time
    for index in range(8):
        await env.write(STAGE_NORMAL + 4 * index, 0xFFFFFFFF)
        await env.write(STAGE_RECOVERY + 4 * index, 0xA5A5A5A5)
    for index in range(8):
        await expect_reg(env, STAGE_NORMAL + 4 * index, param_mask(index))
        await expect_reg(env, ACTIVE_NORMAL + 4 * index, PARAM_RESET[index])
    await env.write(APPLY, 1)
    for index in range(8):
        await expect_reg(env, ACTIVE_NORMAL + 4 * index, param_mask(index))
        await expect_reg(env, ACTIVE_RECOVERY + 4 * index, PARAM_RESET[index])
    await env.write(APPLY, 2)
    for index in range(8):
        await expect_reg(env, ACTIVE_RECOVERY + 4 * index, 0xA5A5A5A5 & param_mask(index))
    if int(dut.cfg_pset_normal.value) != ParamSet.from_regs([param_mask(i) for i in range(8)]).to_bus():
        env.error("cfg_pset_normal does not follow the active normal set")

    # OSCALE sits in DET_SCALE 27:24 and on the bus above OSHIFT
    await env.write(STAGE_NORMAL + 0x18, 0xA5000000)
    await env.write(APPLY, 1)
    await expect_reg(env, ACTIVE_NORMAL + 0x18, 0x05000000, "DET_SCALE with only OSCALE written")
    pset = int(dut.cfg_pset_normal.value)
    if bits(pset, P["PS_OSCALE_LSB"], P["OSCALE_W"]) != 5 or bits(pset, P["PS_OSHIFT_LSB"], 4) != 0:
        env.error(f"DET_SCALE 0x05000000 gives parameter bus {pset:#x}")

    # read-only, write-only, unmapped and unaligned addresses
    for addr in (ID, STATUS, ACTIVE_NORMAL, ACTIVE_RECOVERY + 0x1C, REC0, REC1, COUNTERS, COUNTERS + 0x24):
        before, _ = await env.read(addr)
        if not await env.write(addr, 0x12345678):
            env.error(f"write to read-only {addr:#x} without PSLVERR")
        await expect_reg(env, addr, before)
    for addr in (APPLY, JOB_PUSH, JOB_PUSH_B, ABORT, RECOVER, RELEASE, TAG_UNRESERVE, REC_POP, COUNT_CLEAR):
        rdata, slverr = await env.read(addr)
        if not slverr or rdata:
            env.error(f"read of write-only {addr:#x}: data {rdata:#x} slverr {slverr}")
    for addr in (0x020, 0x03C, 0x0C4, 0x0E0, 0x134, 0x170, 0x178, 0x180, 0x350, 0xFFC, 0x001, 0x042, 0x102):
        rdata, slverr = await env.read(addr)
        if not slverr or rdata:
            env.error(f"read of unmapped {addr:#x}: data {rdata:#x} slverr {slverr}")
        if not await env.write(addr, 0xFFFFFFFF):
            env.error(f"write to unmapped {addr:#x} without PSLVERR")
    await expect_reg(env, STATUS, 0, "STATUS after unmapped writes")

    # erasure windows
    await env.write(EW0, 0xDEADBEEF)
    await env.write(EW1, 0x00FF1234)
    await env.write(EW_CTRL, 0xFFFFFFFF)
    await expect_reg(env, EW0, 0xDEADBEEF)
    await expect_reg(env, EW1, 0x00FF1234)
    await expect_reg(env, EW_CTRL, 0x3)

    # RECOVER of a tag that is not held ends with PSLVERR
    if not await env.write(RECOVER, 0x0201):
        env.error("RECOVER of a tag that is not held without PSLVERR")

    # interrupts: status bits, enables, W1C and the irq level
    await env.write(IRQ_ENABLE, 0xFFFFFFFF)
    await expect_reg(env, IRQ_ENABLE, 0xFF)
    await env.write(IRQ_ENABLE, 0)
    await env.write(ABORT, 0x77)
    await expect_reg(env, IRQ_STATUS, IRQ_ABORT_UNKNOWN)
    if int(dut.irq.value):
        env.error("irq high with no enable")
    await env.write(IRQ_ENABLE, IRQ_ABORT_UNKNOWN)
    await ReadOnly()
    if not int(dut.irq.value):
        env.error("irq low with an enabled status bit")
    await env.write(IRQ_STATUS, IRQ_JOB_REJECT)
    await expect_reg(env, IRQ_STATUS, IRQ_ABORT_UNKNOWN)
    await env.write(IRQ_STATUS, IRQ_ABORT_UNKNOWN)
    await expect_reg(env, IRQ_STATUS, 0)
    await ReadOnly()
    if int(dut.irq.value):
        env.error("irq high after W1C")
    await RisingEdge(dut.clk)
    dut.enc_error.value = 1
    await RisingEdge(dut.clk)
    dut.enc_error.value = 0
    await expect_reg(env, IRQ_STATUS, IRQ_ENC_ERROR)
    await env.write(IRQ_STATUS, 0x3F)

    # job push and reject, queued count
    await env.push(5)
    await env.push(5, expect_ok=False)
    await expect_reg(env, IRQ_STATUS, IRQ_JOB_REJECT)
    await expect_reg(env, STATUS, 1, "STATUS with one queued job")

    # an unknown sector counts, COUNT_CLEAR clears
    env.add_sector(Sector(tag=200, fill=10), known=False)
    await env.settle()
    await expect_reg(env, COUNTERS + 4 * 6, 1, "UNKNOWN")
    await expect_reg(env, IRQ_STATUS, IRQ_JOB_REJECT | IRQ_UNKNOWN_TAG)
    await env.write(COUNT_CLEAR, 0)
    await expect_reg(env, COUNTERS + 4 * 6, 0, "UNKNOWN after COUNT_CLEAR")
    if env.packets:
        env.error("packet for an unknown tag")
    env.finish()


@cocotb.test()
async def test_jobs_out_of_order(dut):
    """Sectors bind to queued jobs by tag, whatever the queue order; schedule caps."""
    env = await start_env(dut, timeout=60000)
    scripts = [
        [("conv", 4, True)],
        [("conv", 0, True)],
        [("fail", 0), ("conv", 7, False)],
        [("fail", 0), ("fail", 0), ("conv", 3, True)],
        [],
        [("fail", 0), ("conv", 25, True)],
    ]
    tags = [10, 11, 12, 13, 14, 15]
    for tag in tags:
        await env.push(tag)
    for index, tag in enumerate([13, 10, 15, 11, 14, 12]):
        env.add_sector(Sector(tag=tag, script=scripts[index], fill=env.rng.randint(10, 80)))
    await env.settle()

    # small and zero caps: a zero field counts as one
    await env.write(STAGE_NORMAL + 0x1C, dec_ctrl(2, 3, 12, 5))
    await env.write(APPLY, 1)
    for tag in (20, 21, 22):
        await env.push(tag)
    env.add_sector(Sector(tag=21, script=[("fail", 0), ("fail", 0), ("fail", 0), ("fail", 0)]))
    env.add_sector(Sector(tag=22, script=[("fail", 0), ("conv", 9, True)]))
    env.add_sector(Sector(tag=20, script=[("fail", 0), ("fail", 0), ("conv", 1, True)]))
    await env.settle()
    await env.write(STAGE_NORMAL + 0x1C, dec_ctrl(0, 0, 0, 0))
    await env.write(APPLY, 1)
    for tag in (30, 31):
        await env.push(tag)
    env.add_sector(Sector(tag=31, script=[("fail", 5)]))
    env.add_sector(Sector(tag=30, script=[("conv", 4, True)]))
    await env.settle()

    # a sector of the wrong length
    await env.push(40)
    env.add_sector(Sector(tag=40, len_ok=False))
    await env.settle()
    env.record_poll = False
    await env.drain_records()
    env.check_all()
    env.check_records()
    await env.check_counters(sectors=len(env.sectors), unknown=0)
    await expect_reg(env, STATUS, 0, "STATUS when idle")
    statuses = {p.tag: p.status for p in env.packets}
    for status in (GOOD, FAILED, MISCORRECTED, FORMAT_ERROR):
        if status not in statuses.values():
            env.error(f"no packet with status {status}")
    env.finish()


@cocotb.test()
async def test_unknown_tag(dut):
    """A sector with no queued job is discarded and the slot is reused."""
    env = await start_env(dut, timeout=30000)
    await env.push(50)
    env.add_sector(Sector(tag=99, fill=40), known=False)
    env.add_sector(Sector(tag=50))
    env.add_sector(Sector(tag=98, fill=5), known=False)
    await env.push(51)
    env.add_sector(Sector(tag=51))
    await env.settle()
    env.record_poll = False
    await env.drain_records()
    env.check_all()
    env.check_records()
    await env.check_counters(sectors=2, unknown=2)
    if not await irq_bits(env) & IRQ_UNKNOWN_TAG:
        env.error("IRQ_STATUS.UNKNOWN_TAG clear")
    if env.events["kill_sbf"] == 0:
        env.error("no kill to the sample buffer for a discarded sector")
    env.finish()


@cocotb.test()
async def test_duplicate_tag(dut):
    """A tag in use is rejected while queued, bound and held, and free after its packet."""
    env = await start_env(dut, timeout=60000)
    await env.push(60)
    await env.push(60, expect_ok=False)
    for tag in range(61, 76):
        await env.push(tag)
    await expect_reg(env, STATUS, 16, "STATUS with a full queue")
    await env.push(90, expect_ok=False)
    await env.write(IRQ_STATUS, 0x3F)
    await env.push(61, expect_ok=False)
    if not await irq_bits(env) & IRQ_JOB_REJECT:
        env.error("IRQ_STATUS.JOB_REJECT clear after a rejected push")

    # bound: rejected until the packet has left
    env.add_sector(Sector(tag=60, fill=20, dec_latency=300))
    await env.until(lambda: env.dec_job is not None and env.dec_job["tag"] == 60, what="tag 60 decoding")
    await env.push(60, expect_ok=False)
    await env.until(lambda: env.packets_of(60), what="packet of tag 60")
    last_beat = env.packets_of(60)[0].cycle
    while env.cycle < last_beat + 9:
        await RisingEdge(dut.clk)
    await env.push(60)
    for tag in range(61, 76):
        env.add_sector(Sector(tag=tag, fill=5, script=[("conv", 1, True)]))
    await env.settle()

    # held: rejected until released
    await env.push(80, hold=True)
    env.add_sector(Sector(tag=80, script=[("fail", 123)] * 6))
    await env.settle()
    status, _ = await env.read(STATUS)
    if not status >> 16 & 0xFF:
        env.error("no held slot in STATUS after a failed hold-on-fail sector")
    await env.push(80, expect_ok=False)
    if not await env.write(RELEASE, 81):
        env.error("RELEASE of a tag that is not held without PSLVERR")
    if await env.write(RELEASE, 80):
        env.error("RELEASE of a held tag with PSLVERR")
    await env.cycles(10)
    status, _ = await env.read(STATUS)
    if status >> 8 & 0xFFFF:
        env.error(f"STATUS {status:#x} after release")
    await env.push(80)
    env.hold_tags.discard(80)
    del env.sectors[80]
    env.add_sector(Sector(tag=80))
    await env.settle()
    env.record_poll = False
    await env.drain_records()
    env.held_relaxed = True
    if [p.tag for p in env.packets].count(80) != 2:
        env.error("tag 80 should leave once per job")
    held = [r["held"] for r in env.records if r["tag"] == 80]
    if held != [1, 0]:
        env.error(f"held flags of tag 80 records {held}")
    env.packets = [p for p in env.packets if p.tag != 80 or p.status == GOOD]
    env.check_all()
    env.finish()


@cocotb.test()
async def test_delivery_order(dut):
    """Completion order and in-order delivery around a slow sector."""
    env = await start_env(dut, timeout=120000)
    slow = [("fail", 0)] * 3 + [("conv", 5, True)]

    async def run(specs):
        first = len(env.packets)
        for tag, in_order, script, latency in specs:
            await env.push(tag, in_order=in_order)
        for tag, in_order, script, latency in specs:
            env.add_sector(Sector(tag=tag, script=script, fill=10, det_latency=latency))
        await env.settle()
        return [p.tag for p in env.packets[first:]]

    order = await run([(100, True, slow, 200), (101, True, [("conv", 2, True)], 10),
                       (102, True, [("conv", 1, True)], 10)])
    if order != [100, 101, 102]:
        env.error(f"in-order delivery {order}")
    order = await run([(110, False, slow, 200), (111, False, [("conv", 2, True)], 10),
                       (112, False, [("conv", 1, True)], 10)])
    if order != [111, 112, 110]:
        env.error(f"completion-order delivery {order}")
    order = await run([(120, True, slow, 200), (121, False, [("conv", 2, True)], 10),
                       (122, True, [("conv", 1, True)], 10)])
    if order != [121, 120, 122]:
        env.error(f"mixed delivery {order}")

    # completions waiting behind a blocked output leave oldest first
    env.tready_chance = 0.0
    await env.push(125)
    env.add_sector(Sector(tag=125, fill=5, det_latency=5))
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="tag 125 output")
    waiting = [126, 127, 128, 129]
    for index, tag in enumerate(waiting):
        await env.push(tag)
        env.add_sector(Sector(tag=tag, fill=5, det_latency=5, dec_latency=200 - 40 * index))
    await env.until(lambda: all(env.sectors[t].done_cycle for t in waiting), what="completions")
    await env.cycles(20)
    env.tready_chance = 0.9
    await env.settle()
    order = [p.tag for p in env.packets[-5:]]
    if order != [125] + waiting:
        env.error(f"waiting completions left as {order}")

    # more in-order sectors than slots behind a slow one, with backpressure
    env.tready_chance = 0.5
    specs = [(130, True, slow, 400)] + [(131 + i, True, [("conv", i % 4, True)], 8) for i in range(9)]
    order = await run(specs)
    if order != [tag for tag, *_ in specs]:
        env.error(f"in-order delivery with full slots {order}")
    env.record_poll = False
    await env.drain_records()
    env.check_all()
    env.check_records()
    env.finish()


@cocotb.test()
async def test_abort_states(dut):
    """Abort in every slot state, and of a queued, held or unknown tag."""
    env = await start_env(dut, timeout=120000)
    aborted = set()

    async def abort(tag):
        if await env.write(ABORT, tag):
            env.error(f"ABORT {tag} with PSLVERR")
        aborted.add(tag)

    # queued: slotless packet, the tag is reserved until its sector arrives
    await env.push(140)
    await abort(140)
    await env.until(lambda: env.packets_of(140), what="slotless abort packet")
    await env.push(140, expect_ok=False)
    unknown_before, _ = await env.read(COUNTERS + 4 * 6)
    await env.write(IRQ_STATUS, 0x3F)
    reserved_sector = Sector(tag=140, fill=10)
    env.pending.append(reserved_sector)
    await env.settle()
    if len(env.packets_of(140)) != 1:
        env.error("the sector of a reserved tag left m_axis")
    unknown_after, _ = await env.read(COUNTERS + 4 * 6)
    if unknown_after != unknown_before or await irq_bits(env) & IRQ_UNKNOWN_TAG:
        env.error("the sector of a reserved tag counted as unknown")
    await env.push(140)
    await abort(140)
    await env.write(TAG_UNRESERVE, 140)
    await env.push(141)
    await abort(141)
    await env.write(TAG_UNRESERVE, 141)
    await env.push(141)
    env.sectors[141] = env.add_sector(Sector(tag=141))
    await env.settle()
    tag140 = env.packets_of(140)
    if len(tag140) != 2 or any(p.status != ABORTED or not p.status_only for p in tag140):
        env.error("tag 140 should leave twice as a slotless abort")
    env.packets = [p for p in env.packets if p.tag not in (140, 141) or p.status != ABORTED]
    aborted -= {140, 141}

    # filling: the sample buffer gets the kill
    await env.push(142)
    env.add_sector(Sector(tag=142, fill=600))
    await env.until(lambda: env.sectors[142].started, what="tag 142 start")
    await env.cycles(20)
    await abort(142)

    # waiting for and inside the detector
    await env.push(143)
    await env.push(144)
    env.add_sector(Sector(tag=143, fill=5, det_latency=500))
    env.add_sector(Sector(tag=144, fill=5, det_latency=10))
    await env.until(lambda: env.sectors[144].filled and env.det_job and env.det_job["tag"] == 143,
                    what="tag 144 waiting")
    await env.cycles(10)
    await abort(144)
    await abort(143)

    # waiting for and inside the decoder
    await env.push(145)
    await env.push(146)
    env.add_sector(Sector(tag=145, fill=5, det_latency=5, dec_latency=500))
    env.add_sector(Sector(tag=146, fill=5, det_latency=5))
    await env.until(lambda: env.dec_job and env.dec_job["tag"] == 145 and env.det_job is None
                    and getattr(env.sectors[146], "det_passes", 0) == 1, what="tag 146 waiting")
    await env.cycles(20)
    await abort(146)
    await abort(145)
    await env.settle()

    # completed, packet not started: another packet holds the output
    env.tready_chance = 0.0
    await env.push(150)
    await env.push(147)
    env.add_sector(Sector(tag=150, fill=5))
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="tag 150 output")
    env.add_sector(Sector(tag=147, fill=5))
    await env.until(lambda: env.sectors[147].done_cycle is not None, what="tag 147 decoded")
    await env.cycles(10)
    await abort(147)
    await env.cycles(20)
    env.tready_chance = 0.9
    await env.settle()
    if len(env.packets_of(147)) != 1 or len(env.packets_of(147)[0].beats) != 1:
        env.error("tag 147 should leave as one status-only beat")

    # packet in progress
    env.tready_chance = 0.3
    await env.push(148)
    env.add_sector(Sector(tag=148, fill=5))
    await env.until(lambda: len(env.beats) > 20, what="tag 148 in progress")
    await abort(148)
    env.tready_chance = 0.9
    await env.settle()
    cut = env.packets_of(148)
    if len(cut) != 1 or not 20 < len(cut[0].beats) < 264 or cut[0].first_status != GOOD:
        env.error("tag 148 should be cut short")

    # held: released, no packet
    await env.push(149, hold=True)
    env.add_sector(Sector(tag=149, script=[("conv", 3, False)]))
    await env.settle()
    await abort(149)
    aborted.discard(149)
    await env.cycles(20)
    status, _ = await env.read(STATUS)
    if status >> 8 & 0xFFFF:
        env.error(f"STATUS {status:#x} after aborting a held tag")
    await env.push(149)
    await env.write(ABORT, 149)
    await env.write(TAG_UNRESERVE, 149)
    await env.settle()
    if len(env.packets_of(149)) != 2:
        env.error("tag 149 should leave once as MISCORRECTED and once as a slotless abort")
    env.packets = [p for p in env.packets if not (p.tag == 149 and p.status == ABORTED)]

    # not in use
    await env.write(IRQ_STATUS, 0x3F)
    await env.write(ABORT, 250)
    if not await irq_bits(env) & IRQ_ABORT_UNKNOWN:
        env.error("IRQ_STATUS.ABORT_UNKNOWN clear")

    await env.settle()
    for kind in ("kill_sbf", "kill_det", "kill_dec"):
        if not env.events[kind]:
            env.error(f"no {kind} seen")
    env.check_all(aborted=aborted)
    env.finish()


@cocotb.test()
async def test_abort_again(dut):
    """A second ABORT of an aborted sector sets ABORT_UNKNOWN and nothing else, in every state."""
    env = await start_env(dut, poll=False, timeout=200000)
    aborted = set()
    either = set()
    kills = collections.Counter()

    async def count_kills():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.reg_cmd_valid.value) or int(dut.reg_cmd_stop.value):
                continue
            data = int(dut.reg_cmd_data.value)
            if bits(data, P["CMD_KIND_LSB"], 2) == P["CMD_ABORT"]:
                kills[bits(data, P["CMD_TAG_LSB"], 8)] += 1

    cocotb.start_soon(count_kills())

    async def abort(tag, first, clear=True):
        if clear:
            await env.write(IRQ_STATUS, IRQ_ABORT_UNKNOWN)
        _, slverr, cycle = await env.apb(ABORT, True, tag)
        if slverr:
            env.error(f"ABORT {tag} with PSLVERR")
        unknown = bool(await irq_bits(env) & IRQ_ABORT_UNKNOWN)
        if first is not None and unknown != (not first):
            env.error(f"tag {tag}: {'first' if first else 'second'} ABORT left ABORT_UNKNOWN {int(unknown)}")
        return cycle

    async def twice(tag):
        await abort(tag, True)
        await abort(tag, False)
        aborted.add(tag)

    # arriving: the second ABORT meets the kill of the sample buffer
    await env.push(170)
    env.add_sector(Sector(tag=170, fill=600))
    await env.until(lambda: env.sectors[170].started, what="tag 170 start")
    await env.cycles(20)
    await twice(170)
    await env.cycles(40)
    await abort(170, False)

    # waiting for and inside the detector
    await env.push(171)
    await env.push(172)
    env.add_sector(Sector(tag=171, fill=5, det_latency=500))
    env.add_sector(Sector(tag=172, fill=5, det_latency=10))
    await env.until(lambda: env.sectors[172].filled and env.det_job and env.det_job["tag"] == 171,
                    what="tag 172 waiting")
    await env.cycles(10)
    await twice(172)
    await twice(171)
    await env.cycles(30)
    await abort(171, False)

    # waiting for and inside the decoder
    await env.push(173)
    await env.push(174)
    env.add_sector(Sector(tag=173, fill=5, det_latency=5, dec_latency=500))
    env.add_sector(Sector(tag=174, fill=5, det_latency=5))
    await env.until(lambda: env.dec_job and env.dec_job["tag"] == 173 and env.det_job is None
                    and getattr(env.sectors[174], "det_passes", 0) == 1, what="tag 174 waiting")
    await env.cycles(20)
    await twice(174)
    await twice(173)
    await env.settle()
    await abort(173, False)
    await env.drain_records()

    # completed, ABORTED beat not started while another packet holds the output
    env.tready_chance = 0.0
    await env.push(175)
    await env.push(176)
    env.add_sector(Sector(tag=175, fill=5))
    await env.until(lambda: int(dut.m_axis_tvalid.value), what="tag 175 output")
    env.add_sector(Sector(tag=176, fill=5))
    await env.until(lambda: env.sectors[176].done_cycle is not None, what="tag 176 decoded")
    await env.cycles(10)
    await twice(176)
    await env.cycles(20)
    await abort(176, False)
    env.tready_chance = 0.9
    await env.settle()
    if len(env.packets_of(176)) != 1 or len(env.packets_of(176)[0].beats) != 1:
        env.error("tag 176 should leave as one status-only beat")

    # packet in progress, and its cut beat stalled by backpressure
    env.tready_chance = 0.3
    await env.push(177)
    env.add_sector(Sector(tag=177, fill=5))
    await env.until(lambda: len(env.beats) > 20, what="tag 177 in progress")
    await abort(177, True)
    env.tready_chance = 0.0
    await abort(177, False)
    await env.cycles(20)
    await abort(177, False)
    aborted.add(177)
    env.tready_chance = 0.9
    await env.settle()
    cut = env.packets_of(177)
    if len(cut) != 1 or not 20 < len(cut[0].beats) < 264 or cut[0].first_status != GOOD:
        env.error("tag 177 should be cut short once")

    # after the ABORTED packet has left, and within its free window
    await env.push(178)
    env.add_sector(Sector(tag=178, fill=5, det_latency=300))
    await env.until(lambda: env.det_job and env.det_job["tag"] == 178, what="tag 178 detector")
    await twice(178)
    await env.settle()
    await env.cycles(20)
    await abort(178, False)
    env.tready_chance = 1.0
    await env.push(179)
    env.add_sector(Sector(tag=179, fill=5, det_latency=300))
    await env.until(lambda: env.det_job and env.det_job["tag"] == 179, what="tag 179 detector")
    await twice(179)
    await env.write(IRQ_STATUS, IRQ_ABORT_UNKNOWN)
    await env.until(lambda: env.packets_of(179), what="tag 179 packet")
    cycle = await abort(179, False, clear=False)
    if cycle - env.packets_of(179)[0].cycle > 8:
        env.error(f"ABORT of tag 179 {cycle - env.packets_of(179)[0].cycle} cycles after its last beat")
    env.tready_chance = 0.9
    await env.settle()
    await env.drain_records()

    # held: the first ABORT releases the slot, a second finds nothing
    await env.push(180, hold=True)
    env.add_sector(Sector(tag=180, script=[("conv", 3, False)]))
    await env.settle()
    await abort(180, True)
    await abort(180, False)
    await env.cycles(20)
    await abort(180, False)
    status, _ = await env.read(STATUS)
    if status >> 16 & 0xFF:
        env.error(f"STATUS {status:#x} after aborting a held tag twice")
    if not await env.write(RELEASE, 180):
        env.error("RELEASE of tag 180 accepted after its ABORT")

    # queued: the tag stays reserved, before and after its slotless packet
    await env.push(181)
    await abort(181, True)
    await abort(181, False)
    await env.push(181, expect_ok=False)
    await env.until(lambda: env.packets_of(181), what="slotless abort packet")
    await abort(181, False)
    await env.push(181, expect_ok=False)
    await env.write(TAG_UNRESERVE, 181)
    await env.settle()
    slotless = env.packets_of(181)
    if len(slotless) != 1 or slotless[0].status != ABORTED or not slotless[0].status_only:
        env.error("tag 181 should leave once as a slotless abort")
    await env.drain_records()

    # the first ABORT meets the binding, the second follows at once
    for offset in range(-6, 4):
        tag = 190 + offset
        await env.push(tag)
        await env.until(lambda: env.granted is not None and env.filling is None, what="grant")
        await ReadOnly()
        env.add_sector(Sector(tag=tag, fill=30, start_at=env.cycle + 12))
        await env.cycles(max(12 + offset - 4, 0))
        await abort(tag, None)
        await abort(tag, False)
        aborted.add(tag)
        await env.settle()
        await env.drain_records()

    # the first ABORT meets a done, a completion or the last beat, of held sectors too
    env.tready_chance = 1.0
    tag = 200
    for kind in ("ddone", "cdone", "rel"):
        for offset in range(-3, 4):
            for hold in (False, True):
                tag += 1
                await env.push(tag, hold=hold)
                sector = env.add_sector(Sector(tag=tag, fill=40, det_latency=40, dec_latency=40,
                                               script=[("conv", 2, hold)]))
                if kind == "ddone":
                    await env.until(lambda: env.det_job and env.det_job["tag"] == sector.tag, what="det go")
                    delay = 40 - 6 + offset
                elif kind == "cdone":
                    await env.until(lambda: env.dec_job and env.dec_job["tag"] == sector.tag, what="dec go")
                    delay = 40 - 6 + offset
                else:
                    await env.until(lambda: env.beats and env.beats[0][1] & 0xFF == sector.tag,
                                    what="first beat")
                    delay = 263 - 3 + offset
                await env.cycles(max(delay, 0))
                await abort(tag, None)
                await abort(tag, False)
                either.add(tag)
                await env.settle()
                status, _ = await env.read(STATUS)
                if status >> 16 & 0xFF:
                    env.error(f"tag {tag}: STATUS {status:#x}, a slot is held after its ABORT")
                if not await env.write(RELEASE, tag):
                    env.error(f"RELEASE of tag {tag} accepted after its ABORT")
                await env.drain_records()

    # one kill per bound sector, whatever the number of ABORTs
    for tag, count in sorted(kills.items()):
        if count > 1:
            env.error(f"tag {tag}: {count} kills sent")
    for tag in (170, 171, 172, 173, 174, 176, 177, 178, 179):
        if kills[tag] != 1:
            env.error(f"tag {tag}: {kills[tag]} kills sent, expected one")
    env.check_all(aborted=aborted, either=either)
    if len(env.packets_of(180)) != 1 or env.packets_of(180)[0].status != MISCORRECTED:
        env.error("tag 180 should leave once as MISCORRECTED")
    await env.check_counters()
    env.finish()


@cocotb.test()
async def test_abort_races(dut):
    """Abort meeting each answer: filled, detector done, decoder done, completion, release."""
    env = await start_env(dut, poll=False, timeout=400000)
    env.tready_chance = 1.0
    env.hrd_latency = (1, 1)
    env.hrd_req.stop_chance = 0.0
    env.watch_races = True
    either = set()
    tag = 0
    for kind in ("filled", "ddone", "cdone", "rel"):
        for offset in range(-6, 5):
            tag += 1
            await env.push(tag)
            sector = env.add_sector(Sector(tag=tag, fill=40, det_latency=40, dec_latency=40,
                                           script=[("conv", 2, True)]))
            if kind == "filled":
                await env.until(lambda: sector.started, what="start")
                delay = 40 - 3 + offset
            elif kind == "ddone":
                await env.until(lambda: env.det_job and env.det_job["tag"] == sector.tag, what="det go")
                delay = 40 - 3 + offset
            elif kind == "cdone":
                await env.until(lambda: env.dec_job and env.dec_job["tag"] == sector.tag, what="dec go")
                delay = 40 - 3 + offset
            else:
                await env.until(lambda: env.beats and env.beats[0][1] & 0xFF == sector.tag, what="first beat")
                delay = 263 + offset
            await env.cycles(max(delay, 0))
            await env.write(ABORT, tag)
            either.add(tag)
            await env.settle()
    for kind in ("abort_with_filled", "abort_with_ddone", "abort_with_cdone", "abort_with_rel",
                 "abort_with_cpl"):
        if not env.events[kind]:
            env.error(f"race {kind} never hit")
    env.check_all(either=either)
    if not any(p.status == ABORTED for p in env.packets) or all(p.status == ABORTED for p in env.packets):
        env.error("races should end both ways")
    env.finish()


@cocotb.test()
async def test_push_meets_last_beat(dut):
    """A push of a tag near the last beat of its packet acts exactly as its PSLVERR says."""
    env = await start_env(dut, poll=False, timeout=200000)
    env.tready_chance = 1.0
    env.hrd_latency = (1, 1)
    env.hrd_req.stop_chance = 0.0
    accepted = set()
    outcomes = set()
    for offset in range(-3, 9):
        tag = 200 + offset
        await env.push(tag)
        sector = env.add_sector(Sector(tag=tag, fill=5, script=[("conv", 1, True)]))
        await env.until(lambda: env.beats and env.beats[0][1] & 0xFF == sector.tag, what="first beat")
        await env.cycles(max(263 + offset, 0))
        _, slverr, access_cycle = await env.apb(JOB_PUSH, True, tag)
        await env.until(lambda: env.packets_of(tag), what=f"packet of tag {tag}")
        after_last = access_cycle - env.packets_of(tag)[0].cycle
        status, _ = await env.read(STATUS)
        irq = await irq_bits(env)
        await env.write(IRQ_STATUS, 0x3F)
        queued = status & 0x1F
        rejected = bool(irq & IRQ_JOB_REJECT)
        if slverr and (queued or not rejected):
            env.error(f"offset {offset}: push rejected, yet {queued} queued and JOB_REJECT {int(rejected)}")
        if not slverr and (queued != 1 or rejected):
            env.error(f"offset {offset}: push accepted, yet {queued} queued and JOB_REJECT {int(rejected)}")
        if slverr and after_last > 8:
            env.error(f"offset {offset}: push rejected {after_last} cycles after the last beat")
        outcomes.add(bool(slverr))
        if not slverr:
            accepted.add(tag)
            await env.write(ABORT, tag)
            await env.write(TAG_UNRESERVE, tag)
        await env.settle()
    if outcomes != {False, True}:
        env.error(f"pushes near the last beat ended only {'rejected' if True in outcomes else 'accepted'}")
    for tag, sector in env.sectors.items():
        packets = env.packets_of(tag)
        want = [GOOD, ABORTED] if tag in accepted else [GOOD]
        if [p.status for p in packets] != want:
            env.error(f"tag {tag}: packets {[p.status for p in packets]}, expected {want}")
            continue
        env.check_packet(packets[0], sector, aborted=False)
    env.finish()


@cocotb.test()
async def test_abort_lookup_race(dut):
    """Abort against the lookup of its own tag: the tag leaves once, as ABORTED."""
    env = await start_env(dut, timeout=200000)
    for offset in range(-10, 6):
        tag = 160 + offset
        await env.push(tag)
        await env.until(lambda: env.granted is not None and env.filling is None, what="grant")
        await ReadOnly()
        now = env.cycle
        sector = env.add_sector(Sector(tag=tag, fill=30, start_at=now + 12))
        await env.cycles(max(12 + offset - 1, 0))
        await env.write(ABORT, tag)
        await env.settle()
        packets = env.packets_of(tag)
        if len(packets) != 1 or packets[0].status != ABORTED:
            env.error(f"offset {offset}: tag {tag} left as {[p.status for p in packets]}")
        # the reservation ended with the sector, or the tag was never reserved
        await env.push(tag)
        await env.write(ABORT, tag)
        await env.write(TAG_UNRESERVE, tag)
        await env.settle()
        if len(env.packets_of(tag)) != 2:
            env.error(f"offset {offset}: tag {tag} after the second abort")
        if sector.start_cycle is None:
            env.error(f"offset {offset}: sector never started")
    unknown, _ = await env.read(COUNTERS + 4 * 6)
    if unknown:
        env.error(f"UNKNOWN {unknown} after lookups of reserved tags")
    env.finish()


@cocotb.test()
async def test_apply_straddle(dut):
    """APPLY and a start beat on one edge: the sector keeps the old set."""
    env = await start_env(dut, poll=False, timeout=100000)
    sets = [list(RESET_REGS), list(RESET_REGS)]
    sets[1][0] = 0x01020304
    sets[1][7] = dec_ctrl(3, 2, 9, 4)
    sets[0][7] = dec_ctrl(1, 4, 20, 6)
    results = {}
    tag = 170
    for offset in (-2, -1, 0, 1, 2, 0, 1):
        target = sets[tag % 2]
        for index, value in enumerate(target):
            await env.write(STAGE_NORMAL + 4 * index, value)
        old = [r for _, r in env.apply_log][-1]
        await env.push(tag)
        await env.until(lambda: env.granted is not None and env.filling is None, what="grant")
        await ReadOnly()
        now = env.cycle
        sector = env.add_sector(Sector(tag=tag, fill=20, script=[("fail", 0), ("fail", 0), ("conv", 30, True)],
                                       start_at=now + 5 + offset))
        await env.cycles(3)
        _, _, access = await env.apb(APPLY, True, 1)
        await env.until(lambda: sector.started, what="start")
        if sector.start_cycle - access != offset:
            env.error(f"offset {offset}: start {sector.start_cycle} against APPLY access {access}")
        got = sector.pset.to_regs()
        want = old if offset <= 0 else target
        if got != [ParamSet.from_regs(want).to_regs()[i] for i in range(8)]:
            env.error(f"offset {offset}: shadow {got}, expected {want}")
        results[offset] = got
        await env.settle()
        tag += 1
    env.check_all()
    env.finish()


@cocotb.test()
async def test_record_overflow(dut):
    """Records beyond the FIFO are dropped and counted; the tags are still freed."""
    env = await start_env(dut, timeout=80000)
    env.record_poll = False
    tags = list(range(180, 199))
    for tag in tags[:16]:
        await env.push(tag)
    for tag in tags[:16]:
        env.add_sector(Sector(tag=tag, fill=5, len_ok=tag % 3 != 0, script=[("conv", 0, True)]))
    await env.settle()
    for tag in tags[16:]:
        await env.push(tag)
        env.add_sector(Sector(tag=tag, fill=5, len_ok=False))
    await env.settle()
    status, _ = await env.read(STATUS)
    if not status >> 24 & 1:
        env.error("STATUS.record clear with records waiting")
    irq = await irq_bits(env)
    if irq & (IRQ_RECORD | IRQ_RECORD_OVERFLOW) != IRQ_RECORD | IRQ_RECORD_OVERFLOW:
        env.error(f"IRQ_STATUS {irq:#x} after an overflow")
    drops, _ = await env.read(COUNTERS + 4 * 7)
    if drops != len(tags) - 16:
        env.error(f"RECORD_DROPS {drops}, expected {len(tags) - 16}")
    # the dropped records still freed their tags
    again = tags[16:] + tags[:5]
    for tag in again:
        await env.push(tag)
    await env.drain_records()
    if len(env.records) != 16:
        env.error(f"{len(env.records)} records kept")
    env.packets, kept = env.packets[:16], env.packets
    env.check_records()
    env.packets = kept

    # a pop on the edge that brings a record into a full FIFO: both take effect
    fill = again + list(range(1, 17 - len(again)))
    for tag in fill[len(again):]:
        await env.push(tag)
    for tag in fill:
        env.add_sector(Sector(tag=tag, fill=3, len_ok=False))
    await env.settle()
    fifo = [dict(tag=p.tag, status=p.status) for p in env.packets[-16:]]
    env.watch_records = True
    env.tready_chance = 1.0
    env.hrd_req.stop_chance = 0.0
    hits = 0
    tag = 100
    latency = None
    drops_seen = 0
    for offset in [None] + list(range(-3, 4)):
        if len(fifo) < 16:
            await env.push(tag)
            env.add_sector(Sector(tag=tag, fill=3, len_ok=False))
            await env.settle()
            fifo.append(dict(tag=tag, status=FORMAT_ERROR))
            tag += 1
        await env.push(tag)
        await env.until(lambda: env.granted is not None and env.filling is None, what="grant")
        await ReadOnly()
        now = env.cycle
        sector = env.add_sector(Sector(tag=tag, fill=3, len_ok=False, start_at=now + 3))
        env.record_cycles = []
        access = None
        if offset is not None:
            # the pop's access phase lands latency + offset cycles after the start
            await env.cycles(latency + offset - 2 + 3)
            _, _, access = await env.apb(REC_POP, True, 0)
        await env.settle()
        if len(env.record_cycles) != 1:
            env.error(f"offset {offset}: {len(env.record_cycles)} records arrived")
            continue
        arrival = env.record_cycles[0]
        tag += 1
        if offset is None:
            latency = arrival - sector.start_cycle
            drops_seen += 1
            continue
        hits += access == arrival
        if access > arrival:
            drops_seen += 1
            fifo.pop(0)
        else:
            fifo.pop(0)
            fifo.append(dict(tag=tag - 1, status=FORMAT_ERROR))
    if not hits:
        env.error("no pop met a record on its edge")
    drops_end, _ = await env.read(COUNTERS + 4 * 7)
    if drops_end - drops != drops_seen:
        env.error(f"RECORD_DROPS rose by {drops_end - drops}, expected {drops_seen}")
    env.records = []
    await env.drain_records()
    got = [dict(tag=r["tag"], status=r["status"]) for r in env.records]
    if got != fifo:
        env.error(f"records {got}, expected {fifo}")
    env.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with sectors everywhere, then an access in the first cycle after reset."""
    env = await start_env(dut, timeout=80000)
    env.tready_chance = 0.4
    for tag in range(210, 216):
        await env.push(tag)
        env.add_sector(Sector(tag=tag, fill=env.rng.randint(5, 60), script=[("fail", 0), ("conv", 2, True)]))
    await env.until(lambda: len(env.beats) > 10, what="a packet in progress")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.cycles(3)
    env.pending.clear()
    env.sectors.clear()
    env.packets.clear()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    # the block leaves reset on the next edge: this access starts in the first cycle after it
    if await env.write(IRQ_ENABLE, 0x15):
        env.error("first access after reset ended with PSLVERR")
    await expect_reg(env, IRQ_ENABLE, 0x15, "IRQ_ENABLE written in the first cycle after reset")
    await expect_reg(env, STATUS, 0, "STATUS after reset")
    for index in range(10):
        await expect_reg(env, COUNTERS + 4 * index, 0, f"counter {index} after reset")
    for index, value in enumerate(PARAM_RESET):
        await expect_reg(env, ACTIVE_NORMAL + 4 * index, value)
    env.tready_chance = 0.9
    for tag in range(210, 214):
        await env.push(tag)
        env.add_sector(Sector(tag=tag, fill=10))
    await env.settle()
    env.check_all()
    env.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random jobs, modes, outcomes, aborts and parameter changes."""
    env = await start_env(dut, timeout=300000)
    rng = env.rng
    aborted = set()
    either = set()
    released = set()
    tags = rng.sample(range(1, 256), 60)
    for count, tag in enumerate(tags):
        if count % 15 == 7:
            regs = list(RESET_REGS)
            regs[7] = dec_ctrl(rng.randint(0, 7), rng.randint(0, 7), rng.randint(0, 63), rng.randint(0, 63))
            await apply_set(env, regs)
        while len(env.pending) > 3:
            # held slots stay until released, so release them before they take every slot
            status, _ = await env.read(STATUS)
            if bin(status >> 16 & 0xFF).count("1") >= 4:
                for record in env.records:
                    if record["held"] and record["tag"] not in released:
                        released.add(record["tag"])
                        if await env.write(RELEASE, record["tag"]):
                            env.error(f"RELEASE of held tag {record['tag']} with PSLVERR")
            await env.cycles(20)
        await env.push(tag, in_order=rng.random() < 0.5, hold=rng.random() < 0.1)
        script = [("fail", rng.randrange(4096)) for _ in range(rng.randint(0, 6))]
        script.append(("conv", rng.randint(0, 20), rng.random() < 0.8))
        env.add_sector(Sector(tag=tag, script=script, fill=rng.randint(5, 200), len_ok=rng.random() > 0.05))
        if rng.random() < 0.15:
            cocotb.start_soon(late_abort(env, tag, rng.randint(0, 600)))
            either.add(tag)
    await env.settle(limit=200000)
    for tag in list(env.hold_tags - released):
        await env.write(RELEASE, tag)
    env.record_poll = False
    await env.drain_records()
    env.held_relaxed = True
    env.check_all(aborted=aborted, either=either)
    env.check_records()
    await env.check_counters()
    env.finish()


async def late_abort(env, tag, delay):
    await env.cycles(delay)
    await env.write(ABORT, tag)


def window(first, last):
    return first | last << 16


async def set_recovery(env, offset=2, pass_cap=7, iter_cap=63, budget=20):
    """Recovery set with raised caps, and a normal set with low ones."""
    for index, value in enumerate(RESET_REGS):
        await env.write(STAGE_RECOVERY + 4 * index, value)
    await env.write(STAGE_RECOVERY + 0x00, 0x01020304)
    await env.write(STAGE_RECOVERY + 0x18, 0x01030201)
    await env.write(STAGE_RECOVERY + 0x1C, dec_ctrl(offset, pass_cap, iter_cap, budget))
    await env.write(STAGE_NORMAL + 0x1C, dec_ctrl(1, 2, 8, 4))
    await env.write(APPLY, 3)


async def hold(env, tags, script=None, **kwargs):
    """Sectors that fail under the normal set and are held."""
    for tag in tags:
        await env.push(tag, hold=True)
        env.add_sector(Sector(tag=tag, fill=10, script=script or [("fail", 300 + tag)] * 7, **kwargs))
    await env.settle()
    status, _ = await env.read(STATUS)
    held = bin(status >> 16 & 0xFF).count("1")
    if held != len(tags):
        env.error(f"{held} held slots, expected {len(tags)}")
    return status >> 16 & 0xFF


@cocotb.test()
async def test_recovery(dut):
    """RECOVER with raised caps, held again on failure, RELEASE after recovery."""
    env = await start_env(dut, timeout=150000)
    await set_recovery(env)
    await hold(env, [5, 6, 7])
    for tag in (5, 6, 7):
        packet = env.packets_of(tag)
        if len(packet) != 1 or packet[0].status != FAILED or packet[0].passes != 2:
            env.error(f"tag {tag}: expected one FAILED packet after two passes")

    # converges at pass 4, beyond the normal cap of two passes
    await env.write(EW0, window(100, 2000))
    await env.write(EW_CTRL, 1)
    await env.recover(5, 105, [("fail", 0)] * 3 + [("conv", 12, True)])
    # fails again under the recovery caps and is held under the new tag
    await env.recover(6, 106, [("fail", 900)] * 7)
    # miscorrects, so it is held too
    await env.recover(7, 107, [("fail", 0), ("conv", 2, False)])
    await env.settle()
    for tag, status in ((105, GOOD), (106, FAILED), (107, MISCORRECTED)):
        packets = env.packets_of(tag)
        if len(packets) != 1 or packets[0].status != status:
            env.error(f"tag {tag}: packets {[p.status for p in packets]}, expected {status}")
    if env.packets_of(105) and env.packets_of(105)[0].passes != 4:
        env.error("tag 105 should converge at pass 4 under the recovery caps")

    # the held tags were freed, the new ones are held
    status, _ = await env.read(STATUS)
    if bin(status >> 16 & 0xFF).count("1") != 2:
        env.error(f"STATUS {status:#x}: expected two held slots")
    for tag in (5, 6, 7):
        if await env.write(RELEASE, tag) == 0:
            env.error(f"RELEASE of the recovered tag {tag} accepted")
    await env.push(106, expect_ok=False)
    await env.push(107, expect_ok=False)
    freed = [5, 6, 7, 105]

    # a second recovery of a recovered tag, then RELEASE
    await env.write(EW_CTRL, 0)
    await env.recover(106, 116, [("fail", 0), ("fail", 0), ("conv", 40, True)])
    if await env.write(RELEASE, 107):
        env.error("RELEASE of a held recovery tag with PSLVERR")
    await env.settle()
    status, _ = await env.read(STATUS)
    if status >> 8 & 0xFFFF:
        env.error(f"STATUS {status:#x} after the last recovery and release")
    freed += [106, 107]

    # every freed tag can be pushed again, here as slotless aborts
    for tag in freed:
        await env.push(tag)
        await env.write(ABORT, tag)
        await env.write(TAG_UNRESERVE, tag)
    await env.settle()
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    await env.check_counters(sectors=3, unknown=0)
    slotless = [p for p in env.packets if p.tag in freed and p.status == ABORTED]
    if len(slotless) != len(freed):
        env.error(f"{len(slotless)} slotless aborts for {len(freed)} freed tags")
    env.packets = [p for p in env.packets if p not in slotless]
    env.check_all()
    env.finish()


@cocotb.test()
async def test_membership(dut):
    """A job's group membership reaches the slot the scheduler binds it to, and its recovery job keeps it."""
    env = await start_env(dut, timeout=150000)
    await set_recovery(env)
    jobs = {30: (1, 0x1234, 5), 31: (1, 0x7FFF, 63), 32: (1, 0x0001, 0), 33: (0, 0, 0)}
    for tag, (member, group, index) in jobs.items():
        if await env.write(JOB_PUSH, tag | 1 << 9 | member << 10 | index << 11 | group << 17):
            env.error(f"push of member tag {tag} rejected")
        env.hold_tags.add(tag)
        env.add_sector(Sector(tag=tag, fill=10, script=[("fail", 300 + tag)] * 7))
    await env.settle()

    def entry(slot):
        return bits(int(dut.reg_member_map.value), slot * P["MB_W"], P["MB_W"])

    def expected(tag):
        member, group, index = jobs[tag]
        return member << P["MB_MEMBER_LSB"] | group << P["MB_GROUP_LSB"] | index << P["MB_INDEX_LSB"]

    slots = {tag: env.sectors[tag].slot for tag in jobs}
    if len(set(slots.values())) != len(jobs) or None in slots.values():
        env.error(f"held slots {slots}, expected four distinct ones")
    for tag, slot in slots.items():
        if entry(slot) != expected(tag):
            env.error(f"slot {slot} of tag {tag}: membership {entry(slot):#x}, expected {expected(tag):#x}")

    # the recovery job keeps the held job's membership, and a RELEASE leaves it
    await env.recover(30, 130, [("conv", 3, True)])
    await env.recover(31, 131, [("fail", 0)] * 7)
    if await env.write(RELEASE, 33):
        env.error("RELEASE of held tag 33 with PSLVERR")
    await env.settle()
    for tag in (30, 31, 32, 33):
        if entry(slots[tag]) != expected(tag):
            env.error(f"slot {slots[tag]} after the recovery of tag {tag}: membership {entry(slots[tag]):#x}")
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    env.check_all()
    env.finish()


@cocotb.test()
async def test_recover_reject(dut):
    """RECOVER is rejected, with no effect, for a tag not held and a new tag in use."""
    env = await start_env(dut, timeout=150000)
    await set_recovery(env)
    held_map = await hold(env, [20, 21])

    # new tags in use: queued, bound, held, reserved, and the held tag itself
    await env.push(30)
    await env.push(31)
    env.add_sector(Sector(tag=31, fill=10, det_latency=3000))
    await env.until(lambda: env.det_job and env.det_job["tag"] == 31, what="tag 31 in the detector")
    await env.push(32)
    await env.write(ABORT, 32)
    await env.until(lambda: env.packets_of(32), what="slotless abort of tag 32")
    await env.cycles(20)
    await env.write(IRQ_STATUS, 0x3F)
    status_before, _ = await env.read(STATUS)
    status_before &= 0xFFFFFF
    for new_tag in (30, 31, 21, 32, 20):
        await env.recover(20, new_tag, expect_ok=False)

    # held tags that are not held: free, queued, bound, reserved, and a recovered one
    for held_tag in (40, 30, 31, 32):
        await env.recover(held_tag, 41, expect_ok=False)
    status_after, _ = await env.read(STATUS)
    status_after &= 0xFFFFFF
    if status_after != status_before:
        env.error(f"STATUS {status_before:#x} became {status_after:#x} after rejected RECOVER writes")
    if await irq_bits(env):
        env.error("a rejected RECOVER set an interrupt status bit")
    if status_after >> 16 & 0xFF != held_map:
        env.error("a rejected RECOVER changed the held slots")

    # the tags in use are still in use, and the held ones still recover
    await env.push(30, expect_ok=False)
    await env.push(41)
    await env.recover(20, 42, [("conv", 5, True)])
    await env.recover(42, 43, expect_ok=False)
    await env.recover(21, 41, expect_ok=False)
    await env.recover(21, 44, [("fail", 0), ("conv", 5, True)])
    await env.write(ABORT, 30)
    await env.write(ABORT, 41)
    await env.write(TAG_UNRESERVE, 32)
    await env.write(TAG_UNRESERVE, 30)
    await env.write(TAG_UNRESERVE, 41)
    if env.det_job and env.det_job["tag"] == 31:
        env.det_job["due"] = env.cycle + 5
    await env.settle()
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    env.packets = [p for p in env.packets if p.tag not in (30, 32, 41)]
    env.check_all()
    env.finish()


@cocotb.test()
async def test_recovery_windows(dut):
    """Two recoveries in flight with different windows; each go carries its own."""
    env = await start_env(dut, timeout=200000)
    await set_recovery(env)
    await hold(env, [5, 9, 11, 13])

    # the window for tag 5 and its recovery, then another window for tag 9 and its recovery
    slow = [("fail", 0)] * 4 + [("conv", 7, True)]
    await env.write(EW0, window(4000, 4100))
    await env.write(EW1, window(30000, 36863))
    await env.write(EW_CTRL, 1)
    await env.recover(5, 55, slow, det_latency=60)
    second = env.cycle
    await env.write(EW0, window(0, 65535))
    await env.write(EW_CTRL, 3)
    await env.recover(9, 99, slow, det_latency=30)
    await env.write(EW1, window(7, 7))
    await env.write(EW_CTRL, 2)
    await env.recover(11, 111, [("fail", 0), ("conv", 2, False)])
    await env.settle()
    late = [cycle for cycle in env.sectors[55].dgo_cycles if cycle > second + 4]
    if len(late) < 2:
        env.error(f"tag 55 had {len(late)} passes after the second RECOVER")
    for tag in (55, 99, 111):
        if len(env.sectors[tag].dgo_cycles) < 2:
            env.error(f"tag {tag}: {len(env.sectors[tag].dgo_cycles)} detector passes")

    # a slow recovery never holds back in-order sectors
    await env.write(EW_CTRL, 0)
    await env.recover(111, 112, [("fail", 0)] * 6 + [("conv", 1, True)], det_latency=300)
    await env.push(112, expect_ok=False)
    for tag in (60, 61):
        await env.push(tag, in_order=True)
        env.add_sector(Sector(tag=tag, fill=5, det_latency=5, script=[("conv", 1, True)]))
    await env.settle()
    order = [p.tag for p in env.packets[-3:]]
    if order != [60, 61, 112]:
        env.error(f"in-order sectors beside a recovery left as {order}")

    # a recovery leaves in completion order, ahead of an older in-order sector
    await env.push(70, in_order=True)
    env.add_sector(Sector(tag=70, fill=1500, script=[("conv", 1, True)]))
    await env.until(lambda: env.sectors[70].started, what="tag 70 start")
    await env.cycles(20)
    await env.recover(13, 113, [("conv", 1, True)], det_latency=5)
    await env.settle()
    order = [p.tag for p in env.packets[-2:]]
    if order != [113, 70]:
        env.error(f"a recovery and an older in-order sector left as {order}")
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    env.check_all()
    env.finish()


@cocotb.test()
async def test_recovery_abort(dut):
    """ABORT of a recovery job in each state, and of a held recovery tag."""
    env = await start_env(dut, timeout=200000)
    await set_recovery(env)
    await hold(env, [80, 81, 82, 83])
    slow = [("fail", 0)] * 3 + [("conv", 4, True)]

    # waiting for the detector, behind another recovery
    await env.recover(80, 90, slow, det_latency=800)
    await env.recover(81, 91, slow)
    await env.until(lambda: env.det_job and env.det_job["tag"] == 90, what="tag 90 in the detector")
    await env.cycles(20)
    await env.write(ABORT, 91)
    # inside the detector
    await env.write(ABORT, 90)
    await env.settle()

    # inside the decoder
    await env.recover(82, 92, slow, dec_latency=800)
    await env.until(lambda: env.dec_job and env.dec_job["tag"] == 92, what="tag 92 in the decoder")
    await env.cycles(20)
    await env.write(ABORT, 92)
    await env.settle()
    for kind in ("kill_det", "kill_dec"):
        if not env.events[kind]:
            env.error(f"no {kind} for an aborted recovery")

    # completed and held again: the abort releases it with no packet
    await env.recover(83, 93, [("fail", 5)] * 7)
    await env.settle()
    if await env.write(ABORT, 93):
        env.error("ABORT of a held recovery tag with PSLVERR")
    await env.cycles(20)
    status, _ = await env.read(STATUS)
    if status >> 8 & 0xFFFF:
        env.error(f"STATUS {status:#x} after aborting every recovery")
    for tag in (90, 91, 92, 93):
        await env.push(tag)
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    env.check_all(aborted={90, 91, 92})
    env.finish()


def bus_field(bus, lsb, width):
    return bits(bus, P[lsb], width)


async def write_block(env, base, values):
    for index, value in enumerate(values):
        await env.write(base + 4 * index, value)


@cocotb.test()
async def test_reader_registers(dut):
    """CAPS, EW_READERS and the reader 1 blocks: reset values, fields, APPLY and the parameter bus."""
    env = CtlEnv(dut, timeout=20000)
    env.record_poll = False
    await env.start()

    await expect_reg(env, ID, 0x4D540100, "ID")
    await expect_reg(env, CAPS, 0x00000012, "CAPS")
    await expect_reg(env, EW_READERS, 0, "EW_READERS")
    if tuple(RESET_READER1_REGS) != R1_RESET:
        env.error("the model's reader 1 reset values differ from the register specification")
    for base in (STAGE_NORMAL_R1, STAGE_RECOVERY_R1, ACTIVE_NORMAL_R1, ACTIVE_RECOVERY_R1):
        for index, value in enumerate(R1_RESET):
            await expect_reg(env, base + 4 * index, value, f"reader 1 block {base:#x} register {index}")
    pset = int(dut.cfg_pset_normal.value)
    if pset != Pset(PARAM_RESET, R1_RESET).bus():
        env.error(f"reset parameter bus {pset:#x}")
    if bus_field(pset, "PS_MODE_LSB", 2) != MODE_READER0 or bus_field(pset, "PS_DSHIFT1_LSB", 3) != 2:
        env.error("reset bus is not reader-0 mode with reader 1's DSHIFT of 2")
    if [bus_field(pset, "PS_TAPS1_LSB", 30) >> (6 * i) & 0x3F for i in range(5)] != [10, 12, 2, 0, 0]:
        env.error("reader 1's reset target on the bus is not (10, 12, 2, 0, 0)")

    # CAPS is read-only, EW_READERS keeps four bits
    if not await env.write(CAPS, 0x7):
        env.error("write to CAPS without PSLVERR")
    await expect_reg(env, CAPS, 0x00000012, "CAPS after a write")
    await env.write(EW_READERS, 0xFFFFFFFF)
    await expect_reg(env, EW_READERS, 0xF, "EW_READERS written with ones")
    await env.write(EW_READERS, 0x6)
    await expect_reg(env, EW_READERS, 0x6)
    await env.write(EW_READERS, 0)

    # every register of a block has its own address, apart from the release 1.0 sets
    distinct = [0x11111111 * (index + 1) for index in range(8)]
    await write_block(env, STAGE_NORMAL_R1, distinct)
    await write_block(env, STAGE_RECOVERY_R1, [~value & 0xFFFFFFFF for value in distinct])
    for index in range(8):
        await expect_reg(env, STAGE_NORMAL_R1 + 4 * index, distinct[index] & r1_mask(index))
        await expect_reg(env, STAGE_RECOVERY_R1 + 4 * index, ~distinct[index] & r1_mask(index))
        await expect_reg(env, STAGE_NORMAL + 4 * index, PARAM_RESET[index], "release 1.0 staging register")
        await expect_reg(env, ACTIVE_NORMAL_R1 + 4 * index, R1_RESET[index], "active block before APPLY")

    # APPLY copies a set with its reader 1 block, one set at a time
    await write_block(env, STAGE_NORMAL_R1, [0xFFFFFFFF] * 8)
    await write_block(env, STAGE_RECOVERY_R1, [0xA5A5A5A5] * 8)
    await env.write(STAGE_NORMAL + 0x1C, 0x0A280502)
    await env.write(APPLY, 1)
    for index in range(8):
        await expect_reg(env, ACTIVE_NORMAL_R1 + 4 * index, r1_mask(index))
        await expect_reg(env, ACTIVE_RECOVERY_R1 + 4 * index, R1_RESET[index])
    await expect_reg(env, ACTIVE_NORMAL_R1 + READER_MODE, 3, "READER_MODE written as 3")
    regs = list(PARAM_RESET)
    regs[7] = 0x0A280502
    pset = int(dut.cfg_pset_normal.value)
    if pset != Pset(regs, [r1_mask(index) for index in range(8)]).bus():
        env.error(f"parameter bus {pset:#x} after APPLY of reader 1 fields of ones")
    await env.write(APPLY, 2)
    for index in range(8):
        await expect_reg(env, ACTIVE_RECOVERY_R1 + 4 * index, 0xA5A5A5A5 & r1_mask(index))

    # the whole set, both blocks, changes on one edge
    joint = [0x01020304, 0x05, 0x0102030F, 0x1F1E1D1C, 0x00000001, 0x10000000, 0x5, MODE_JOINT]
    await write_block(env, STAGE_NORMAL_R1, joint)
    await env.write(STAGE_NORMAL + 0x18, 0x02050103)
    before = int(dut.cfg_pset_normal.value)
    regs[6] = 0x02050103
    after = Pset(regs, joint).bus()
    seen = []

    async def watch():
        for _ in range(12):
            await RisingEdge(dut.clk)
            await ReadOnly()
            seen.append(int(dut.cfg_pset_normal.value))

    watcher = cocotb.start_soon(watch())
    await env.write(APPLY, 1)
    await watcher
    values = [value for index, value in enumerate(seen) if index == 0 or value != seen[index - 1]]
    if values != [before, after]:
        env.error(f"parameter bus passed through {[hex(v) for v in values]} at APPLY")
    if bus_field(after, "PS_MODE_LSB", 2) != MODE_JOINT:
        env.error("joint mode is not on the bus")

    # active blocks are read-only, the space around the blocks stays unmapped
    for addr in (ACTIVE_NORMAL_R1, ACTIVE_RECOVERY_R1 + 0x1C):
        before_value, _ = await env.read(addr)
        if not await env.write(addr, 0x12345678):
            env.error(f"write to read-only {addr:#x} without PSLVERR")
        await expect_reg(env, addr, before_value)
    for addr in (0x020, 0x134, 0x13C, 0x1FC, 0x280, 0x2A0, 0x350, 0x201, 0x222):
        rdata, slverr = await env.read(addr)
        if not slverr or rdata:
            env.error(f"read of unmapped {addr:#x}: data {rdata:#x} slverr {slverr}")
        if not await env.write(addr, 0xFFFFFFFF):
            env.error(f"write to unmapped {addr:#x} without PSLVERR")
    for index in range(8):
        await expect_reg(env, STAGE_NORMAL_R1 + 4 * index, joint[index] & r1_mask(index),
                         "staging block after unmapped writes")
    env.finish()


@cocotb.test()
async def test_mode_shadow(dut):
    """A sector keeps its start beat's mode and reader 1 fields in every pass, across an APPLY."""
    env = await start_env(dut, timeout=150000)
    joint = [0x0A0B0C0D, 0x11, 0x01020304, 0x05060708, 0x090A0B0C, 0x0D0E0F10, 0x3, MODE_JOINT]
    single = [0x00020C0A, 0, 0, 0, 0, 0, 0x2, MODE_READER0]
    await write_block(env, STAGE_NORMAL_R1, joint)
    await env.write(APPLY, 1)

    # three passes, the mode changes while pass 1 is in the detector
    await env.push(40)
    first = env.add_sector(Sector(tag=40, fill=10, det_latency=400,
                                  script=[("fail", 3), ("fail", 2), ("conv", 4, True)]))
    await env.until(lambda: env.det_job and env.det_job["tag"] == 40, what="tag 40 in the detector")
    await write_block(env, STAGE_NORMAL_R1, single)
    await env.write(APPLY, 1)
    await env.push(41)
    second = env.add_sector(Sector(tag=41, fill=10, script=[("fail", 3), ("conv", 4, True)]))
    await env.settle()

    if len(first.dgo_params) != 3 or len(second.dgo_params) != 2:
        env.error(f"detector passes {len(first.dgo_params)} and {len(second.dgo_params)}, expected 3 and 2")
    want_first = Pset(PARAM_RESET, joint).det_param()
    for number, param in enumerate(first.dgo_params, 1):
        if param != want_first or bus_field(param, "PS_MODE_LSB", 2) != MODE_JOINT:
            env.error(f"tag 40 pass {number}: detector parameters {param:#x}, expected joint {want_first:#x}")
        if bus_field(param, "PS_DSHIFT1_LSB", 3) != 3:
            env.error(f"tag 40 pass {number}: reader 1's DSHIFT is not 3")
    for number, param in enumerate(second.dgo_params, 1):
        if bus_field(param, "PS_MODE_LSB", 2) != MODE_READER0:
            env.error(f"tag 41 pass {number}: mode {bus_field(param, 'PS_MODE_LSB', 2)}, expected reader 0")
    env.check_all()
    env.finish()


@cocotb.test()
async def test_recovery_readers(dut):
    """A recovery job keeps the recovery set's reader fields and each window's readers as at RECOVER."""
    env = await start_env(dut, timeout=200000)
    await set_recovery(env)
    reader1 = [0x00010203, 0x3F, 0x1F001F00, 0, 0, 0x00100010, 0x1, MODE_READER1]
    await write_block(env, STAGE_RECOVERY_R1, reader1)
    await env.write(APPLY, 2)
    await hold(env, [50, 51, 52])

    # EW0 erases reader 0 only, EW1 reader 1 only
    slow = [("fail", 0)] * 3 + [("conv", 6, True)]
    await env.write(EW0, window(10, 300))
    await env.write(EW1, window(200, 9000))
    await env.write(EW_CTRL, 3)
    await env.write(EW_READERS, 1 | 2 << 2)
    await env.recover(50, 60, slow, det_latency=200)

    # the recovery set and the windows change right after RECOVER
    await write_block(env, STAGE_RECOVERY_R1, [0, 0, 0, 0, 0, 0, 0x7, MODE_JOINT])
    await env.write(APPLY, 2)
    await env.write(EW_READERS, 0)
    await env.write(EW_CTRL, 0)
    await env.settle()

    # both readers for selects 0 and 3
    await env.write(EW_CTRL, 3)
    await env.write(EW_READERS, 0 | 3 << 2)
    await env.recover(51, 61, [("fail", 0), ("conv", 2, True)])
    await env.settle()

    # release 1.0 firmware never writes EW_READERS and gets both readers
    await env.write(EW_READERS, 0)
    await env.write(EW_CTRL, 1)
    await env.recover(52, 62, [("conv", 2, True)])
    await env.settle()

    def masks(windows):
        return [bits(windows, w * P["EW_ONE_W"] + P["EW_READERS_LSB"], 2) for w in range(2)]

    reader_w = P["PS_OFFSET_LSB"] - P["PS_MODE_LSB"]
    reader_fields = bits(Pset(RESET_REGS, reader1).bus(), P["PS_MODE_LSB"], reader_w)
    expectations = {60: ([0b01, 0b10], reader_fields, MODE_READER1),
                    61: ([0b11, 0b11], None, MODE_JOINT),
                    62: ([0b11, 0b11], None, MODE_JOINT)}
    for tag, (want_masks, want_param, want_mode) in expectations.items():
        sector = env.sectors[tag]
        if not sector.dgo_windows:
            env.error(f"tag {tag}: no detector go")
        for number, (windows, param) in enumerate(zip(sector.dgo_windows, sector.dgo_params), 1):
            if masks(windows) != want_masks:
                env.error(f"tag {tag} pass {number}: window readers {masks(windows)}, expected {want_masks}")
            if bus_field(param, "PS_MODE_LSB", 2) != want_mode:
                env.error(f"tag {tag} pass {number}: mode {bus_field(param, 'PS_MODE_LSB', 2)}")
            if want_param is not None and bits(param, P["PS_MODE_LSB"], reader_w) != want_param:
                env.error(f"tag {tag} pass {number}: reader fields {bits(param, P['PS_MODE_LSB'], reader_w):#x}, "
                          f"expected {want_param:#x}")
    if len(env.sectors[60].dgo_params) != 4:
        env.error(f"tag 60 ran {len(env.sectors[60].dgo_params)} detector passes, expected 4")
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    env.check_all()
    env.finish()


@cocotb.test()
async def test_clock_ctrl(dut):
    """CLOCK_CTRL: reset value, ENGINE_CLOCKS_ON on its output, reserved bits and APPLY."""
    env = CtlEnv(dut, timeout=20000)
    env.record_poll = False
    await env.start()

    await expect_reg(env, CLOCK_CTRL, 0, "CLOCK_CTRL after reset")
    if int(dut.cfg_engine_clocks_on.value) != 0:
        env.error("engine clocks on after reset")

    for value, expected in ((0x1, 1), (0x0, 0), (0xFFFFFFFF, 1), (0xFFFFFFFE, 0), (0x80000001, 1)):
        if await env.write(CLOCK_CTRL, value):
            env.error(f"write of {value:#x} to CLOCK_CTRL with PSLVERR")
        await expect_reg(env, CLOCK_CTRL, expected, f"CLOCK_CTRL written with {value:#x}")
        if int(dut.cfg_engine_clocks_on.value) != expected:
            env.error(f"cfg_engine_clocks_on {int(dut.cfg_engine_clocks_on.value)} after {value:#x}")

    # not part of a parameter set
    await env.write(APPLY, 3)
    await expect_reg(env, CLOCK_CTRL, 1, "CLOCK_CTRL after APPLY")
    await env.write(CLOCK_CTRL, 0)
    await env.write(APPLY, 3)
    await expect_reg(env, CLOCK_CTRL, 0, "CLOCK_CTRL cleared, after APPLY")
    await expect_reg(env, CAPS, 0x00000012, "CAPS beside CLOCK_CTRL")
    # LMS_CTRL follows CLOCK_CTRL, and the address after LMS_STATUS is unmapped
    await expect_reg(env, LMS_CTRL, P["LMS_MU_RESET"] << 4, "LMS_CTRL beside CLOCK_CTRL")
    rdata, slverr = await env.read(0x020)
    if not slverr or rdata:
        env.error(f"read of unmapped 0x020: data {rdata:#x} slverr {slverr}")
    env.finish()


@cocotb.test()
async def test_training(dut):
    """With reader 0 enabled, GOOD sectors of normal jobs train: the record says so, the go carries the slot,
    readers, MU, epoch and the shadow's targets, the slot stays busy until its done, and an ABORT of a trained
    tag after its last beat sends no second packet."""
    env = await start_env(dut)
    env.lms_latency = (300, 500)
    await env.write(LMS_CTRL, 0x31)
    plan = [(140, [("conv", 3, True)]), (141, [("fail", 123)] * 6), (142, [("conv", 1, True)])]
    for tag, script in plan:
        await env.push(tag)
        env.add_sector(Sector(tag=tag, script=script, fill=10))

    # the slot of a sector in training stays busy and is not held
    busy_seen = []

    async def watch_training():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            job = env.lms_job
            if job is not None and not job.get("done"):
                busy = int(dut.sch_busy_map.value)
                held = int(dut.sch_held_map.value)
                busy_seen.append(bool(busy >> job["slot"] & 1) and not held >> job["slot"] & 1)

    watcher = cocotb.start_soon(watch_training())
    await env.settle()

    # an ABORT as soon as the last beat of a trained sector has left
    await env.push(143)
    env.add_sector(Sector(tag=143, fill=10))
    await env.until(lambda: env.packets_of(143), what="packet of tag 143")
    await env.write(ABORT, 143)
    await env.settle()
    watcher.cancel()
    await env.drain_records()

    env.check_all()
    env.check_records()
    # no update lands here, so every shadow holds VERSION 0, and the queue never fills
    trained = [(r["tag"], r["trained"], r["version"]) for r in env.lms_records]
    want = [(p.tag, int(p.status == GOOD), 0) for p in env.packets]
    if trained != want:
        env.error(f"records (tag, TRAINED, VERSION) {trained}, expected {want}")
    trained_tags = [r["tag"] for r in env.lms_records if r["trained"]]
    if len(env.lms_gos) != len(trained_tags):
        env.error(f"{len(env.lms_gos)} goes for {len(trained_tags)} trained sectors")
    for go, tag in zip(env.lms_gos, trained_tags):
        sector = env.sectors[tag]
        bus = sector.pset.bus()
        want = dict(slot=sector.slot, readers=1, mu=3, epoch=1, taps0=bits(bus, P["PS_TAPS_LSB"], 30),
                    taps1=bits(bus, P["PS_TAPS1_LSB"], 30))
        got = {key: go[key] for key in want}
        if got != want:
            env.error(f"tag {tag}: go {got}, expected {want}")
    if not busy_seen or not all(busy_seen):
        env.error(f"slot in training not shown busy in {busy_seen.count(False)} of {len(busy_seen)} cycles")
    status, _ = await env.read(LMS_STATUS)
    if status != 0:
        env.error(f"LMS_STATUS {status:#x} after every training ended")
    await env.check_counters()
    env.finish()


@cocotb.test()
async def test_code_b_jobs(dut):
    """Jobs of both codes pushed interleaved by JOB_PUSH and JOB_PUSH_B: every decoder go carries the job's code
    and the offset of that code in the sector's shadow, and the packet and record carry the code. A held code-B
    sector is recovered in code B with the recovery set's OFFSET_B."""
    env = await start_env(dut, timeout=200000)
    rng = random.Random(cocotb.RANDOM_SEED)
    await env.write(STAGE_NORMAL + 0x1C, dec_ctrl(3, 3, 40, 10) | 6 << 4)
    await env.write(STAGE_RECOVERY + 0x1C, dec_ctrl(2, 7, 63, 20) | 5 << 4)
    await env.write(APPLY, 3)

    scripts = [[("conv", 3, True)], [("fail", 17), ("conv", 9, True)], [("fail", 40)] * 3,
               [("fail", 2), ("conv", 4, False)]]
    codes = [CODE_B, CODE_A, CODE_B, CODE_B, CODE_A, CODE_A, CODE_B, CODE_A, CODE_B, CODE_A]
    for index, code in enumerate(codes):
        tag = 60 + index
        await env.push(tag, in_order=bool(index % 3), code=code)
        env.add_sector(Sector(tag=tag, fill=rng.randint(10, 60), code=code, script=scripts[index % len(scripts)]))
        if index == 4:
            # the offsets change between pushes and apply from the next start beat
            await env.write(STAGE_NORMAL + 0x1C, dec_ctrl(4, 3, 40, 10) | 7 << 4)
            await env.write(APPLY, 1)

    # a code-B sector that fails and is held, recovered in code B
    await env.push(90, hold=True, code=CODE_B)
    env.add_sector(Sector(tag=90, fill=10, code=CODE_B, script=[("fail", 12)] * 3))
    await env.settle()
    await env.recover(90, 91, [("fail", 0), ("conv", 6, True)])
    await env.settle()

    for tag, sector in env.sectors.items():
        gos = getattr(sector, "cgo_codes", [])
        if not gos:
            env.error(f"tag {tag}: no decoder go")
        if any(code != sector.code for code, _ in gos):
            env.error(f"tag {tag}: decoder go codes {gos}, expected {sector.code}")
    recovery = env.sectors[91]
    if recovery.code != CODE_B or getattr(recovery, "cgo_codes", [])[:1] != [(CODE_B, 5)]:
        env.error(f"recovery of tag 90: decoder gos {getattr(recovery, 'cgo_codes', [])}, expected code B "
                  f"with offset 5")
    env.record_poll = False
    await env.drain_records()
    env.check_records()
    env.check_all()
    codes_seen = collections.Counter(p.code for p in env.packets)
    if codes_seen[CODE_B] != 7 or codes_seen[CODE_A] != 5:
        env.error(f"packets by code {dict(codes_seen)}, expected 7 of code B and 5 of code A")
    env.finish()
