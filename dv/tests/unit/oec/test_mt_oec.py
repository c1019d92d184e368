import random
import re
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

import oec_ref as ref
from mtmodel import oec as oec_model

ROOT = Path(__file__).resolve().parents[4]
CLOCK_PS = 2084


def read_params(path):
    """Integer localparams of the channel layout header."""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?([A-Z_][A-Z0-9_]*)\s*=\s*([^;']+);")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            try:
                values[match.group(1)] = eval(match.group(2), {}, dict(values))
            except (NameError, SyntaxError):
                pass
    return values


P = read_params(ROOT / "rtl" / "include" / "mt_params.vh")
CONTEXTS = P["OEC_CONTEXTS"]
CST_W = P["CST_W"]
BEATS = P["OEC_WORDS"]
RECOVERED = 5
RECOVERY_MISMATCH = 6
ABORTED = 3
CODE_A, CODE_B = 0, 1

# latency budget of the unit: 600 cycles to m_axis, less the output unit's share
LATENCY_BUDGET = 590

assert BEATS == ref.BEATS


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def col_word(data, first, last, cut, group, index, code=0):
    return (data | first << P["COL_FIRST_LSB"] | last << P["COL_LAST_LSB"] | cut << P["COL_CUT_LSB"]
            | group << P["COL_GROUP_LSB"] | index << P["COL_INDEX_LSB"] | code << P["COL_CODE_LSB"])


class Context:
    """The bench's own view of a context, from the interface rules."""

    def __init__(self):
        self.open = False
        self.group = 0
        self.size_g = 0
        self.size_e = 0
        self.code = 0
        self.members = {}
        self.broken = False
        self.not_collected = False

    def bitmap(self):
        return sum(1 << index for index in self.members)


class Packet:
    def __init__(self, group, index, payload, cut_at=None, code=0):
        self.group = group
        self.index = index
        self.payload = payload
        self.cut_at = cut_at
        self.code = code
        self.first_cycle = None
        self.done_cycle = None


class Rebuild:
    def __init__(self, ctx, index_a, index_b, tag, expected, status):
        self.ctx = ctx
        self.index_a = index_a
        self.index_b = index_b
        self.tag = tag
        self.expected = expected
        self.status = status
        self.accepted_cycle = None
        self.rejected = False
        self.kill_cycle = None
        self.completion = None
        self.completion_code = None
        self.code = None
        self.completion_cycle = None
        self.first_valid_cycle = None
        self.beats = []
        self.last_cycle = None
        self.done = False
        self.force = False

    def data(self):
        value = self.tag << P["RBC_TAG_LSB"] | self.ctx << P["RBC_CTX_LSB"] | self.index_a << P["RBC_A_LSB"]
        if self.index_b is not None:
            value |= self.index_b << P["RBC_B_LSB"] | 1 << P["RBC_TWO_LSB"]
        return value


class OecBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.errors = []
        self.driven = {}
        self.reset_left = 0

        self.col_gap = 0.1
        self.rcp_stop_rate = 0.3
        self.rbt_stop_rate = 0.3
        self.rcp_hold = False
        self.rbt_hold = False
        self.kill_at_hand = None
        self.tracking = False

        self.contexts = [Context() for _ in range(CONTEXTS)]
        self._clear_state()

    def _clear_state(self):
        self.col_beats = deque()
        self.col_current = None
        self.col_valid = 0
        self.pulses = {}
        self.requests = deque()
        self.current = None
        self.rdone_cycle = None
        self.taking_beats = False
        self.sampled = [dict(open=0, group=0, g=0, e=0, count=0, broken=0, drop=0, frozen=0, collecting=0,
                             bitmap=0, code=0) for _ in range(CONTEXTS)]
        self.busy = 0
        self.member_drops = 0
        self.group_breaks = 0
        self.rcp_stop_now = 0
        self.rbt_stop_now = 0
        self.finished = []
        self.open_requests = deque()
        self.open_pending = [None] * CONTEXTS
        self.tracked = [{} for _ in range(CONTEXTS)]
        self.tracked_bitmap = [0] * CONTEXTS
        self.recent = deque()

    def put(self, handle, value):
        key = id(handle)
        if self.driven.get(key) != value:
            handle.value = value
            self.driven[key] = value

    def start(self):
        dut = self.dut
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for name in ("out_col_valid", "out_col_data", "reg_open_valid", "reg_open_data", "reg_rbc_valid",
                     "reg_rbc_data", "reg_rkill_valid", "reg_rkill_tag", "out_rdone", "oec_rcp_stop",
                     "oec_rbt_stop"):
            getattr(dut, name).value = 0
        self.reset_left = 3
        cocotb.start_soon(self._run())

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # stimulus

    def send(self, packet, gap=None):
        """Queue a member packet's collection beats, as the output unit sends them."""
        words = ref.beats(packet.payload)
        count = len(words) if packet.cut_at is None else packet.cut_at + 1
        for number in range(count):
            cut = int(packet.cut_at == number)
            last = int(number == count - 1)
            self.col_beats.append((packet, number, col_word(words[number], int(number == 0), last, cut,
                                                            packet.group, packet.index, packet.code)))
        return packet

    def pulse(self, name, value=1):
        self.pulses[name] = value

    def open(self, ctx, group, size_g, size_e, code=0):
        self.pulse("open", group << P["OPN_GROUP_LSB"] | size_g << P["OPN_G_LSB"] | size_e << P["OPN_E_LSB"]
                   | ctx << P["OPN_CTX_LSB"] | code << P["OPN_CODE_LSB"])
        context = self.contexts[ctx]
        context.open = True
        context.group = group
        context.size_g = size_g
        context.size_e = size_e
        context.code = code
        context.members = {}
        context.broken = False
        context.not_collected = False

    def request(self, rebuild):
        self.requests.append(rebuild)
        return rebuild

    def request_open(self, ctx, group, size_g, size_e, accepted):
        """An open through the stand-in for mt_reg, which calls accepted() if it takes it."""
        self.open_requests.append((ctx, group, size_g, size_e, accepted))

    def kill(self, tag):
        self.pulse("kill", tag)

    async def step(self, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=20000, text="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {text}")

    async def col_idle(self):
        await self.until(lambda: not self.col_beats and self.col_current is None, 100000, "collection beats")
        await self.step(10)

    async def rebuild_done(self, rebuild):
        await self.until(lambda: rebuild.done or rebuild.rejected, 20000, f"rebuild of tag {rebuild.tag}")

    async def reset(self, cycles=3):
        self.reset_left = cycles
        self.contexts = [Context() for _ in range(CONTEXTS)]
        await self.step(cycles + 2)

    # mt_reg stand-in: decide a rebuild on the state before the edge, as the interface states

    def accepts(self, rebuild):
        state = self.sampled[rebuild.ctx]
        bitmap = state["bitmap"]
        members = state["g"] + state["e"]
        ok = state["open"] and not state["broken"] and not state["collecting"] and not self.busy
        ok = ok and self.current is None and rebuild.index_a < state["g"] and not bitmap >> rebuild.index_a & 1
        if rebuild.index_b is None:
            ok = ok and state["count"] == members - 1
        else:
            ok = ok and rebuild.index_b != rebuild.index_a and rebuild.index_b < members
            ok = ok and not bitmap >> rebuild.index_b & 1 and state["e"] == 2 and state["count"] == members - 2
        return bool(ok)

    def _expect(self, rebuild):
        """Payload and status of a rebuild from the members the bench saw collected."""
        members = self.tracked[rebuild.ctx]
        rebuild.expected = ref.solve(members, rebuild.index_a, rebuild.index_b)
        rebuild.status = RECOVERED
        if rebuild.index_b is None and self.sampled[rebuild.ctx]["e"] == 2 and not ref.check_passes(
                members, rebuild.index_a):
            rebuild.status = RECOVERY_MISMATCH

    def _track(self):
        """Credit every bit that a context sets to the packet whose last beat has just left."""
        while self.recent and self.recent[0][0] < self.cycle - 16:
            self.recent.popleft()
        for ctx in range(CONTEXTS):
            bitmap = self.sampled[ctx]["bitmap"]
            if self.open_pending[ctx] is not None:
                if self.cycle > self.open_pending[ctx]:
                    self.tracked[ctx] = {}
                    self.tracked_bitmap[ctx] = bitmap
                    self.open_pending[ctx] = None
                continue
            rising = bitmap & ~self.tracked_bitmap[ctx]
            if self.tracked_bitmap[ctx] & ~bitmap:
                self.error(f"context {ctx} lost bits {self.tracked_bitmap[ctx] & ~bitmap:#x} without an open")
            for index in range(64):
                if rising >> index & 1:
                    found = [packet for _, packet in self.recent if packet.index == index and packet.cut_at is None
                             and packet.group == self.sampled[ctx]["group"]]
                    if not found:
                        self.error(f"context {ctx} set bit {index} with no packet of its group just ended")
                    else:
                        self.tracked[ctx][index] = found[-1].payload
            self.tracked_bitmap[ctx] = bitmap

    # per-cycle drive and sample

    def _drive(self):
        dut = self.dut
        rng = self.rng

        if self.col_current is None and self.col_beats and rng.random() >= self.col_gap:
            self.col_current = self.col_beats.popleft()
        self.put(dut.out_col_valid, int(self.col_current is not None))
        if self.col_current is not None:
            self.put(dut.out_col_data, self.col_current[2])

        if self.open_requests and "open" not in self.pulses:
            ctx, group, size_g, size_e, accepted = self.open_requests.popleft()
            rebuilding = self.current is not None and self.current.ctx == ctx
            taken = any(self.sampled[c]["open"] and self.sampled[c]["group"] == group
                        for c in range(CONTEXTS) if c != ctx)
            if not rebuilding and not taken:
                self.open(ctx, group, size_g, size_e)
                self.open_pending[ctx] = self.cycle
                accepted()
        open_data = self.pulses.pop("open", None)
        self.put(dut.reg_open_valid, int(open_data is not None))
        self.put(dut.reg_open_data, open_data or 0)

        kill_tag = self.pulses.pop("kill", None)
        self.put(dut.reg_rkill_valid, int(kill_tag is not None))
        self.put(dut.reg_rkill_tag, kill_tag or 0)
        if kill_tag is not None and self.current is not None and self.current.tag == kill_tag:
            self.current.kill_cycle = self.cycle

        rbc_valid = 0
        if self.requests:
            rebuild = self.requests.popleft()
            if rebuild.force or self.accepts(rebuild):
                rbc_valid = 1
                rebuild.accepted_cycle = self.cycle
                rebuild.code = self.contexts[rebuild.ctx].code
                self.current = rebuild
                if rebuild.expected is None:
                    self._expect(rebuild)
                self.put(dut.reg_rbc_data, rebuild.data())
            else:
                rebuild.rejected = True
        self.put(dut.reg_rbc_valid, rbc_valid)

        self.put(dut.out_rdone, int(self.rdone_cycle == self.cycle))
        if self.rdone_cycle == self.cycle:
            self.rdone_cycle = None
            self.current.done_pending = True

        self.rcp_stop_now = int(self.rcp_hold or rng.random() < self.rcp_stop_rate)
        self.put(dut.oec_rcp_stop, self.rcp_stop_now)
        self.rbt_stop_now = int(self.rbt_hold or not self.taking_beats or rng.random() < self.rbt_stop_rate)
        self.put(dut.oec_rbt_stop, self.rbt_stop_now)

    def _sample(self):
        dut = self.dut
        if int(dut.out_col_stop.value):
            self.error("collection stopped")
        if self.col_current is not None:
            packet, number, word = self.col_current
            if number == 0:
                packet.first_cycle = self.cycle
            packet.done_cycle = self.cycle
            if word >> P["COL_LAST_LSB"] & 1:
                self.recent.append((self.cycle, packet))
            self.col_current = None

        state = int(dut.oec_ctx_state.value)
        for ctx in range(CONTEXTS):
            word = field(state, ctx * CST_W, CST_W)
            self.sampled[ctx] = dict(
                open=field(word, P["CST_OPEN_LSB"], 1), group=field(word, P["CST_GROUP_LSB"], 15),
                g=field(word, P["CST_G_LSB"], 6), e=field(word, P["CST_E_LSB"], 2),
                count=field(word, P["CST_COUNT_LSB"], 7), broken=field(word, P["CST_BROKEN_LSB"], 1),
                drop=field(word, P["CST_DROP_LSB"], 1), frozen=field(word, P["CST_FROZEN_LSB"], 1),
                collecting=field(word, P["CST_COLLECTING_LSB"], 1), bitmap=field(word, P["CST_BITMAP_LSB"], 64),
                code=field(word, P["CST_CODE_LSB"], 1))
        self.busy = int(dut.oec_rbd_busy.value)
        if self.tracking:
            self._track()
        self.member_drops += int(dut.oec_member_drop.value)
        self.group_breaks += int(dut.oec_group_broken.value)

        # A kill timed for the cycle in which the engine hands its completion,
        # read from the engine's state one cycle ahead.
        if self.kill_at_hand is not None:
            engine = dut.u_rbd
            state = int(engine.state_q.value)
            if state == 3 and not int(engine.p0_valid_q.value) and not int(engine.r_valid_q.value):
                self.pulse("kill", self.kill_at_hand)
                self.kill_at_hand = None

        rebuild = self.current
        rcp_valid = int(dut.oec_rcp_valid.value)
        rbt_valid = int(dut.oec_rbt_valid.value)
        if rebuild is None:
            if rcp_valid or rbt_valid:
                self.error(f"completion {rcp_valid} or beat {rbt_valid} with no rebuild")
            return
        if rbt_valid and rebuild.first_valid_cycle is None:
            rebuild.first_valid_cycle = self.cycle
            if rebuild.completion is None and not rcp_valid:
                self.error("beat offered before its completion")
        if rcp_valid and not self.rcp_stop_now:
            data = int(dut.oec_rcp_data.value)
            completion = (field(data, P["RCP_TAG_LSB"], 8), field(data, P["RCP_STATUS_LSB"], 3),
                          field(data, P["RCP_STATUS_ONLY_LSB"], 1))
            if rebuild.completion is not None:
                self.error(f"second completion {completion} for tag {rebuild.tag}")
            rebuild.completion = completion
            rebuild.completion_code = field(data, P["RCP_CODE_LSB"], 1)
            rebuild.completion_cycle = self.cycle
            if completion[2]:
                self.rdone_cycle = self.cycle + 1 + self.rng.randrange(3)
            else:
                self.taking_beats = True
        if rbt_valid and not self.rbt_stop_now:
            data = int(dut.oec_rbt_data.value)
            rebuild.beats.append((field(data, 0, 128), field(data, P["RBT_LAST_LSB"], 1)))
            if rebuild.beats[-1][1]:
                rebuild.last_cycle = self.cycle
                self.taking_beats = False
                self.rdone_cycle = self.cycle + 1 + self.rng.randrange(3)
        if getattr(rebuild, "done_pending", False) and not self.busy:
            rebuild.done = True
            self.finished.append(rebuild)
            self.current = None

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.reset_left > 0:
                self.reset_left -= 1
                self.put(dut.rst_n, 0)
                self._clear_state()
                for name in ("out_col_valid", "reg_open_valid", "reg_rbc_valid", "reg_rkill_valid", "out_rdone"):
                    self.put(getattr(dut, name), 0)
                continue
            self.put(dut.rst_n, 1)
            self._drive()
            await ReadOnly()
            self._sample()

    # checks

    def check_contexts(self):
        for ctx, context in enumerate(self.contexts):
            state = self.sampled[ctx]
            expected = dict(open=int(context.open), broken=int(context.broken), drop=int(context.not_collected),
                            collecting=0, frozen=0)
            if context.open:
                expected.update(group=context.group, g=context.size_g, e=context.size_e, count=len(context.members),
                                bitmap=context.bitmap(), code=context.code)
            for key, value in expected.items():
                if state[key] != value:
                    self.error(f"context {ctx} {key} {state[key]:#x}, expected {value:#x}")

    def check_rebuild(self, rebuild):
        """A finished rebuild against its expected payload, status and any kill."""
        name = f"rebuild of tag {rebuild.tag} (context {rebuild.ctx}, a {rebuild.index_a}, b {rebuild.index_b})"
        if not rebuild.done:
            self.error(f"{name} not finished")
            return
        tag, status, status_only = rebuild.completion
        if tag != rebuild.tag:
            self.error(f"{name}: completion tag {tag}")
        if rebuild.completion_code != rebuild.code:
            self.error(f"{name}: completion code {rebuild.completion_code}")
        expected = ref.beats(rebuild.expected)
        if status_only:
            if status != ABORTED or rebuild.beats or rebuild.kill_cycle is None:
                self.error(f"{name}: status-only {status} with {len(rebuild.beats)} beats, kill {rebuild.kill_cycle}")
            return
        if status != rebuild.status:
            self.error(f"{name}: status {status}, expected {rebuild.status}")
            return
        lasts = [number for number, (_, last) in enumerate(rebuild.beats) if last]
        if lasts != [len(rebuild.beats) - 1]:
            self.error(f"{name}: last flags on beats {lasts} of {len(rebuild.beats)}")
            return
        # After a kill the stream ends with a marker unless the real last beat
        # had been read, so only the beats before it are compared.
        whole = rebuild.kill_cycle is None or rebuild.kill_cycle > rebuild.last_cycle
        if whole and len(rebuild.beats) != len(expected):
            self.error(f"{name}: {len(rebuild.beats)} beats")
        compared = rebuild.beats if whole else rebuild.beats[:-1]
        for number, (data, _) in enumerate(compared):
            if data != expected[number]:
                self.error(f"{name}: beat {number} {data:032x}, expected {expected[number]:032x}")
                break

    def finish(self):
        assert not self.errors, "\n".join(self.errors)


def bench(dut):
    tb = OecBench(dut, random.Random(cocotb.RANDOM_SEED))
    tb.start()
    return tb


async def run(tb, body, cycles=400000):
    await with_timeout(body(), cycles * CLOCK_PS, "ps")
    tb.finish()


def collect(tb, ctx, group, members, order=None):
    """Send members {index: payload} and record them in the bench's context."""
    indices = list(members) if order is None else order
    for index in indices:
        tb.send(Packet(group, index, members[index]))
        tb.contexts[ctx].members[index] = members[index]


def expected_rebuild(tb, ctx, index_a, index_b, tag, original=None):
    members = tb.contexts[ctx].members
    payload = ref.solve(members, index_a, index_b)
    if original is not None:
        assert np.array_equal(payload, original)
    status = RECOVERED
    if index_b is None and tb.contexts[ctx].size_e == 2 and not ref.check_passes(members, index_a):
        status = RECOVERY_MISMATCH
    return Rebuild(ctx, index_a, index_b, tag, payload, status)


async def start_rebuild(tb, rebuild):
    tb.request(rebuild)
    await tb.until(lambda: rebuild.accepted_cycle is not None or rebuild.rejected, 100, "decision")
    assert not rebuild.rejected, f"rebuild of tag {rebuild.tag} rejected; {tb.errors[:3]}"
    return rebuild


# tests


@cocotb.test()
async def test_rebuild_kinds(dut):
    """Random groups collected and rebuilt, one and two missing, with backpressure."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        shapes = [(1, 1), (1, 2), (62, 2), (rng.randrange(2, 9), 1), (rng.randrange(2, 9), 2),
                  (rng.randrange(2, 9), 2), (rng.randrange(2, 9), 2)]
        tag = 1
        for number, (size_g, size_e) in enumerate(shapes):
            ctx = number % CONTEXTS
            group = rng.randrange(1 << 15)
            while any(c.open and c.group == group for c in tb.contexts):
                group = rng.randrange(1 << 15)
            payloads = ref.encode_group(rng, size_g, size_e)
            tb.open(ctx, group, size_g, size_e)
            await tb.step(2)
            # one missing data index, or two: data and data, or data and parity
            index_a = rng.randrange(size_g)
            kinds = [None]
            if size_e == 2:
                kinds.append(size_g + rng.randrange(2))
                if size_g > 1:
                    kinds.append(rng.choice([i for i in range(size_g) if i != index_a]))
            index_b = kinds[number % len(kinds)]
            present = {i: p for i, p in enumerate(payloads) if i not in (index_a, index_b)}
            order = list(present)
            rng.shuffle(order)
            tb.col_gap = rng.choice([0.0, 0.2])
            collect(tb, ctx, group, present, order)
            await tb.col_idle()
            tb.check_contexts()
            for pair in ((index_a, index_b), (index_b, index_a)) if index_b is not None and index_b < size_g else (
                    (index_a, index_b),):
                tb.rcp_stop_rate = rng.choice([0.0, 0.5])
                tb.rbt_stop_rate = rng.choice([0.0, 0.3, 0.7])
                rebuild = expected_rebuild(tb, ctx, pair[0], pair[1], tag, payloads[pair[0]])
                tag += 1
                await start_rebuild(tb, rebuild)
                await tb.rebuild_done(rebuild)
                tb.check_rebuild(rebuild)
            tb.check_contexts()

    await run(tb, body)


@cocotb.test()
async def test_latency(dut):
    """First beat offered within the budget with the output idle, the check pass included."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.rcp_stop_rate = 0.0
        tb.rbt_stop_rate = 0.0
        for ctx, (size_g, size_e, two) in enumerate([(3, 2, False), (3, 2, True), (4, 1, False)]):
            payloads = ref.encode_group(rng, size_g, size_e)
            tb.open(ctx, 100 + ctx, size_g, size_e)
            await tb.step(2)
            index_b = size_g if two else None
            collect(tb, ctx, 100 + ctx, {i: p for i, p in enumerate(payloads) if i not in (1, index_b)})
            await tb.col_idle()
            rebuild = await start_rebuild(tb, expected_rebuild(tb, ctx, 1, index_b, 7 + ctx, payloads[1]))
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
            latency = rebuild.first_valid_cycle - rebuild.accepted_cycle
            dut._log.info(f"E={size_e} two={two}: first beat offered {latency} cycles after the accepting edge")
            if latency > LATENCY_BUDGET:
                tb.error(f"first beat after {latency} cycles")

    await run(tb, body)


@cocotb.test()
async def test_mismatch(dut):
    """A member replaced after encoding fails the check with E = 2, and the data follow the sums."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        size_g = 5
        payloads = ref.encode_group(rng, size_g, 2)
        present = {i: p for i, p in enumerate(payloads) if i != 2}
        present[4] = np.frombuffer(rng.randbytes(ref.PAYLOAD_BYTES), dtype=np.uint8).copy()
        tb.open(1, 77, size_g, 2)
        await tb.step(2)
        collect(tb, 1, 77, present)
        await tb.col_idle()
        rebuild = expected_rebuild(tb, 1, 2, None, 40)
        assert rebuild.status == RECOVERY_MISMATCH
        await start_rebuild(tb, rebuild)
        await tb.rebuild_done(rebuild)
        tb.check_rebuild(rebuild)

        # a consistent group with one byte changed in the last payload byte still fails
        payloads = ref.encode_group(rng, size_g, 2)
        present = {i: p.copy() for i, p in enumerate(payloads) if i != 0}
        present[3][ref.PAYLOAD_BYTES - 1] ^= 0x40
        tb.open(2, 78, size_g, 2)
        await tb.step(2)
        collect(tb, 2, 78, present)
        await tb.col_idle()
        rebuild = expected_rebuild(tb, 2, 0, None, 41)
        assert rebuild.status == RECOVERY_MISMATCH
        await start_rebuild(tb, rebuild)
        await tb.rebuild_done(rebuild)
        tb.check_rebuild(rebuild)
        tb.check_contexts()

    await run(tb, body)


@cocotb.test()
async def test_kill_phases(dut):
    """A kill in the check pass, with the completion handed and not taken, mid-stream and
    after the last beat, each followed at once by the next rebuild."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        size_g = 4
        payloads = ref.encode_group(rng, size_g, 2)
        tb.open(0, 9, size_g, 2)
        await tb.step(2)
        collect(tb, 0, 9, {i: p for i, p in enumerate(payloads) if i != 1})
        await tb.col_idle()
        tag = 100
        for phase in ("setup", "check", "check_end", "at_hand", "handed", "stream", "stream_full", "after_last",
                      "check", "stream"):
            rebuild = expected_rebuild(tb, 0, 1, None, tag, payloads[1])
            tag += 1
            tb.rcp_hold = phase == "handed"
            tb.rbt_stop_rate = 0.3
            await start_rebuild(tb, rebuild)
            if phase == "setup":
                await tb.step(2)
            elif phase == "check":
                await tb.step(rng.randrange(5, 260))
            elif phase == "check_end":
                await tb.step(265 + rng.randrange(4))
            elif phase == "at_hand":
                tb.kill_at_hand = rebuild.tag
                await tb.until(lambda: tb.kill_at_hand is None, 1000, "hand-over")
            elif phase == "handed":
                await tb.until(lambda: int(dut.oec_rcp_valid.value) == 1, 1000, "completion offered")
                await tb.step(rng.randrange(1, 20))
            elif phase == "stream":
                count = rng.randrange(1, 200)
                await tb.until(lambda: len(rebuild.beats) >= count, 5000, "beats")
            elif phase == "stream_full":
                tb.rbt_stop_rate = 0.0
                await tb.until(lambda: len(rebuild.beats) >= 250, 5000, "beats")
            elif phase == "after_last":
                await tb.until(lambda: len(rebuild.beats) == BEATS, 5000, "last beat")
            if phase != "at_hand":
                tb.kill(rebuild.tag)
            await tb.step(rng.randrange(2, 10))
            tb.rcp_hold = False
            # the next rebuild goes in as soon as the stand-in for mt_reg allows it
            follow = expected_rebuild(tb, 0, 1, None, tag, payloads[1])
            tag += 1
            tb.request(follow)
            while follow.accepted_cycle is None:
                await tb.step()
                if follow.rejected:
                    follow.rejected = False
                    tb.request(follow)
            tb.check_rebuild(rebuild)
            if phase in ("setup", "check", "at_hand") and not rebuild.completion[2]:
                tb.error(f"kill in phase {phase} left a data completion")
            if phase in ("handed", "stream", "stream_full", "after_last") and rebuild.completion[2]:
                tb.error(f"kill in phase {phase} after the completion was handed made it status-only")
            if phase in ("handed", "stream") and len(rebuild.beats) >= BEATS:
                tb.error(f"kill in phase {phase} did not stop the reads")
            if phase == "after_last" and len(rebuild.beats) != BEATS:
                tb.error("kill after the last beat added a beat")
            await tb.rebuild_done(follow)
            tb.check_rebuild(follow)
        tb.check_contexts()

    await run(tb, body)


@cocotb.test()
async def test_open_meets_collection(dut):
    """Opening a context mid-packet, at every offset around a packet's first and last beats,
    leaves no trace of the old packet in the new group's sums."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tag = 1
        size_g = 3
        outcomes = set()
        plan = [(offset, 0.0) for offset in [-3, -1, 0, 1, 2, 3, 4, 100, 262, 263, 264, 265, 266]]
        plan += [(offset, 0.5) for offset in [0, 1, 2, 3, 5, 60, 400]]
        for offset, gap in plan:
            # with gaps, the open also meets a packet between two of its beats
            tb.col_gap = gap
            old = ref.encode_group(rng, size_g, 2)
            new = ref.encode_group(rng, size_g, 2)
            tb.open(0, 500, size_g, 2)
            await tb.step(3)
            packet = Packet(500, 0, old[0])
            same = offset % 2 == 0
            new_group = 500 if same else 501
            if offset <= 0:
                tb.open(0, new_group, size_g, 2)
                await tb.step(-offset)
                tb.send(packet)
            else:
                tb.send(packet)
                await tb.until(lambda: packet.first_cycle is not None, 100, "first beat")
                await tb.step(offset - 1)
                tb.open(0, new_group, size_g, 2)
            await tb.col_idle()
            state = tb.sampled[0]
            if state["bitmap"] not in (0, 1) or (state["bitmap"] and not same):
                tb.error(f"offset {offset}: bitmap {state['bitmap']:#x} after the open")
            if state["bitmap"] and offset > 1:
                tb.error(f"offset {offset}: packet that began before the open collected into the new group")
            outcomes.add("new group" if state["bitmap"] else "not in the new group")
            present = {i: p for i, p in enumerate(new) if i != 1}
            if state["bitmap"]:
                tb.contexts[0].members[0] = old[0]
                del present[0]
            collect(tb, 0, new_group, present)
            await tb.col_idle()
            rebuild = expected_rebuild(tb, 0, 1, None, tag, None if state["bitmap"] else new[1])
            tag += 1
            # order free at the open: the flag is taken as the unit set it
            tb.contexts[0].not_collected = bool(tb.sampled[0]["drop"])
            await start_rebuild(tb, rebuild)
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
            tb.check_contexts()
        if len(outcomes) != 2:
            tb.error(f"the offsets gave only {outcomes}")

    await run(tb, body)


@cocotb.test()
async def test_not_collected(dut):
    """Group not open, out of range, duplicate, frozen by a rebuild and a cut packet."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        size_g = 3
        payloads = ref.encode_group(rng, size_g, 1)
        tb.open(2, 1234, size_g, 1)
        await tb.step(2)

        async def expect_drop(packet, ctx):
            drops = tb.member_drops
            tb.send(packet)
            await tb.col_idle()
            if tb.member_drops != drops + 1:
                tb.error(f"index {packet.index} group {packet.group}: {tb.member_drops - drops} drop pulses")
            if ctx is not None:
                tb.contexts[ctx].not_collected = True
            tb.check_contexts()

        # group not open, index out of range
        await expect_drop(Packet(4321, 0, payloads[0]), None)
        await expect_drop(Packet(1234, size_g + 1, payloads[0]), 2)

        collect(tb, 2, 1234, {0: payloads[0], 2: payloads[2], 3: payloads[3]})
        await tb.col_idle()
        tb.check_contexts()

        # duplicate, right behind the first copy and later
        junk = np.frombuffer(rng.randbytes(ref.PAYLOAD_BYTES), dtype=np.uint8).copy()
        tb.col_gap = 0.0
        other = ref.encode_group(rng, 2, 1)
        tb.open(3, 55, 2, 1)
        await tb.step(2)
        tb.send(Packet(55, 1, other[1]))
        tb.contexts[3].members[1] = other[1]
        await expect_drop(Packet(55, 1, junk), 3)
        await expect_drop(Packet(1234, 2, junk), 2)

        # frozen: a member of the index being rebuilt leaves while the rebuild holds the context
        tb.rcp_hold = True
        rebuild = await start_rebuild(tb, expected_rebuild(tb, 2, 1, None, 60, payloads[1]))
        await tb.until(lambda: tb.sampled[2]["frozen"] == 1, 20, "frozen")
        drops = tb.member_drops
        tb.send(Packet(1234, 1, payloads[1]))
        await tb.until(lambda: not tb.col_beats and tb.col_current is None, 2000, "beats")
        await tb.step(10)
        if tb.member_drops != drops + 1 or not tb.sampled[2]["drop"] or tb.sampled[2]["bitmap"] != 0b1101:
            tb.error("member of a frozen context collected")
        if not tb.sampled[2]["frozen"]:
            tb.error("context not frozen while its rebuild waits to read")
        tb.contexts[2].not_collected = True
        tb.rcp_hold = False
        await tb.rebuild_done(rebuild)
        tb.check_rebuild(rebuild)
        tb.check_contexts()

        # A cut packet breaks its context, also when the cut falls on the last
        # beat. The stand-in for mt_reg refuses a broken context, so its sums
        # are read by a command driven past it: the beats before the cut are in
        # them, the cut beat and the rest are not.
        tag = 61
        for cut_at in (rng.randrange(1, BEATS - 1), BEATS - 1):
            tb.open(3, 55, 2, 1)
            await tb.step(2)
            collect(tb, 3, 55, {1: other[1]})
            await tb.col_idle()
            cut = Packet(55, 0, other[0], cut_at=cut_at)
            breaks = tb.group_breaks
            tb.send(cut)
            await tb.col_idle()
            if tb.group_breaks != breaks + 1:
                tb.error(f"{tb.group_breaks - breaks} broken pulses for a packet cut at beat {cut_at}")
            tb.contexts[3].broken = True
            tb.check_contexts()
            partial = other[0].copy()
            partial[ref.BEAT_BYTES * cut_at:] = 0
            probe = Rebuild(3, 0, None, tag, ref.solve({0: partial, 1: other[1]}, 0), RECOVERED)
            probe.force = True
            tag += 1
            await start_rebuild(tb, probe)
            await tb.rebuild_done(probe)
            tb.check_rebuild(probe)
            tb.check_contexts()

    await run(tb, body)


@cocotb.test()
async def test_rebuild_meets_first_beat(dut):
    """Rebuild commands at every offset around a member's first beat: either the rebuild is
    rejected and the packet collected, or the rebuild is accepted and the packet is not."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.col_gap = 0.0
        tag = 1
        size_g = 2
        outcomes = set()
        for offset in range(-6, 7):
            payloads = ref.encode_group(rng, size_g, 2)
            tb.open(1, 900, size_g, 2)
            await tb.step(2)
            # count G + E - 2 with index 1 and one parity missing, then index 1 itself leaves late
            collect(tb, 1, 900, {0: payloads[0], 3: payloads[3]})
            await tb.col_idle()
            packet = Packet(900, 2, payloads[2])
            rebuild = Rebuild(1, 1, 2, tag, payloads[1], RECOVERED)
            tag += 1
            if offset <= 0:
                tb.request(rebuild)
                await tb.step(-offset)
                tb.send(packet)
            else:
                tb.send(packet)
                await tb.until(lambda: packet.first_cycle is not None, 100, "first beat")
                await tb.step(offset - 1)
                tb.request(rebuild)
            await tb.col_idle()
            collected = tb.sampled[1]["bitmap"] >> 2 & 1
            outcomes.add("accepted" if rebuild.accepted_cycle is not None else "rejected")
            if rebuild.accepted_cycle is not None:
                if collected:
                    tb.error(f"offset {offset}: rebuild accepted and the packet collected")
                tb.contexts[1].not_collected = True
                await tb.rebuild_done(rebuild)
                tb.check_rebuild(rebuild)
            elif not collected:
                tb.error(f"offset {offset}: rebuild rejected and the packet not collected")
            else:
                tb.contexts[1].members[2] = payloads[2]
            tb.check_contexts()
        if outcomes != {"accepted", "rejected"}:
            tb.error(f"the offsets gave only {outcomes}")

    await run(tb, body)


@cocotb.test()
async def test_rebuild_meets_last_beat(dut):
    """Rebuild commands at every offset around the last beat of the member that completes the
    group: rejected while the context is COLLECTING, else decided on the bitmap with the bit
    set and the whole packet in the sums."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.col_gap = 0.0
        tb.rcp_stop_rate = 0.0
        tb.rbt_stop_rate = 0.2
        tag = 1
        outcomes = set()
        for offset in range(-3, 7):
            payloads = ref.encode_group(rng, 2, 2)
            tb.open(2, 31, 2, 2)
            await tb.step(2)
            collect(tb, 2, 31, {0: payloads[0], 3: payloads[3]})
            await tb.col_idle()
            packet = tb.send(Packet(31, 2, payloads[2]))
            tb.contexts[2].members[2] = payloads[2]
            await tb.until(lambda: packet.done_cycle is not None and len(tb.col_beats) == 0
                           and tb.col_current is None, 1000, "last beat")
            await tb.step(offset + 3)
            rebuild = tb.request(Rebuild(2, 1, None, tag, payloads[1], RECOVERED))
            tag += 1
            await tb.until(lambda: rebuild.accepted_cycle is not None or rebuild.rejected, 100, "decision")
            outcomes.add("accepted" if rebuild.accepted_cycle is not None else "rejected")
            if rebuild.accepted_cycle is not None:
                await tb.rebuild_done(rebuild)
                tb.check_rebuild(rebuild)
            await tb.step(5)
            tb.check_contexts()
        if outcomes != {"accepted", "rejected"}:
            tb.error(f"the offsets gave only {outcomes}")

    await run(tb, body)


@cocotb.test()
async def test_collect_beside_rebuild(dut):
    """Collection into one context runs at full rate while rebuilds, some killed, read another."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        ready = ref.encode_group(rng, 4, 2)
        tb.open(1, 700, 4, 2)
        await tb.step(2)
        collect(tb, 1, 700, {i: p for i, p in enumerate(ready) if i != 1})
        await tb.col_idle()

        filling = ref.encode_group(rng, 6, 2)
        tb.open(0, 701, 6, 2)
        await tb.step(2)
        tb.col_gap = 0.0
        collect(tb, 0, 701, {i: p for i, p in enumerate(filling) if i != 4})
        tag = 1
        rebuilds = 0
        while tb.col_beats or tb.col_current is not None:
            rebuild = await start_rebuild(tb, expected_rebuild(tb, 1, 1, None, tag, ready[1]))
            tag += 1
            if rng.random() < 0.4:
                await tb.step(rng.randrange(20, 500))
                tb.kill(rebuild.tag)
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
            rebuilds += 1
        await tb.col_idle()
        tb.check_contexts()
        if rebuilds < 2:
            tb.error(f"only {rebuilds} rebuilds beside the collection")
        rebuild = await start_rebuild(tb, expected_rebuild(tb, 0, 4, None, tag, filling[4]))
        await tb.rebuild_done(rebuild)
        tb.check_rebuild(rebuild)

    await run(tb, body)


@cocotb.test()
async def test_random_traffic(dut):
    """Opens, members of every kind, cuts, rebuilds and kills at random, each decided by the
    stand-in for mt_reg on the state before its edge, with every rebuild checked against the
    members that the bench saw collected."""
    tb = bench(dut)
    rng = tb.rng

    async def kill_later(rebuild, delay):
        await tb.step(delay)
        if tb.current is rebuild:
            tb.kill(rebuild.tag)

    def candidates():
        """Rebuilds that the stand-in for mt_reg would take on the state as sampled."""
        found = []
        for ctx in range(CONTEXTS):
            state = tb.sampled[ctx]
            if not state["open"] or state["broken"] or state["collecting"]:
                continue
            missing = [i for i in range(state["g"] + state["e"]) if not state["bitmap"] >> i & 1]
            data_missing = [i for i in missing if i < state["g"]]
            if len(missing) == 1 and data_missing:
                found.append((ctx, missing[0], None))
            if len(missing) == 2 and state["e"] == 2 and data_missing:
                index_a = rng.choice(data_missing)
                found.append((ctx, index_a, [i for i in missing if i != index_a][0]))
        return found

    async def body():
        await tb.step(5)
        tb.tracking = True
        encodings = {}
        rebuilds = []
        tag = 1
        for _ in range(150):
            if sum(rebuild.accepted_cycle is not None for rebuild in rebuilds) >= 12:
                break
            ready = candidates()
            # contexts that can no longer be rebuilt from: closed, broken or full
            spent = [c for c in range(CONTEXTS) if not tb.sampled[c]["open"] or tb.sampled[c]["broken"]
                     or tb.sampled[c]["count"] == tb.sampled[c]["g"] + tb.sampled[c]["e"]]
            roll = rng.random()
            if ready and tb.current is None and roll < 0.6:
                ctx, index_a, index_b = rng.choice(ready)
                rebuild = tb.request(Rebuild(ctx, index_a, index_b, tag, None, None))
                tag += 1
                rebuilds.append(rebuild)
                tb.rcp_stop_rate = rng.choice([0.0, 0.4])
                tb.rbt_stop_rate = rng.choice([0.0, 0.4])
                if rng.random() < 0.3:
                    cocotb.start_soon(kill_later(rebuild, rng.randrange(2, 600)))
                await tb.step(rng.randrange(0, 60))
            elif not encodings or (spent and roll < 0.75) or roll < 0.05:
                number = rng.randrange(6)
                size_g = rng.choice([1, 2, 3, 5])
                size_e = rng.choice([1, 2])
                group = ref.encode_group(rng, size_g, size_e)
                ctx = rng.choice(spent) if spent else rng.randrange(CONTEXTS)
                tb.request_open(ctx, number, size_g, size_e, lambda n=number, g=group: encodings.__setitem__(n, g))
                await tb.step(3)
            else:
                # mostly a missing member of an open group that still needs more than it
                # takes to be rebuilt, so that groups fill up without closing
                number = rng.choice(list(encodings))
                wanted = []
                for c in range(CONTEXTS):
                    state = tb.sampled[c]
                    if state["open"] and state["group"] in encodings and not state["broken"]:
                        missing = [i for i in range(state["g"] + state["e"]) if not state["bitmap"] >> i & 1]
                        if len(missing) > state["e"]:
                            wanted += [(state["group"], i) for i in missing]
                if wanted and rng.random() < 0.75:
                    number, index = rng.choice(wanted)
                    payload = encodings[number][index]
                elif rng.random() < 0.15:
                    index = len(encodings[number]) + rng.randrange(2)
                    payload = np.frombuffer(rng.randbytes(ref.PAYLOAD_BYTES), dtype=np.uint8).copy()
                else:
                    index = rng.randrange(len(encodings[number]))
                    payload = encodings[number][index]
                cut_at = rng.randrange(1, BEATS) if rng.random() < 0.08 else None
                tb.send(Packet(number, index, payload, cut_at))
                await tb.step(rng.randrange(0, 400))
        await tb.col_idle()
        accepted = [rebuild for rebuild in rebuilds if rebuild.accepted_cycle is not None]
        for rebuild in accepted:
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
        await tb.step(10)
        for ctx in range(CONTEXTS):
            if tb.sampled[ctx]["bitmap"] != sum(1 << index for index in tb.tracked[ctx]):
                tb.error(f"context {ctx}: bitmap and tracked members differ")
        dut._log.info(f"{len(accepted)} of {len(rebuilds)} rebuilds accepted, "
                      f"{sum(rebuild.kill_cycle is not None for rebuild in accepted)} killed")
        if len(accepted) < 8:
            tb.error(f"only {len(accepted)} rebuilds accepted")

    await run(tb, body)


@cocotb.test()
async def test_reset(dut):
    """Reset during a collection and during a rebuild's packet, then a clean group."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        payloads = ref.encode_group(rng, 3, 2)
        tb.open(0, 5, 3, 2)
        await tb.step(2)
        collect(tb, 0, 5, {i: p for i, p in enumerate(payloads) if i != 0})
        await tb.until(lambda: tb.sampled[0]["count"] == 2, 5000, "two members")
        await tb.step(100)
        await tb.reset()
        tb.check_contexts()

        tb.open(0, 5, 3, 2)
        await tb.step(2)
        collect(tb, 0, 5, {i: p for i, p in enumerate(payloads) if i != 0})
        await tb.col_idle()
        rebuild = await start_rebuild(tb, expected_rebuild(tb, 0, 0, None, 3, payloads[0]))
        await tb.until(lambda: len(rebuild.beats) >= 20, 3000, "beats")
        await tb.reset()
        tb.check_contexts()
        if tb.busy:
            tb.error("rebuild busy after reset")

        # the same group again: every word must read as written after this open only
        other = ref.encode_group(rng, 3, 2)
        tb.open(1, 5, 3, 2)
        await tb.step(2)
        collect(tb, 1, 5, {i: p for i, p in enumerate(other) if i != 2})
        await tb.col_idle()
        rebuild = await start_rebuild(tb, expected_rebuild(tb, 1, 2, None, 3, other[2]))
        await tb.rebuild_done(rebuild)
        tb.check_rebuild(rebuild)
        tb.check_contexts()

    await run(tb, body)


def model_group(rng, size_g, size_e, code):
    """A group of random payloads of a code with its parity from the model, checked by the NumPy reference."""
    data = [rng.randbytes(oec_model.payload_bytes(code)) for _ in range(size_g)]
    group = [np.frombuffer(p, dtype=np.uint8).copy() for p in data + oec_model.parity(data, size_e)]
    total_a, total_b = ref.sums(dict(enumerate(group)))
    assert not total_a.any() and (size_e == 1 or not total_b.any())
    return group


def model_rebuild(tb, ctx, index_a, index_b, tag):
    """The expected rebuild from the model's sums of the members the bench collected, and the model's dataword."""
    context = tb.contexts[ctx]
    sums = oec_model.Sums(context.code)
    for index, payload in context.members.items():
        sums.add(index, payload.tobytes())
    result = oec_model.rebuild_from(sums, context.size_e, index_a, index_b)
    assert result.code == context.code
    rebuild = Rebuild(ctx, index_a, index_b, tag, np.frombuffer(result.payload, dtype=np.uint8).copy(),
                      result.status)
    rebuild.dataword = result.dataword
    return rebuild


def check_model_beats(tb, rebuild):
    """Every beat of a whole rebuilt packet, the CRC beat included, against the model's dataword."""
    words = [int.from_bytes(rebuild.dataword[16 * b:16 * b + 16], "little") for b in range(len(rebuild.dataword) // 16)]
    got = [data for data, _ in rebuild.beats]
    if got != words:
        first = next((n for n, (a, b) in enumerate(zip(got, words)) if a != b), min(len(got), len(words)))
        tb.error(f"rebuild of tag {rebuild.tag}: {len(got)} beats, {len(words)} in the model, first difference "
                 f"at beat {first}")


@cocotb.test()
async def test_code_b_group(dut):
    """A code-B group (G = 6, E = 2) collected beside a code-A group, with two data members failed and rebuilt
    both ways, bit for bit against the model: 258 beats, the CRC over its own 4,124 bytes, the context's code
    in the completion. A code-B group with one member missing passes the check, and fails it once a member is
    replaced."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.rcp_stop_rate = 0.3
        tb.rbt_stop_rate = 0.3
        group_b = model_group(rng, 6, 2, CODE_B)
        group_a = model_group(rng, 4, 2, CODE_A)
        tb.open(0, 0x2B, 6, 2, code=CODE_B)
        await tb.step(2)
        tb.open(1, 0x2A, 4, 2, code=CODE_A)
        await tb.step(2)
        failed = rng.sample(range(6), 2)
        present_b = [i for i in range(8) if i not in failed]
        present_a = [i for i in range(6) if i != 1]
        rng.shuffle(present_b)
        # the packets of the two groups interleave
        while present_b or present_a:
            pick_b = present_b and (not present_a or rng.random() < 0.6)
            index = (present_b if pick_b else present_a).pop()
            if pick_b:
                tb.send(Packet(0x2B, index, group_b[index], code=CODE_B))
                tb.contexts[0].members[index] = group_b[index]
            else:
                tb.send(Packet(0x2A, index, group_a[index], code=CODE_A))
                tb.contexts[1].members[index] = group_a[index]
        await tb.col_idle()
        tb.check_contexts()
        if tb.member_drops:
            tb.error(f"{tb.member_drops} members dropped")

        tag = 1
        for index_a, index_b in (failed, failed[::-1]):
            rebuild = model_rebuild(tb, 0, index_a, index_b, tag)
            tag += 1
            assert rebuild.status == RECOVERED and np.array_equal(rebuild.expected, group_b[index_a])
            await start_rebuild(tb, rebuild)
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
            check_model_beats(tb, rebuild)
        rebuild = model_rebuild(tb, 1, 1, None, tag)
        tag += 1
        await start_rebuild(tb, rebuild)
        await tb.rebuild_done(rebuild)
        tb.check_rebuild(rebuild)
        check_model_beats(tb, rebuild)

        # one missing with E = 2: the check pass over 258 words, then a replaced member
        for replaced in (None, 2):
            group = model_group(rng, 3, 2, CODE_B)
            members = {i: p.copy() for i, p in enumerate(group) if i != 0}
            if replaced is not None:
                members[replaced][rng.randrange(len(members[replaced]))] ^= 1 << rng.randrange(8)
            tb.open(2, 0x3B, 3, 2, code=CODE_B)
            await tb.step(2)
            for index, payload in members.items():
                tb.send(Packet(0x3B, index, payload, code=CODE_B))
                tb.contexts[2].members[index] = payload
            await tb.col_idle()
            tb.check_contexts()
            rebuild = model_rebuild(tb, 2, 0, None, tag)
            tag += 1
            if rebuild.status != (RECOVERED if replaced is None else RECOVERY_MISMATCH):
                tb.error(f"the model gives status {rebuild.status} with member {replaced} replaced")
            await start_rebuild(tb, rebuild)
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
            check_model_beats(tb, rebuild)

    await run(tb, body)


@cocotb.test()
async def test_code_b_wrong_code(dut):
    """A GOOD member packet of the other code than its context's is not collected: a drop pulse and
    NOT_COLLECTED, in both directions, while members of the right code are collected and rebuilt."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        group_b = model_group(rng, 3, 1, CODE_B)
        group_a = model_group(rng, 3, 1, CODE_A)
        tb.open(1, 0x100, 3, 1, code=CODE_B)
        await tb.step(2)
        tb.open(2, 0x101, 3, 1, code=CODE_A)
        await tb.step(2)

        async def expect_drop(packet, ctx):
            drops = tb.member_drops
            tb.send(packet)
            await tb.col_idle()
            if tb.member_drops != drops + 1:
                tb.error(f"code {packet.code} packet of group {packet.group:#x}: {tb.member_drops - drops} drops")
            tb.contexts[ctx].not_collected = True
            tb.check_contexts()

        # a code-A packet into the code-B context, and a code-B packet into the code-A context
        await expect_drop(Packet(0x100, 0, group_a[0], code=CODE_A), 1)
        await expect_drop(Packet(0x101, 0, group_b[0], code=CODE_B), 2)

        # the right codes, with a wrong one between them
        tb.col_gap = 0.0
        for index in (0, 2, 3):
            tb.send(Packet(0x100, index, group_b[index], code=CODE_B))
            tb.contexts[1].members[index] = group_b[index]
        tb.send(Packet(0x100, 1, group_a[1], code=CODE_A))
        for index in (0, 1, 3):
            tb.send(Packet(0x101, index, group_a[index], code=CODE_A))
            tb.contexts[2].members[index] = group_a[index]
        await tb.col_idle()
        tb.check_contexts()
        if tb.member_drops != 3:
            tb.error(f"{tb.member_drops} drop pulses, expected 3")

        for ctx, index, tag, original in ((1, 1, 20, group_b[1]), (2, 2, 21, group_a[2])):
            rebuild = model_rebuild(tb, ctx, index, None, tag)
            assert np.array_equal(rebuild.expected, original)
            await start_rebuild(tb, rebuild)
            await tb.rebuild_done(rebuild)
            tb.check_rebuild(rebuild)
            check_model_beats(tb, rebuild)
        tb.check_contexts()

    await run(tb, body)
