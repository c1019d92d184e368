"""Register block tests for the outer erasure code registers, with the
scheduler, the output unit and mt_oec played by the test. Expected values
follow the interface specification, Registers and Outer erasure code."""

import os
import random
import re

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

REPO = os.environ.get("MT_REPO", os.path.abspath(os.path.join(os.path.dirname(__file__), "../../../..")))
PERIOD_NS = 10


def load_params(path):
    """Field layouts of the internal channels, read from the shared include file."""
    values = {}
    for line in open(path):
        match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        expr = re.sub(r"\d+'([bdh])([0-9a-fA-F_]+)",
                      lambda m: str(int(m.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[m.group(1)])),
                      match.group(2))
        values[match.group(1)] = eval(expr, {}, dict(values))
    return values


P = load_params(os.path.join(REPO, "rtl/include/mt_params.vh"))

# register map of the interface specification
STATUS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
JOB_PUSH = 0x100
ABORT = 0x104
RECOVER = 0x108
REC0 = 0x120
REC1 = 0x124
REC_POP = 0x128
COUNTERS = 0x140
COUNT_CLEAR = 0x17C
ENC_GROUP = 0x300
OEC_OPEN = 0x304
OEC_REBUILD = 0x308
OEC_STATUS = 0x30C


def ctx_reg(context, offset):
    return 0x310 + 0x10 * context + offset


CTX_STATUS, CTX_FLAGS, CTX_BITMAP_LO, CTX_BITMAP_HI = 0x0, 0x4, 0x8, 0xC

UNKNOWN = 6
SECTORS, GOOD, ABORTED, ITERATIONS, PASSES, RECOVERED, RECOVERY_MISMATCH = 0, 1, 4, 8, 9, 10, 11
ST_GOOD, ST_FAILED, ST_ABORTED, ST_RECOVERED, ST_RECOVERY_MISMATCH = 0, 1, 3, 5, 6

IRQ_RECORD = 1 << 0
IRQ_JOB_REJECT = 1 << 1
IRQ_UNKNOWN_TAG = 1 << 2
IRQ_ABORT_UNKNOWN = 1 << 3
IRQ_MEMBER_DROP = 1 << 6
IRQ_GROUP_BROKEN = 1 << 7

SLOT_NONE = 7
NUM_SLOTS = 6
MASK32 = 0xFFFFFFFF


def enc_group(g, e, enable):
    return g | e << 8 | enable << 16


def oec_open(group, g, e, context):
    return group | g << 16 | e << 24 | context << 28


def oec_rebuild(tag, context, a, b=None):
    value = tag | context << 8 | a << 16
    if b is not None:
        value |= b << 24 | 1 << 31
    return value


def job(tag, in_order=0, hold=0, member=0, index=0, group=0):
    return tag | in_order << 8 | hold << 9 | member << 10 | index << 11 | group << 17


class Context:
    def __init__(self, opened=0, group=0, g=0, e=0, count=0, broken=0, drop=0, frozen=0, collecting=0,
                 bitmap=0):
        self.opened, self.group, self.g, self.e, self.count = opened, group, g, e, count
        self.broken, self.drop, self.frozen, self.collecting, self.bitmap = broken, drop, frozen, collecting, bitmap

    def bus(self):
        return (self.opened << P["CST_OPEN_LSB"] | self.group << P["CST_GROUP_LSB"] | self.g << P["CST_G_LSB"]
                | self.e << P["CST_E_LSB"] | self.count << P["CST_COUNT_LSB"] | self.broken << P["CST_BROKEN_LSB"]
                | self.drop << P["CST_DROP_LSB"] | self.frozen << P["CST_FROZEN_LSB"]
                | self.collecting << P["CST_COLLECTING_LSB"] | self.bitmap << P["CST_BITMAP_LSB"])


def members(indices):
    return sum(1 << i for i in indices)


class RegEnv:
    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.pulses = []
        self.cmds = []
        self.qabs = []
        self.rcmds = []
        self.lans = []
        self.contexts = [Context() for _ in range(4)]

    def error(self, text):
        self.dut._log.error(text)
        self.errors.append(text)

    def check(self, condition, text):
        if not condition:
            self.error(text)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    @staticmethod
    def edge():
        """Index of the rising edge at or just before now; edge k is at 5 + 10 k ns."""
        return int(get_sim_time("ns") // PERIOD_NS)

    async def start(self):
        dut = self.dut
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "sbf_bind_valid",
                     "sbf_bind_data", "sch_lkp_valid", "sch_lkp_data", "reg_cmd_stop", "reg_qab_stop",
                     "reg_rcmd_stop", "out_rec_valid", "out_rec_data", "sch_busy_map", "sch_held_map", "enc_error",
                     "oec_ctx_state",
                     "oec_rbd_busy", "oec_rbd_ctx", "oec_member_drop", "oec_group_broken", "out_lms_places",
                     "lms_training", "lms_pub_valid", "lms_pub_data", "reg_lan_stop"):
            getattr(dut, name).value = 0
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self.monitor())
        for _ in range(4):
            await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def reset(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def end_access(self):
        """Ends the access phase on offer once PREADY is high; returns PSLVERR and the cycles it waited."""
        dut = self.dut
        waits = 0
        while True:
            await ReadOnly()
            if int(dut.pready.value):
                break
            waits += 1
            await RisingEdge(dut.clk)
        slverr = int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return slverr, waits

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            edge = self.edge()
            if not int(dut.rst_n.value):
                continue
            if int(dut.reg_open_valid.value):
                self.pulses.append((edge, "open", int(dut.reg_open_data.value)))
            if int(dut.reg_rbc_valid.value):
                self.pulses.append((edge, "rbc", int(dut.reg_rbc_data.value)))
            if int(dut.reg_rkill_valid.value):
                self.pulses.append((edge, "kill", int(dut.reg_rkill_tag.value)))
            if int(dut.cfg_enc_group_write.value):
                self.pulses.append((edge, "enc", int(dut.cfg_enc_group.value)))
            if int(dut.reg_cmd_valid.value):
                self.cmds.append((edge, int(dut.reg_cmd_data.value)))
            if int(dut.reg_qab_valid.value) and not int(dut.reg_qab_stop.value):
                self.qabs.append((edge, int(dut.reg_qab_data.value)))
            if int(dut.reg_rcmd_valid.value):
                self.rcmds.append((edge, int(dut.reg_rcmd_data.value)))
            if int(dut.reg_lan_valid.value):
                self.lans.append((edge, int(dut.reg_lan_data.value)))

    async def apb(self, addr, write=False, data=0):
        """One access; returns read data, PSLVERR and the edge that ends the setup phase."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk)
        setup_edge = self.edge()
        dut.penable.value = 1
        await ReadOnly()
        self.check(int(dut.pready.value) == 1, f"PREADY low in the access phase at {addr:#x}")
        rdata = int(dut.prdata.value)
        slverr = int(dut.pslverr.value)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        # one more edge, so the monitor has seen what the access end registered
        await RisingEdge(dut.clk)
        return rdata, slverr, setup_edge

    async def read(self, addr):
        rdata, slverr, _ = await self.apb(addr)
        return rdata, slverr

    async def write_burst(self, accesses):
        """Writes in back-to-back accesses, one every two cycles with PSEL held high; returns each PSLVERR."""
        dut = self.dut
        await RisingEdge(dut.clk)
        slverrs = []
        for addr, data in accesses:
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = 1
            dut.paddr.value = addr
            dut.pwdata.value = data
            dut.pstrb.value = 0xF
            await RisingEdge(dut.clk)
            dut.penable.value = 1
            while True:
                await ReadOnly()
                if int(dut.pready.value):
                    break
                await RisingEdge(dut.clk)
            slverrs.append(int(dut.pslverr.value))
            await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        await RisingEdge(dut.clk)
        return slverrs

    async def write(self, addr, data):
        _, slverr, setup_edge = await self.apb(addr, True, data)
        return slverr, setup_edge

    async def expect(self, addr, value, what):
        rdata, slverr = await self.read(addr)
        self.check(not slverr and rdata == value, f"{what}: read {rdata:#x} slverr {slverr}, expected {value:#x}")

    async def expect_write(self, addr, data, accepted, what):
        slverr, setup_edge = await self.write(addr, data)
        self.check(slverr == (0 if accepted else 1),
                   f"{what}: PSLVERR {slverr}, expected {'acceptance' if accepted else 'rejection'}")
        return setup_edge

    async def set_contexts(self):
        await RisingEdge(self.dut.clk)
        self.dut.oec_ctx_state.value = sum(c.bus() << (i * P["CST_W"]) for i, c in enumerate(self.contexts))

    async def set_busy(self, busy, context=0):
        await RisingEdge(self.dut.clk)
        self.dut.oec_rbd_busy.value = busy
        self.dut.oec_rbd_ctx.value = context

    async def start_beat(self, tag):
        """A start beat's tag as mt_sbuf sends it on acceptance, held until taken; returns the taking edge."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.sbf_bind_valid.value = 1
        dut.sbf_bind_data.value = tag
        while True:
            await ReadOnly()
            stop = int(dut.sbf_bind_stop.value)
            await RisingEdge(dut.clk)
            if not stop:
                break
        edge = self.edge()
        dut.sbf_bind_valid.value = 0
        return edge

    async def lookup(self, tag, slot, bind=True):
        """A start beat's tag lookup on the scheduler's channel, held until taken, after its binding unless told."""
        dut = self.dut
        if bind:
            await self.start_beat(tag)
        await RisingEdge(dut.clk)
        dut.sch_lkp_valid.value = 1
        dut.sch_lkp_data.value = tag << P["LKP_TAG_LSB"] | slot << P["LKP_SLOT_LSB"]
        while True:
            await ReadOnly()
            stop = int(dut.sch_lkp_stop.value)
            await RisingEdge(dut.clk)
            if not stop:
                break
        dut.sch_lkp_valid.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)

    async def record(self, tag, status, passes=0, iters=0, unsat=0, held=0, slot=SLOT_NONE, trained=0, version=0):
        """One completion record from the output unit, taken on the next edge."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.out_rec_valid.value = 1
        dut.out_rec_data.value = (tag << P["REC_TAG_LSB"] | status << P["REC_STATUS_LSB"]
                                  | passes << P["REC_PASSES_LSB"] | iters << P["REC_ITERS_LSB"]
                                  | unsat << P["REC_UNSAT_LSB"] | held << P["REC_HELD_LSB"]
                                  | slot << P["REC_SLOT_LSB"] | trained << P["REC_TRAINED_LSB"]
                                  | version << P["REC_VERSION_LSB"])
        await RisingEdge(dut.clk)
        record_edge = self.edge()
        dut.out_rec_valid.value = 0
        return record_edge

    async def pulse(self, name):
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def take_pulses(self, kind=None):
        found = [p for p in self.pulses if kind is None or p[1] == kind]
        self.pulses = [p for p in self.pulses if not (kind is None or p[1] == kind)]
        return found

    def expect_pulse(self, kind, edge, data, what):
        """Exactly one pulse of the kind since the last look, high after the given edge, with its data."""
        found = self.take_pulses(kind)
        self.check(found == [(edge, kind, data)],
                   f"{what}: {kind} pulses {[(e, hex(d)) for e, _, d in found]}, expected one after edge "
                   f"{edge} with {data:#x}")

    def expect_no_pulse(self, kind, what):
        found = self.take_pulses(kind)
        self.check(not found, f"{what}: unexpected {kind} pulses {[(e, hex(d)) for e, _, d in found]}")


def open_data(group, g, e, context):
    return (group << P["OPN_GROUP_LSB"] | g << P["OPN_G_LSB"] | e << P["OPN_E_LSB"]
            | context << P["OPN_CTX_LSB"])


def rbc_data(tag, context, a, b=None):
    value = tag << P["RBC_TAG_LSB"] | context << P["RBC_CTX_LSB"] | a << P["RBC_A_LSB"]
    if b is not None:
        value |= b << P["RBC_B_LSB"] | 1 << P["RBC_TWO_LSB"]
    return value


def egr(g, e, enable):
    return g << P["EGR_G_LSB"] | e << P["EGR_E_LSB"] | enable << P["EGR_ENABLE_LSB"]


async def start(dut):
    env = RegEnv(dut)
    await env.start()
    return env


@cocotb.test()
async def test_reset_values_and_map(dut):
    """Reset values of every new register, read and write access rules, and the neighbours that stay unmapped."""
    env = await start(dut)
    await env.expect(ENC_GROUP, 0, "ENC_GROUP after reset")
    await env.expect(OEC_STATUS, 0, "OEC_STATUS after reset")
    for context in range(4):
        for offset in (CTX_STATUS, CTX_FLAGS, CTX_BITMAP_LO, CTX_BITMAP_HI):
            await env.expect(ctx_reg(context, offset), 0, f"context {context} register {offset:#x} after reset")
    await env.expect(COUNTERS + 4 * RECOVERED, 0, "RECOVERED after reset")
    await env.expect(COUNTERS + 4 * RECOVERY_MISMATCH, 0, "RECOVERY_MISMATCH after reset")
    await env.expect(IRQ_ENABLE, 0, "IRQ_ENABLE after reset")
    env.check(int(dut.cfg_enc_group.value) == 0, "cfg_enc_group not zero after reset")
    env.check(int(dut.reg_member_map.value) == 0, "membership map not zero after reset")

    # IRQ_ENABLE now holds eight bits
    await env.write(IRQ_ENABLE, MASK32)
    await env.expect(IRQ_ENABLE, 0xFF, "IRQ_ENABLE after writing every bit")
    await env.write(IRQ_ENABLE, 0)

    # write-only commands read as errors, read-only registers refuse writes
    for addr in (OEC_OPEN, OEC_REBUILD):
        rdata, slverr = await env.read(addr)
        env.check(slverr == 1 and rdata == 0, f"read of write-only {addr:#x}: data {rdata:#x} slverr {slverr}")
    for addr in [OEC_STATUS, COUNTERS + 4 * RECOVERED, COUNTERS + 4 * RECOVERY_MISMATCH] + \
            [ctx_reg(c, o) for c in range(4) for o in (CTX_STATUS, CTX_FLAGS, CTX_BITMAP_LO, CTX_BITMAP_HI)]:
        await env.expect_write(addr, MASK32, False, f"write to read-only {addr:#x}")
    await env.expect(OEC_STATUS, 0, "OEC_STATUS after writes")

    # the rest of the map stays unmapped
    for addr in (0x170, 0x174, 0x178, 0x2FC, 0x350, 0x354, 0x35C, 0x360, 0x3FC, 0x400, 0x700, 0xB00,
                 0x301, 0x302, 0x303, 0x306, 0x311, 0x31E, 0x34D):
        rdata, slverr = await env.read(addr)
        env.check(slverr == 1 and rdata == 0, f"read of unmapped {addr:#x}: data {rdata:#x} slverr {slverr}")
        await env.expect_write(addr, MASK32, False, f"write to unmapped {addr:#x}")
    env.expect_no_pulse(None, "accesses that were rejected")
    env.check(int(dut.cfg_enc_group.value) == 0, "cfg_enc_group changed by rejected writes")
    env.finish()


@cocotb.test()
async def test_enc_group(dut):
    """ENC_GROUP: accepted values, each rejection, read-back of the last accepted value, and the write pulse."""
    env = await start(dut)
    accepted = [(1, 1, 1), (8, 2, 1), (62, 2, 1), (63, 1, 1), (0, 0, 0), (0, 3, 0), (63, 3, 0), (22, 2, 1)]
    rejected = [(0, 1, 1), (0, 2, 1), (5, 0, 1), (5, 3, 1), (63, 2, 1), (0, 3, 1), (62, 3, 1)]
    last = 0
    for g, e, enable in accepted:
        # bits outside the fields are ignored
        value = enc_group(g, e, enable) | 0xFEFE_0000 | 0x0000_FC00 | 0xC0
        setup = await env.expect_write(ENC_GROUP, value, True, f"ENC_GROUP G={g} E={e} ENABLE={enable}")
        env.expect_pulse("enc", setup + 1, egr(g, e, enable), f"ENC_GROUP G={g} E={e} ENABLE={enable}")
        last = enc_group(g, e, enable)
        await env.expect(ENC_GROUP, last, f"ENC_GROUP read after G={g} E={e} ENABLE={enable}")
        env.check(int(dut.cfg_enc_group.value) == egr(g, e, enable), f"cfg_enc_group after G={g} E={e}")
        for bad_g, bad_e, bad_enable in rejected:
            await env.expect_write(ENC_GROUP, enc_group(bad_g, bad_e, bad_enable), False,
                                   f"ENC_GROUP G={bad_g} E={bad_e} ENABLE={bad_enable}")
        await env.expect(ENC_GROUP, last, "ENC_GROUP after rejected writes")
        env.expect_no_pulse("enc", "rejected ENC_GROUP writes")
        env.check(int(dut.cfg_enc_group.value) == egr(g, e, enable), "cfg_enc_group after rejected writes")

    # reset clears it
    await env.reset()
    await env.expect(ENC_GROUP, 0, "ENC_GROUP after reset")
    env.check(int(dut.cfg_enc_group.value) == 0, "cfg_enc_group after reset")
    env.finish()


@cocotb.test()
async def test_open(dut):
    """OEC_OPEN: each rejection on the state before the setup edge, and the pulse registered at that edge."""
    env = await start(dut)
    env.contexts[1] = Context(opened=1, group=0x1234, g=8, e=2)
    env.contexts[2] = Context(opened=0, group=0x0777, g=4, e=1)
    await env.set_contexts()

    for g, e in ((0, 1), (0, 2), (4, 0), (4, 3), (63, 2), (62, 3), (0, 0)):
        await env.expect_write(OEC_OPEN, oec_open(0x55, g, e, 0), False, f"OEC_OPEN G={g} E={e}")
    # another open context with the same group number
    for context in (0, 2, 3):
        await env.expect_write(OEC_OPEN, oec_open(0x1234, 4, 1, context), False,
                               f"OEC_OPEN of group 0x1234 into context {context} while context 1 holds it")
    env.expect_no_pulse("open", "rejected opens")

    # the same context may be opened again for its group, a closed context's number does not count
    cases = [(0x1234, 8, 2, 1), (0x0777, 4, 1, 3), (0x7FFF, 62, 2, 0), (0x0000, 63, 1, 2), (0x1234, 1, 1, 1)]
    for group, g, e, context in cases:
        value = oec_open(group, g, e, context) | 0x40C0_8000
        setup = await env.expect_write(OEC_OPEN, value, True, f"OEC_OPEN {group:#x} G={g} E={e} ctx {context}")
        env.expect_pulse("open", setup, open_data(group, g, e, context), f"OEC_OPEN {group:#x} into {context}")

    # a rebuild in progress in mt_oec blocks its own context only
    await env.set_busy(1, 3)
    await env.expect_write(OEC_OPEN, oec_open(0x99, 4, 2, 3), False, "OEC_OPEN of the rebuilding context")
    env.expect_no_pulse("open", "open of the rebuilding context")
    setup = await env.expect_write(OEC_OPEN, oec_open(0x99, 4, 2, 0), True, "OEC_OPEN of another context")
    env.expect_pulse("open", setup, open_data(0x99, 4, 2, 0), "open beside a rebuild")
    await env.set_busy(0)
    setup = await env.expect_write(OEC_OPEN, oec_open(0x99, 4, 2, 3), True, "OEC_OPEN once the rebuild ended")
    env.expect_pulse("open", setup, open_data(0x99, 4, 2, 3), "open after the rebuild")
    env.finish()


def rebuild_context():
    """Context 2 open for group 5 with G = 4 and E = 2, index 3 missing."""
    return Context(opened=1, group=5, g=4, e=2, count=5, bitmap=members([0, 1, 2, 4, 5]))


@cocotb.test()
async def test_rebuild_rejects(dut):
    """OEC_REBUILD: every rejection of the interface's list, each against an otherwise valid command."""
    env = await start(dut)
    base = oec_rebuild(0x42, 2, 3)

    async def reject(context, command, what):
        env.contexts[2] = context
        await env.set_contexts()
        await env.expect_write(OEC_REBUILD, command, False, what)
        env.expect_no_pulse("rbc", what)

    def variant(**fields):
        context = rebuild_context()
        for name, value in fields.items():
            setattr(context, name, value)
        return context

    await reject(variant(opened=0), base, "closed context")
    await reject(variant(broken=1), base, "broken context")
    await reject(variant(collecting=1), base, "collecting context")
    await reject(variant(bitmap=members([0, 1, 2, 3, 5]), count=5), oec_rebuild(0x42, 2, 4), "a not below G")
    await reject(variant(), oec_rebuild(0x42, 2, 1), "a in the bitmap")
    await reject(variant(count=4), base, "one missing, count G + E - 2")
    await reject(variant(count=6), base, "one missing, count G + E")
    two = dict(count=4, bitmap=members([0, 2, 4, 5]))
    await reject(variant(**two), oec_rebuild(0x42, 2, 3, 3), "b equal to a")
    await reject(variant(**two), oec_rebuild(0x42, 2, 3, 6), "b not below G + E")
    await reject(variant(**two), oec_rebuild(0x42, 2, 3, 63), "b far beyond G + E")
    await reject(variant(**two), oec_rebuild(0x42, 2, 3, 0), "b in the bitmap")
    await reject(variant(count=4, e=1, g=5, bitmap=members([0, 2, 4, 5])), oec_rebuild(0x42, 2, 3, 1),
                 "b named with E = 1")
    await reject(variant(count=3, bitmap=members([0, 2, 4])), oec_rebuild(0x42, 2, 3, 1), "two missing, count low")
    await reject(variant(count=5, bitmap=members([0, 2, 4, 5])), oec_rebuild(0x42, 2, 3, 1),
                 "two missing, count G + E - 1")
    # the other context's state does not matter
    env.contexts[0] = Context(opened=1, group=5, g=4, e=2, count=5, bitmap=members([0, 1, 2, 4, 5]))
    await reject(variant(opened=0), base, "closed context beside a ready one")
    env.contexts[0] = Context()

    # the tag in use: queued, then bound, then held
    await env.expect_write(JOB_PUSH, job(0x42), True, "push of tag 0x42")
    await reject(variant(), base, "new tag queued")
    await env.lookup(0x42, 4)
    await reject(variant(), base, "new tag bound")
    await env.record(0x42, ST_FAILED, passes=1, iters=5, held=1, slot=4)
    await env.cycles(2)
    await reject(variant(), base, "new tag held")
    await env.apb(0x10C, True, 0x42)
    await env.cycles(4)

    # a rebuild in progress in mt_oec
    await env.set_busy(1, 1)
    await reject(variant(), base, "rebuild in progress in mt_oec")
    await env.set_busy(0)

    # the valid commands are accepted once the blocks are gone
    env.contexts[2] = rebuild_context()
    await env.set_contexts()
    setup = await env.expect_write(OEC_REBUILD, base, True, "valid one-missing rebuild")
    env.expect_pulse("rbc", setup, rbc_data(0x42, 2, 3), "one-missing rebuild")
    # a rebuild in progress of its own, until the record of its tag
    env.contexts[1] = Context(opened=1, group=9, g=4, e=2, count=4, bitmap=members([0, 2, 4, 5]))
    await env.set_contexts()
    await env.expect_write(OEC_REBUILD, oec_rebuild(0x43, 1, 3, 1), False, "second rebuild while one is in progress")
    await env.record(0x41, ST_GOOD)
    await env.expect_write(OEC_REBUILD, oec_rebuild(0x43, 1, 3, 1), False, "second rebuild after another tag's record")
    env.expect_no_pulse("rbc", "rebuilds while one is in progress")
    await env.record(0x42, ST_RECOVERED)
    setup = await env.expect_write(OEC_REBUILD, oec_rebuild(0x43, 1, 3, 1), True, "valid two-missing rebuild")
    env.expect_pulse("rbc", setup, rbc_data(0x43, 1, 3, 1), "two-missing rebuild")
    await env.record(0x43, ST_RECOVERED)
    # b may be a parity index
    env.contexts[1] = Context(opened=1, group=9, g=4, e=2, count=4, bitmap=members([0, 1, 2, 4]))
    await env.set_contexts()
    setup = await env.expect_write(OEC_REBUILD, oec_rebuild(0x44, 1, 3, 5), True, "rebuild with b a parity index")
    env.expect_pulse("rbc", setup, rbc_data(0x44, 1, 3, 5), "rebuild with a parity b")
    await env.record(0x44, ST_RECOVERED)
    # E = 1, one missing, largest group
    env.contexts[3] = Context(opened=1, group=0x7FFF, g=63, e=1, count=63, bitmap=(1 << 64) - 1 - (1 << 62))
    await env.set_contexts()
    setup = await env.expect_write(OEC_REBUILD, oec_rebuild(0xFF, 3, 62), True, "rebuild of index 62 of 64")
    env.expect_pulse("rbc", setup, rbc_data(0xFF, 3, 62), "rebuild of index 62")
    env.finish()


@cocotb.test()
async def test_rebuild_tag_in_use(dut):
    """The rebuild's tag is in use from the accepting edge until its record, and OEC_STATUS follows it."""
    env = await start(dut)
    env.contexts[2] = rebuild_context()
    await env.set_contexts()

    # a held slot to recover from later
    await env.expect_write(JOB_PUSH, job(0x10, hold=1), True, "push of held tag 0x10")
    await env.lookup(0x10, 1)
    await env.record(0x10, ST_FAILED, passes=2, iters=9, unsat=3, held=1, slot=1)
    await env.cycles(2)

    setup = await env.expect_write(OEC_REBUILD, oec_rebuild(0x42, 2, 3), True, "rebuild under tag 0x42")
    env.expect_pulse("rbc", setup, rbc_data(0x42, 2, 3), "rebuild")
    await env.expect(OEC_STATUS, 1 | 2 << 4 | 0x42 << 8, "OEC_STATUS with the rebuild in progress")

    await env.write(IRQ_STATUS, 0xFF)
    await env.expect_write(JOB_PUSH, job(0x42), False, "push of the rebuild's tag")
    await env.expect(IRQ_STATUS, IRQ_JOB_REJECT, "JOB_REJECT after the push of the rebuild's tag")
    await env.write(IRQ_STATUS, 0xFF)
    await env.expect_write(RECOVER, 0x10 | 0x42 << 8, False, "RECOVER to the rebuild's tag")
    env.check(not env.rcmds, "recovery command sent for a RECOVER to the rebuild's tag")

    # another tag's record leaves it in use; a lookup of it is an unknown tag
    await env.record(0x43, ST_GOOD)
    await env.expect_write(JOB_PUSH, job(0x42), False, "push of the rebuild's tag after another record")
    await env.lookup(0x42, 0)
    kinds = [bits >> P["CMD_KIND_LSB"] & 3 for _, bits in env.cmds]
    env.check(kinds[-1:] == [1], f"lookup of the rebuild's tag answered {kinds[-1:]}, expected CMD_UNKNOWN")

    # mt_oec still busy after the record: the rebuild is still in progress
    await env.set_busy(1, 2)
    record_edge = await env.record(0x42, ST_RECOVERED)
    await env.expect(OEC_STATUS, 1 | 2 << 4 | 0x42 << 8, "OEC_STATUS while mt_oec ends the rebuild")
    await env.expect_write(OEC_REBUILD, oec_rebuild(0x45, 2, 3), False, "rebuild while mt_oec is busy")
    await env.set_busy(0)
    await env.expect(OEC_STATUS, 0, "OEC_STATUS after the rebuild")

    # the tag is free from the record's edge
    slverr, setup = await env.write(JOB_PUSH, job(0x42))
    env.check(slverr == 0 and setup > record_edge, f"push of the freed tag: PSLVERR {slverr}")
    await env.write(IRQ_STATUS, 0xFF)
    await env.expect_write(RECOVER, 0x10 | 0x43 << 8, True, "RECOVER to a free tag")
    env.finish()


@cocotb.test()
async def test_kill(dut):
    """ABORT of the rebuild's tag: one kill on the edge that ends its access phase, then ABORT_UNKNOWN."""
    env = await start(dut)
    env.contexts[2] = rebuild_context()
    await env.set_contexts()

    for round_number in range(2):
        setup = await env.expect_write(OEC_REBUILD, oec_rebuild(0x42, 2, 3), True, f"rebuild {round_number}")
        env.expect_pulse("rbc", setup, rbc_data(0x42, 2, 3), f"rebuild {round_number}")
        await env.write(IRQ_STATUS, 0xFF)
        env.cmds.clear()
        env.qabs.clear()

        setup = await env.expect_write(ABORT, 0x42, True, "ABORT of the rebuild's tag")
        env.expect_pulse("kill", setup + 1, 0x42, f"first ABORT of round {round_number}")
        await env.cycles(4)
        await env.expect(IRQ_STATUS, 0, "IRQ_STATUS after the first ABORT")
        env.check(not env.cmds and not env.qabs, f"first ABORT reached the scheduler {env.cmds} or queue {env.qabs}")

        for _ in range(2):
            await env.expect_write(ABORT, 0x42, True, "second ABORT")
            await env.cycles(2)
            env.expect_no_pulse("kill", "second ABORT")
            await env.expect(IRQ_STATUS, IRQ_ABORT_UNKNOWN, "IRQ_STATUS after a second ABORT")
            await env.write(IRQ_STATUS, 0xFF)
        env.check(not env.cmds and not env.qabs, "second ABORT reached the scheduler or the queue")
        await env.expect(OEC_STATUS, 1 | 2 << 4 | 0x42 << 8, "OEC_STATUS after the kill")

        # an ABORT of another tag takes its usual path meanwhile
        await env.expect_write(ABORT, 0x41, True, "ABORT of another tag")
        await env.expect(IRQ_STATUS, IRQ_ABORT_UNKNOWN, "ABORT of a tag not in use")
        await env.write(IRQ_STATUS, 0xFF)

        await env.record(0x42, ST_ABORTED)
        await env.cycles(2)
        await env.expect(OEC_STATUS, 0, "OEC_STATUS after the aborted rebuild's record")
        await env.expect_write(ABORT, 0x42, True, "ABORT after the record")
        await env.cycles(2)
        env.expect_no_pulse("kill", "ABORT after the record")
        await env.expect(IRQ_STATUS, IRQ_ABORT_UNKNOWN | IRQ_RECORD, "ABORT after the record")
        await env.write(IRQ_STATUS, 0xFF)

    await env.expect(COUNTERS + 4 * ABORTED, 2, "ABORTED after two aborted rebuilds")
    await env.expect(COUNTERS + 4 * RECOVERED, 0, "RECOVERED after two aborted rebuilds")

    # an ABORT on the edge that takes the record finds the tag free
    await env.expect_write(OEC_REBUILD, oec_rebuild(0x42, 2, 3), True, "rebuild before a late ABORT")
    env.take_pulses("rbc")
    await RisingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = ABORT
    dut.pwdata.value = 0x42
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    dut.out_rec_valid.value = 1
    dut.out_rec_data.value = 0x42 << P["REC_TAG_LSB"] | ST_RECOVERED << P["REC_STATUS_LSB"] | \
        SLOT_NONE << P["REC_SLOT_LSB"]
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.out_rec_valid.value = 0
    await env.cycles(2)
    env.expect_no_pulse("kill", "ABORT meeting the record")
    await env.expect(IRQ_STATUS, IRQ_ABORT_UNKNOWN | IRQ_RECORD, "ABORT meeting the record")
    env.check(not env.cmds and not env.qabs, "ABORT meeting the record reached the scheduler or the queue")
    env.finish()


@cocotb.test()
async def test_counters_and_records(dut):
    """RECOVERED and RECOVERY_MISMATCH count records by status; rebuilt records add nothing else."""
    env = await start(dut)
    await env.record(0x20, ST_RECOVERED)
    await env.record(0x21, ST_RECOVERY_MISMATCH)
    await env.record(0x22, ST_RECOVERED)
    await env.record(0x23, ST_ABORTED)
    await env.record(0x24, ST_GOOD, passes=2, iters=7)
    expected = {SECTORS: 0, GOOD: 1, ABORTED: 1, ITERATIONS: 7, PASSES: 2, RECOVERED: 2, RECOVERY_MISMATCH: 1}
    for index, value in expected.items():
        await env.expect(COUNTERS + 4 * index, value, f"counter {index}")
    for index in (2, 3, 5, 6, 7):
        await env.expect(COUNTERS + 4 * index, 0, f"counter {index}")

    # the records as firmware sees them
    for tag, status in ((0x20, ST_RECOVERED), (0x21, ST_RECOVERY_MISMATCH)):
        await env.expect(REC0, 1 << 31 | tag | status << 8, f"REC0 of tag {tag:#x}")
        await env.expect(REC1, 0, f"REC1 of tag {tag:#x}")
        await env.write(REC_POP, 0)

    await env.write(COUNT_CLEAR, 0)
    for index in (RECOVERED, RECOVERY_MISMATCH, ABORTED, GOOD):
        await env.expect(COUNTERS + 4 * index, 0, f"counter {index} after COUNT_CLEAR")
    await env.record(0x25, ST_RECOVERY_MISMATCH)
    await env.expect(COUNTERS + 4 * RECOVERY_MISMATCH, 1, "RECOVERY_MISMATCH after COUNT_CLEAR and a record")
    env.finish()


@cocotb.test()
async def test_context_status(dut):
    """CTX_STATUS and CTX_FLAGS fields, and the high bitmap half latched at the read of the low half."""
    env = await start(dut)
    bitmaps = [0xAAAA5555_12345678, 0x80000001_00000001, 0xFFFFFFFF_FFFFFFFE, 0x0123_4567_89AB_CDEF]
    for context in range(4):
        env.contexts[context] = Context(opened=context != 1, group=0x7FFF - 0x1111 * context, g=63 - context,
                                        e=1 + context % 2, count=64 - context, broken=context & 1,
                                        drop=context >> 1 & 1, frozen=int(context == 2),
                                        collecting=int(context == 3), bitmap=bitmaps[context])
    await env.set_contexts()
    for context, c in enumerate(env.contexts):
        status = c.group | c.opened << 15 | c.g << 16 | c.e << 22 | c.count << 24
        flags = c.broken | c.drop << 1 | c.frozen << 2 | c.collecting << 3
        await env.expect(ctx_reg(context, CTX_STATUS), status, f"CTX_STATUS of context {context}")
        await env.expect(ctx_reg(context, CTX_FLAGS), flags, f"CTX_FLAGS of context {context}")
        # HI before any read of LO is zero
        await env.expect(ctx_reg(context, CTX_BITMAP_HI), 0, f"CTX_BITMAP_HI of context {context} before LO")

    # LO then HI gives one bitmap even when it changes between the reads
    for context in range(4):
        await env.expect(ctx_reg(context, CTX_BITMAP_LO), bitmaps[context] & MASK32, f"LO of context {context}")
    for context in range(4):
        env.contexts[context].bitmap = ~bitmaps[context] & ((1 << 64) - 1)
    await env.set_contexts()
    for context in range(4):
        await env.expect(ctx_reg(context, CTX_BITMAP_HI), bitmaps[context] >> 32,
                         f"HI of context {context} after the bitmap changed")
    # a read of another context's LO leaves the latch alone
    await env.expect(ctx_reg(1, CTX_BITMAP_LO), ~bitmaps[1] & MASK32, "LO of context 1 again")
    await env.expect(ctx_reg(0, CTX_BITMAP_HI), bitmaps[0] >> 32, "HI of context 0 after context 1's LO")
    await env.expect(ctx_reg(1, CTX_BITMAP_HI), (~bitmaps[1] >> 32) & MASK32, "HI of context 1 after its new LO")
    # a rejected write to LO takes no latch
    await env.expect_write(ctx_reg(0, CTX_BITMAP_LO), 0, False, "write to CTX_BITMAP_LO")
    await env.expect(ctx_reg(0, CTX_BITMAP_HI), bitmaps[0] >> 32, "HI of context 0 after a write to its LO")

    # reset clears the latches
    await env.reset()
    await env.expect(ctx_reg(0, CTX_BITMAP_HI), 0, "HI of context 0 after reset")
    env.finish()


@cocotb.test()
async def test_interrupts(dut):
    """MEMBER_DROP and GROUP_BROKEN from mt_oec's pulses, with their enables and W1C."""
    env = await start(dut)
    await env.pulse("oec_member_drop")
    await env.expect(IRQ_STATUS, IRQ_MEMBER_DROP, "IRQ_STATUS after a dropped member")
    env.check(int(dut.irq.value) == 0, "irq high with no enable")
    await env.pulse("oec_group_broken")
    await env.expect(IRQ_STATUS, IRQ_MEMBER_DROP | IRQ_GROUP_BROKEN, "IRQ_STATUS after a broken group")
    await env.write(IRQ_ENABLE, IRQ_GROUP_BROKEN)
    await ReadOnly()
    env.check(int(dut.irq.value) == 1, "irq low with GROUP_BROKEN enabled")
    await env.write(IRQ_STATUS, IRQ_GROUP_BROKEN)
    await ReadOnly()
    env.check(int(dut.irq.value) == 0, "irq high after GROUP_BROKEN was cleared")
    await env.expect(IRQ_STATUS, IRQ_MEMBER_DROP, "IRQ_STATUS after clearing GROUP_BROKEN")
    await env.write(IRQ_ENABLE, IRQ_MEMBER_DROP)
    await ReadOnly()
    env.check(int(dut.irq.value) == 1, "irq low with MEMBER_DROP enabled")
    await env.write(IRQ_STATUS, IRQ_MEMBER_DROP)
    await env.expect(IRQ_STATUS, 0, "IRQ_STATUS after clearing MEMBER_DROP")
    env.finish()


def membership(member, group, index):
    return member << P["MB_MEMBER_LSB"] | group << P["MB_GROUP_LSB"] | index << P["MB_INDEX_LSB"]


def map_entry(dut, slot):
    return int(dut.reg_member_map.value) >> (slot * P["MB_W"]) & ((1 << P["MB_W"]) - 1)


@cocotb.test()
async def test_membership(dut):
    """The membership of a job reaches its slot's entry when the lookup binds it, and a RECOVER keeps it."""
    env = await start(dut)
    jobs = {0x30: (1, 0x7FFF, 63, 0), 0x31: (1, 0x0001, 0, 3), 0x32: (1, 0x2A5A, 17, 5), 0x33: (0, 0, 0, 2)}
    for tag, (member, group, index, _) in jobs.items():
        await env.expect_write(JOB_PUSH, job(tag, in_order=tag & 1, hold=1, member=member, index=index,
                                             group=group), True, f"push of tag {tag:#x}")
    env.check(int(dut.reg_member_map.value) == 0, "membership map written by a push")
    expected = [0] * NUM_SLOTS
    for tag, (member, group, index, slot) in jobs.items():
        env.cmds.clear()
        await env.lookup(tag, slot)
        expected[slot] = membership(member, group, index)
        for s in range(NUM_SLOTS):
            if s == 2:
                env.check(map_entry(dut, s) & 1 == 0, f"slot {s} marked a member after a plain job")
            else:
                env.check(map_entry(dut, s) == expected[s],
                          f"slot {s} membership {map_entry(dut, s):#x}, expected {expected[s]:#x}")
        cmd = env.cmds[-1][1] if env.cmds else 0
        env.check((cmd >> P["CMD_KIND_LSB"] & 3) == 0 and (cmd >> P["CMD_TAG_LSB"] & 0xFF) == tag
                  and (cmd >> P["CMD_SLOT_LSB"] & 7) == slot and (cmd >> P["CMD_IN_ORDER_LSB"] & 1) == tag & 1
                  and (cmd >> P["CMD_HOLD_LSB"] & 1) == 1, f"job answer {cmd:#x} for tag {tag:#x}")

    # held, then recovered under a new tag: the slot keeps its membership
    await env.record(0x32, ST_FAILED, passes=3, iters=20, unsat=9, held=1, slot=5)
    await env.cycles(2)
    await env.expect_write(RECOVER, 0x32 | 0x40 << 8, True, "RECOVER of the member")
    await env.cycles(4)
    env.check(map_entry(dut, 5) == expected[5], f"slot 5 membership {map_entry(dut, 5):#x} after RECOVER")
    await env.record(0x40, ST_GOOD, passes=1, iters=3, slot=5)
    env.check(map_entry(dut, 5) == expected[5], "slot 5 membership after the recovery job's record")

    # a new job in the slot replaces it, an unknown tag does not
    await env.lookup(0x77, 0)
    env.check(map_entry(dut, 0) == expected[0], "slot 0 membership changed by an unknown tag")
    await env.expect_write(JOB_PUSH, job(0x50, member=1, index=1, group=0x100), True, "push of tag 0x50")
    await env.record(0x30, ST_GOOD, passes=1, iters=2, slot=0)
    await env.lookup(0x50, 0)
    env.check(map_entry(dut, 0) == membership(1, 0x100, 1), f"slot 0 membership {map_entry(dut, 0):#x} for tag 0x50")

    await env.reset()
    env.check(int(dut.reg_member_map.value) == 0, "membership map after reset")
    env.finish()


@cocotb.test()
async def test_first_access_after_reset(dut):
    """Commands whose setup phase is before the edge that leaves reset end with PSLVERR and send nothing."""
    env = await start(dut)
    env.contexts[2] = rebuild_context()
    await env.set_contexts()
    for addr, data in ((OEC_OPEN, oec_open(0x12, 4, 2, 0)), (OEC_REBUILD, oec_rebuild(0x42, 2, 3)),
                       (ENC_GROUP, enc_group(4, 2, 1))):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = 1
        dut.paddr.value = addr
        dut.pwdata.value = data
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.rst_n.value = 1
        dut.penable.value = 1
        slverr, waits = await env.end_access()
        env.check(waits == 1, f"access to {addr:#x} after reset: {waits} wait states, expected 1")
        env.check(slverr == 1, f"access to {addr:#x} in the first cycle after reset: PSLVERR {slverr}")
        await env.cycles(2)
        env.expect_no_pulse(None, f"access to {addr:#x} in the first cycle after reset")
    await env.expect(ENC_GROUP, 0, "ENC_GROUP after a write in the first cycle after reset")
    await env.expect(OEC_STATUS, 0, "OEC_STATUS after a rebuild in the first cycle after reset")
    # the first access after that completes normally
    setup = await env.expect_write(OEC_REBUILD, oec_rebuild(0x42, 2, 3), True, "rebuild after reset")
    env.expect_pulse("rbc", setup, rbc_data(0x42, 2, 3), "rebuild after reset")
    env.finish()


@cocotb.test()
async def test_setup_while_not_ready(dut):
    """An access whose setup phase is in the first cycle after reset, while PREADY is still low, is decided
    and completes normally."""
    env = await start(dut)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = ENC_GROUP
    dut.pwdata.value = enc_group(4, 2, 1)
    await ReadOnly()
    env.check(int(dut.pready.value) == 0, "PREADY high in the first cycle after reset")
    await RisingEdge(dut.clk)
    setup = env.edge()
    dut.penable.value = 1
    slverr, waits = await env.end_access()
    env.check(waits == 0 and slverr == 0,
              f"ENC_GROUP set up in the first cycle after reset: {waits} wait states, PSLVERR {slverr}")
    await env.cycles(2)
    env.expect_pulse("enc", setup + 1, egr(4, 2, 1), "ENC_GROUP set up in the first cycle after reset")
    await env.expect(ENC_GROUP, enc_group(4, 2, 1), "ENC_GROUP after a write set up in the first cycle after reset")
    env.finish()


class CommandModel:
    """Acceptance rules of the interface specification for OEC_OPEN, OEC_REBUILD, ABORT and JOB_PUSH, with
    the rebuild in progress and the tags in use, for a test that pushes no more jobs than the queue holds and
    binds none of them."""

    def __init__(self, contexts):
        self.contexts = contexts
        self.rebuild = None
        self.last_tag = 0
        self.oec_busy = 0
        self.oec_ctx = 0
        self.queued = set()
        self.irq = 0
        self.counts = {ST_RECOVERED: 0, ST_RECOVERY_MISMATCH: 0, ST_ABORTED: 0}

    def busy(self):
        return self.rebuild is not None or self.oec_busy

    def open_rejected(self, value):
        group, g, e, context = value & 0x7FFF, value >> 16 & 0x3F, value >> 24 & 3, value >> 28 & 3
        rebuilding = (self.rebuild is not None and self.rebuild["ctx"] == context) or \
            (self.oec_busy and self.oec_ctx == context)
        taken = any(c.opened and c.group == group for i, c in enumerate(self.contexts) if i != context)
        return rebuilding or taken or g == 0 or e not in (1, 2) or g + e > 64

    def rebuild_rejected(self, value):
        tag, context, a, b, two = value & 0xFF, value >> 8 & 3, value >> 16 & 0x3F, value >> 24 & 0x3F, value >> 31
        c = self.contexts[context]
        size = c.g + c.e
        if self.busy() or not c.opened or c.broken or c.collecting:
            return True
        if a >= c.g or c.bitmap >> a & 1:
            return True
        if two:
            if b == a or b >= size or c.bitmap >> b & 1 or c.e != 2 or c.count != size - 2:
                return True
        elif c.count != size - 1:
            return True
        return tag in self.queued

    def push_rejected(self, tag):
        return tag in self.queued or (self.rebuild is not None and self.rebuild["tag"] == tag)


def random_context(rng):
    g = rng.choice([1, 2, 3, 8, 16, 22, 61, 62, 63])
    e = rng.choice([1, 2]) if g < 63 else 1
    size = g + e
    missing = rng.sample(range(size), rng.choice([1, 1, 2]) if e == 2 else 1)
    bitmap = sum(1 << i for i in range(size) if i not in missing)
    count = size - len(missing) + rng.choice([0, 0, 0, 0, 0, -1, 1])
    return Context(opened=int(rng.random() < 0.85), group=rng.choice([3, 5, 0x7FFF, rng.getrandbits(15)]), g=g, e=e,
                   count=max(count, 0), broken=int(rng.random() < 0.1), drop=int(rng.random() < 0.2),
                   frozen=int(rng.random() < 0.1), collecting=int(rng.random() < 0.1), bitmap=bitmap)


def random_rebuild(rng, contexts, tags):
    context = rng.randrange(4)
    c = contexts[context]
    missing = [i for i in range(c.g + c.e) if not c.bitmap >> i & 1] or [0]
    a = rng.choice(missing) if rng.random() < 0.8 else rng.randrange(64)
    b = rng.choice(missing) if rng.random() < 0.8 else rng.randrange(64)
    if rng.random() < 0.5 and len(missing) == 2:
        a, b = missing if rng.random() < 0.5 else missing[::-1]
    tag = rng.choice(tags)
    return oec_rebuild(tag, context, a, b if rng.random() < 0.5 else None)


@cocotb.test()
async def test_random_commands(dut):
    """Random opens, rebuilds, ABORTs, pushes, records and context states against the specification's rules."""
    seed = int(os.environ.get("RANDOM_SEED", cocotb.RANDOM_SEED))
    rng = random.Random(seed)
    env = await start(dut)
    for i in range(4):
        env.contexts[i] = random_context(rng)
    await env.set_contexts()
    model = CommandModel(env.contexts)
    tags = [0x10, 0x11, 0x42, 0x43, 0x80, 0xFF]
    pushed_tags = [0x10, 0x42, 0x90]
    statuses = [ST_RECOVERED, ST_RECOVERY_MISMATCH, ST_ABORTED]
    seen = {name: 0 for name in ("rebuild", "rebuild rejected", "open", "open rejected", "kill", "abort unknown",
                                 "push rejected")}

    for step in range(1500):
        what = rng.random()
        if what < 0.12:
            context = rng.randrange(4)
            env.contexts[context] = random_context(rng)
            await env.set_contexts()
        elif what < 0.30:
            value = oec_rebuild(0, 0, 0) | random_rebuild(rng, env.contexts, tags)
            rejected = model.rebuild_rejected(value)
            setup = await env.expect_write(OEC_REBUILD, value, not rejected, f"step {step} OEC_REBUILD {value:#x}")
            seen["rebuild rejected" if rejected else "rebuild"] += 1
            if rejected:
                env.expect_no_pulse("rbc", f"step {step} rejected rebuild")
            else:
                tag, context, a, b, two = value & 0xFF, value >> 8 & 3, value >> 16 & 0x3F, value >> 24 & 0x3F, \
                    value >> 31
                env.expect_pulse("rbc", setup, rbc_data(tag, context, a, b if two else None), f"step {step}")
                model.rebuild = {"tag": tag, "ctx": context, "killed": False}
                model.last_tag = tag
                # mt_oec is busy from the edge after the command
                model.oec_busy, model.oec_ctx = 1, context
                await env.set_busy(1, context)
        elif what < 0.45:
            group = rng.choice([3, 5, 0x7FFF, rng.getrandbits(15)])
            value = oec_open(group, rng.choice([0, 1, 4, 22, 62, 63]), rng.randrange(4), rng.randrange(4))
            rejected = model.open_rejected(value)
            setup = await env.expect_write(OEC_OPEN, value, not rejected, f"step {step} OEC_OPEN {value:#x}")
            seen["open rejected" if rejected else "open"] += 1
            if rejected:
                env.expect_no_pulse("open", f"step {step} rejected open")
            else:
                env.expect_pulse("open", setup, open_data(value & 0x7FFF, value >> 16 & 0x3F, value >> 24 & 3,
                                                          value >> 28 & 3), f"step {step}")
        elif what < 0.62:
            tag = model.rebuild["tag"] if model.rebuild and rng.random() < 0.7 else \
                rng.choice([t for t in tags + [0x20, 0x21] if t not in model.queued])
            setup = await env.expect_write(ABORT, tag, True, f"step {step} ABORT {tag:#x}")
            if model.rebuild and model.rebuild["tag"] == tag and not model.rebuild["killed"]:
                env.expect_pulse("kill", setup + 1, tag, f"step {step} first ABORT")
                model.rebuild["killed"] = True
                seen["kill"] += 1
            else:
                env.expect_no_pulse("kill", f"step {step} ABORT")
                model.irq |= IRQ_ABORT_UNKNOWN
                seen["abort unknown"] += 1
        elif what < 0.70:
            tag = rng.choice(pushed_tags + [model.rebuild["tag"]] if model.rebuild else pushed_tags)
            if len(model.queued) < 8 or tag in model.queued:
                rejected = model.push_rejected(tag)
                await env.expect_write(JOB_PUSH, job(tag), not rejected, f"step {step} push of {tag:#x}")
                if rejected:
                    model.irq |= IRQ_JOB_REJECT
                    seen["push rejected"] += 1
                else:
                    model.queued.add(tag)
        elif what < 0.85:
            if model.rebuild and rng.random() < 0.8:
                tag = model.rebuild["tag"]
                status = ST_ABORTED if model.rebuild["killed"] else rng.choice(statuses[:2])
                model.rebuild = None
                if rng.random() < 0.5:
                    model.oec_busy = 0
                    await env.set_busy(0)
            else:
                tag, status = rng.choice([0x20, 0x21]), rng.choice(statuses)
            await env.record(tag, status)
            model.counts[status] += 1
            model.irq |= IRQ_RECORD
            await env.write(REC_POP, 0)
        elif what < 0.93:
            if model.rebuild is None and model.oec_busy:
                model.oec_busy = 0
                await env.set_busy(0)
        else:
            status = model.last_tag << 8 | model.oec_ctx << 4 | 1 if model.busy() else 0
            if model.rebuild is not None:
                status = model.rebuild["tag"] << 8 | model.rebuild["ctx"] << 4 | 1
            await env.expect(OEC_STATUS, status, f"step {step} OEC_STATUS")
        env.expect_no_pulse(None, f"step {step}")
        rdata, _ = await env.read(IRQ_STATUS)
        env.check(rdata == model.irq, f"step {step}: IRQ_STATUS {rdata:#x}, expected {model.irq:#x}")
        if rdata:
            await env.write(IRQ_STATUS, 0xFF)
        model.irq = 0
        if env.errors:
            break

    await env.expect(COUNTERS + 4 * RECOVERED, model.counts[ST_RECOVERED], "RECOVERED")
    await env.expect(COUNTERS + 4 * RECOVERY_MISMATCH, model.counts[ST_RECOVERY_MISMATCH], "RECOVERY_MISMATCH")
    await env.expect(COUNTERS + 4 * ABORTED, model.counts[ST_ABORTED], "ABORTED")
    dut._log.info(f"seed {seed}: {seen}")
    # a draw that never reaches a case tests nothing of it
    for name, count in seen.items():
        env.check(count >= 3, f"only {count} cases of '{name}' in 1500 steps")
    env.finish()


def command(cmd):
    """Kind, tag, slot, hold and code of a command on the tag bookkeeping's stream."""
    return (cmd >> P["CMD_KIND_LSB"] & 3, cmd >> P["CMD_TAG_LSB"] & 0xFF, cmd >> P["CMD_SLOT_LSB"] & 7,
            cmd >> P["CMD_HOLD_LSB"] & 1, cmd >> P["CMD_CODE_LSB"] & 1)


CMD_JOB, CMD_UNKNOWN, CMD_ABORT = 0, 1, 2
JOB_PUSH_B = 0x130


@cocotb.test()
async def test_bind_at_start_beat(dut):
    """Start beats bind when mt_sbuf takes them, before any slot: SECTORS, UNKNOWN and UNKNOWN_TAG follow at once,
    a late push waits for a later sector, and the slot lookups are answered in the order of the start beats."""
    env = await start(dut)
    await env.expect_write(JOB_PUSH, job(0x31, in_order=1, hold=1), True, "push of tag 0x31")
    await env.start_beat(0x31)
    await env.start_beat(0x32)
    await env.cycles(2)
    await env.expect(COUNTERS + 4 * SECTORS, 1, "SECTORS after two start beats without a slot")
    await env.expect(COUNTERS + 4 * UNKNOWN, 1, "UNKNOWN after two start beats without a slot")
    await env.expect(IRQ_STATUS, IRQ_UNKNOWN_TAG, "IRQ_STATUS after an unknown start beat")
    await env.write(IRQ_STATUS, 0xFF)

    await env.expect_write(JOB_PUSH, job(0x31), False, "push of a tag bound to a waiting start beat")
    await env.write(IRQ_STATUS, 0xFF)
    await env.expect_write(JOB_PUSH_B, job(0x32, hold=1), True, "push after the unknown start beat of its tag")
    env.check(not env.cmds, f"commands {env.cmds} before any slot lookup")

    await env.lookup(0x31, 2, bind=False)
    await env.lookup(0x32, 4, bind=False)
    answers = [command(c) for _, c in env.cmds]
    env.check(answers == [(CMD_JOB, 0x31, 2, 1, 0), (CMD_UNKNOWN, 0x32, 4, 0, 0)],
              f"slot lookups answered {answers}, expected the job of 0x31 and an unknown 0x32")

    # the late job stays queued for the next sector of its tag
    env.cmds.clear()
    await env.lookup(0x32, 5)
    answers = [command(c) for _, c in env.cmds]
    env.check(answers == [(CMD_JOB, 0x32, 5, 1, 1)], f"next sector of 0x32 answered {answers}")
    await env.expect(COUNTERS + 4 * SECTORS, 2, "SECTORS after the next sector of 0x32")
    await env.expect(COUNTERS + 4 * UNKNOWN, 1, "UNKNOWN after the next sector of 0x32")
    await env.expect(IRQ_STATUS, 0, "IRQ_STATUS after the next sector of 0x32")
    env.finish()


@cocotb.test()
async def test_abort_waiting_sector(dut):
    """ABORT of a tag bound to a start beat that has no slot yet: the lookup answers the job and the abort of its
    slot follows, a second ABORT sets ABORT_UNKNOWN only, and the tag is free once the record has left."""
    env = await start(dut)
    await env.expect_write(JOB_PUSH_B, job(0x44), True, "push of tag 0x44")
    await env.start_beat(0x44)
    await env.cycles(2)
    await env.expect(COUNTERS + 4 * SECTORS, 1, "SECTORS after the start beat")

    await env.expect_write(ABORT, 0x44, True, "ABORT of the waiting sector")
    await env.cycles(4)
    await env.expect(IRQ_STATUS, 0, "IRQ_STATUS after the ABORT of the waiting sector")
    env.check(not env.cmds and not env.qabs, f"ABORT before the slot sent {env.cmds} {env.qabs}")
    await env.expect_write(ABORT, 0x44, True, "second ABORT")
    await env.cycles(2)
    await env.expect(IRQ_STATUS, IRQ_ABORT_UNKNOWN, "IRQ_STATUS after the second ABORT")
    await env.write(IRQ_STATUS, 0xFF)
    await env.expect_write(JOB_PUSH, job(0x44), False, "push of the aborted, still bound tag")
    await env.write(IRQ_STATUS, 0xFF)

    await env.lookup(0x44, 3, bind=False)
    await env.cycles(2)
    answers = [(edge, command(c)) for edge, c in env.cmds]
    env.check([a for _, a in answers] == [(CMD_JOB, 0x44, 3, 0, 1), (CMD_ABORT, 0x44, 0, 0, 0)],
              f"slot lookup of the aborted sector answered {answers}, expected its job then its abort")
    env.check(len(answers) != 2 or answers[1][0] > answers[0][0], f"abort ahead of the job in {answers}")
    env.check(not env.qabs, f"slotless abort {env.qabs} of a bound sector")

    await env.expect_write(ABORT, 0x44, True, "ABORT after the kill")
    await env.cycles(2)
    await env.expect(IRQ_STATUS, IRQ_ABORT_UNKNOWN, "IRQ_STATUS after an ABORT of the killed sector")
    await env.write(IRQ_STATUS, 0xFF)
    await env.expect_write(JOB_PUSH, job(0x44), False, "push before the aborted packet has left")
    await env.write(IRQ_STATUS, 0xFF)

    await env.record(0x44, ST_ABORTED, slot=3)
    await env.cycles(2)
    await env.expect(COUNTERS + 4 * SECTORS, 1, "SECTORS after the aborted sector")
    await env.expect(COUNTERS + 4 * ABORTED, 1, "ABORTED after the aborted sector")
    await env.expect_write(JOB_PUSH, job(0x44), True, "push after the aborted packet has left")
    env.finish()


QUEUE_DEPTH = 16
# the output holds at most this many status-only packets of jobs aborted in the queue
QAB_HELD_MAX = 7


async def queued_jobs(env, what):
    rdata, slverr = await env.read(STATUS)
    env.check(not slverr, f"{what}: STATUS read with PSLVERR")
    return rdata & 0x1F


async def push_until_full(env, tags, what):
    """Pushes fresh tags until one is rejected; each push must be accepted exactly when STATUS read just before
    shows fewer than 16 jobs, and then raise STATUS by one. Returns the number accepted."""
    accepted = 0
    for tag in tags:
        before = await queued_jobs(env, what)
        slverr, _ = await env.write(JOB_PUSH, job(tag))
        irq, _ = await env.read(IRQ_STATUS)
        after = await queued_jobs(env, what)
        rejected = bool(irq & IRQ_JOB_REJECT)
        if before < QUEUE_DEPTH:
            env.check(not slverr and not rejected and after == before + 1,
                      f"{what}: push of {tag:#x} with STATUS {before}: PSLVERR {slverr}, JOB_REJECT {int(rejected)}, "
                      f"STATUS {after} after it, expected acceptance and {before + 1}")
        else:
            env.check(slverr and rejected and after == QUEUE_DEPTH,
                      f"{what}: push of {tag:#x} with STATUS {before}: PSLVERR {slverr}, JOB_REJECT {int(rejected)}, "
                      f"STATUS {after} after it, expected rejection and 16")
        if irq:
            await env.write(IRQ_STATUS, 0xFF)
        if slverr or before >= QUEUE_DEPTH:
            return accepted
        accepted += 1
    env.error(f"{what}: no push rejected after {accepted} pushes")
    return accepted


async def drain_queued_aborts(env, tags, what):
    """Lets the output take every status-only packet and checks that each aborted tag left exactly once."""
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.reg_qab_stop.value = 0
    for _ in range(20 * len(tags) + 20):
        await RisingEdge(dut.clk)
        if len(env.qabs) >= len(tags):
            break
    await env.cycles(8)
    left = sorted(tag for _, tag in env.qabs)
    env.check(left == sorted(tags), f"{what}: status-only packets of {[hex(t) for t in left]}, "
              f"expected one each of {[hex(t) for t in sorted(tags)]}")
    env.qabs.clear()


@cocotb.test()
async def test_status_counts_kept_places(dut):
    """Jobs aborted in the queue while the output takes none of their packets: STATUS counts the places that
    they keep, a push is rejected as to a full queue exactly when STATUS shows 16, and once the packets have
    left STATUS counts the live jobs only."""
    env = await start(dut)
    await RisingEdge(dut.clk)
    dut.reg_qab_stop.value = 1
    rng = random.Random(cocotb.RANDOM_SEED)
    tags = rng.sample(range(256), 64)
    queue, fresh = tags[:QUEUE_DEPTH], iter(tags[QUEUE_DEPTH:])

    for count, tag in enumerate(queue):
        await env.expect_write(JOB_PUSH, job(tag), True, f"push {count + 1} into the empty queue")
    env.check(await queued_jobs(env, "full queue") == QUEUE_DEPTH, "STATUS of the full queue is not 16")
    await push_until_full(env, fresh, "full queue")

    # the first 12 in push order
    aborted = queue[:12]
    for tag in aborted:
        await env.expect_write(ABORT, tag, True, f"ABORT of queued tag {tag:#x}")
    await env.cycles(8)
    irq, _ = await env.read(IRQ_STATUS)
    env.check(irq == 0, f"IRQ_STATUS {irq:#x} after ABORTs of queued jobs")
    live = QUEUE_DEPTH - len(aborted)
    status = await queued_jobs(env, "after the ABORTs")
    kept = status - live
    env.check(len(aborted) - QAB_HELD_MAX <= kept <= len(aborted),
              f"STATUS {status} after {len(aborted)} ABORTs of queued jobs with none of their packets taken, "
              f"expected {live} live jobs and between {len(aborted) - QAB_HELD_MAX} and {len(aborted)} kept places")
    live += await push_until_full(env, fresh, "queue with kept places")

    await drain_queued_aborts(env, aborted, "after the output takes the packets")
    status = await queued_jobs(env, "after the packets left")
    env.check(status == live, f"STATUS {status} after every status-only packet left, expected the {live} live jobs")
    live += await push_until_full(env, fresh, "queue after the packets left")
    env.check(live == QUEUE_DEPTH, f"{live} live jobs when the push was rejected, expected 16")
    env.finish()


@cocotb.test()
async def test_queued_abort_retry_holds(dut):
    """ABORTs of a full queue in back-to-back accesses, from the last pushed job to the first, while the output
    stops the status-only packets: the channel into the slotless path keeps its valid and its data from the
    first cycle of a retry until the transfer, and every aborted tag leaves once."""
    env = await start(dut)
    rng = random.Random(cocotb.RANDOM_SEED)
    channel = dut.u_tags.u_qab_eb
    seen = {"retry cycles": 0, "ABORTs in a retry": 0}

    async def watch():
        held = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                held = None
                continue
            valid, stop, data = int(channel.in_valid.value), int(channel.in_stop.value), int(channel.in_data.value)
            if held is not None:
                env.check(valid, f"edge {env.edge()}: queued-abort channel dropped valid during a retry")
                env.check(not valid or data == held,
                          f"edge {env.edge()}: queued-abort channel changed its data from {held:#x} to {data:#x} "
                          f"during a retry")
            held = data if valid and stop else None
            if valid and stop:
                seen["retry cycles"] += 1
                if (int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value)
                        and int(dut.pready.value) and int(dut.paddr.value) == ABORT):
                    seen["ABORTs in a retry"] += 1

    async def stop_pattern(chance):
        while True:
            await RisingEdge(dut.clk)
            dut.reg_qab_stop.value = int(rng.random() < chance)

    cocotb.start_soon(watch())
    tags = rng.sample(range(256), 4 * QUEUE_DEPTH)
    for number in range(4):
        queue = tags[number * QUEUE_DEPTH:(number + 1) * QUEUE_DEPTH]
        for tag in queue:
            await env.expect_write(JOB_PUSH, job(tag), True, f"round {number}: push of {tag:#x}")
        # the stop held high in the first round, then random
        await RisingEdge(dut.clk)
        dut.reg_qab_stop.value = 1
        pattern = cocotb.start_soon(stop_pattern(0.85)) if number else None
        before = seen["ABORTs in a retry"]
        slverrs = await env.write_burst([(ABORT, tag) for tag in reversed(queue)])
        env.check(not any(slverrs), f"round {number}: ABORTs of queued tags with PSLVERR {slverrs}")
        if pattern:
            pattern.cancel()
        if number == 0:
            env.check(seen["ABORTs in a retry"] - before >= 8,
                      f"round 0: only {seen['ABORTs in a retry'] - before} ABORTs met a retry")
        await drain_queued_aborts(env, queue, f"round {number}")
        status = await queued_jobs(env, f"round {number}")
        env.check(status == 0, f"round {number}: STATUS {status} after every aborted packet left, expected 0")
        irq, _ = await env.read(IRQ_STATUS)
        env.check(irq == 0, f"round {number}: IRQ_STATUS {irq:#x} after ABORTs of queued jobs")
        if env.errors:
            break
    dut._log.info(f"seed {cocotb.RANDOM_SEED}: {seen}")
    env.check(seen["ABORTs in a retry"] >= 2 * QUEUE_DEPTH,
              f"only {seen['ABORTs in a retry']} ABORTs met a retry of the queued-abort channel")
    env.finish()
