import os
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from mtmodel.code import N, Z, code_b, default_code
from mtmodel.decoder import decode

# channel layouts of the parameter include
NUM_BANKS = 8
BLOCKS = 144
LLR_W = 6
LLR_WORD_W = 192
BLOCK_W = 8

CGO_SLOT_LSB = 0
CGO_PASS_LSB = 3
CGO_BUDGET_LSB = 6
CGO_FINAL_LSB = 12
CGO_OFFSET_LSB = 13
CGO_CODE_LSB = 16

CDONE_SLOT_LSB = 0
CDONE_CONVERGED_LSB = 3
CDONE_ITERS_LSB = 4
CDONE_UNSAT_LSB = 10
CDONE_CRC_OK_LSB = 22
CDONE_KILLED_LSB = 23

BA_SLOT_LSB = 0
BA_EN_LSB = 3
BA_BLOCKS_LSB = 11
BA_REQ_W = 75
HD_SLOT_LSB = 0
HD_BLOCK_LSB = 3
HD_REQ_W = 11

CLOCK_NS = 2
LAYERS = 12
LAYERS_B = 15


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def pack_lanes(values, width):
    word = 0
    mask = (1 << width) - 1
    for lane, v in enumerate(values):
        word |= (int(v) & mask) << (lane * width)
    return word


def unpack_lanes(word, width, count):
    mask = (1 << width) - 1
    return [signed((word >> (lane * width)) & mask, width) for lane in range(count)]


def block_to_banks(lanes, block):
    """Bank b of block c holds lane group (b - c) mod 8."""
    word = 0
    for bank in range(NUM_BANKS):
        group = (bank - block) % NUM_BANKS
        group_word = pack_lanes(lanes[group * 32:(group + 1) * 32], LLR_W)
        word |= group_word << (bank * LLR_WORD_W)
    return word


def banks_to_block(word, block):
    lanes = [0] * Z
    for bank in range(NUM_BANKS):
        group = (bank - block) % NUM_BANKS
        group_word = (word >> (bank * LLR_WORD_W)) & ((1 << LLR_WORD_W) - 1)
        lanes[group * 32:(group + 1) * 32] = unpack_lanes(group_word, LLR_W, 32)
    return lanes


class Harness:
    """Drives go and kill, answers the LLR array and takes the writes, all at the falling edge."""

    def __init__(self, dut, seed, stop_rate=0.25, array_bursts=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stop_rate = stop_rate
        self.array_bursts = array_bursts
        self.array_left = 0
        self.array_cycles = 0
        self.array_stopped = 0
        self.llr = {}
        self.hard = {}
        self.llr_writes = {}
        self.dones = deque()
        self.read_queue = deque()
        self.go_queue = deque()
        self.kill_queue = deque()
        self.cycle = 0
        self.errors = []
        self.trace = bool(os.environ.get("DEC_TRACE"))
        self.phase = None

    async def start(self):
        dut = self.dut
        # rst_n falls before the first rising clock edge. At time zero it holds
        # its random initial value and only a falling edge applies the
        # asynchronous reset, so without one the first edge would check the
        # random power-up state.
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        for name in ("sch_cgo_valid", "sch_kill_dec_valid", "sbf_clrd_rsp_valid",
                     "dec_lrd_req_stop", "dec_lwr_stop", "dec_hwr_stop", "dec_cdone_stop"):
            getattr(dut, name).value = 0
        dut.sch_cgo_data.value = 0
        dut.sch_kill_dec_data.value = 0
        dut.sbf_clrd_rsp_data.value = 0
        await Timer(CLOCK_NS // 2, unit="ns")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.guarded_run())

    def stop(self):
        return 1 if self.rng.random() < self.stop_rate else 0

    def array_stop(self):
        """The detector's use of the llr array, which stops llr reads and writes together."""
        share, longest = self.array_bursts
        self.array_cycles += 1
        if not self.array_left:
            mean = (1 + longest) / 2
            if self.rng.random() < share / ((1 - share) * mean):
                self.array_left = self.rng.randint(1, longest)
        if self.array_left:
            self.array_left -= 1
            self.array_stopped += 1
            return 1
        return 0

    async def guarded_run(self):
        try:
            await self.run()
        except Exception as error:
            self.errors.append(f"harness: {error!r}")
            raise

    async def run(self):
        dut = self.dut
        rsp_valid = 0
        go_valid = 0
        kill_valid = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.trace:
                phase = int(dut.u_lseq.phase_q.value)
                if phase != self.phase:
                    dut._log.info("cycle %d: phase %d", self.cycle, phase)
                    self.phase = phase

            # inputs driven last cycle were taken at the rising edge unless stopped
            if go_valid and not self.go_stop_seen:
                self.go_queue.popleft()
            if kill_valid:
                self.kill_queue.popleft()
            if rsp_valid:
                self.read_queue.popleft()

            # output channels: the stop driven now and the valid held now meet at the next edge
            self.req_stop = self.array_stop() if self.array_bursts else self.stop()
            dut.dec_lrd_req_stop.value = self.req_stop
            if int(dut.dec_lrd_req_valid.value) and not self.req_stop:
                self.take_read(int(dut.dec_lrd_req_data.value))
            self.lwr_stop = self.req_stop if self.array_bursts else self.stop()
            dut.dec_lwr_stop.value = self.lwr_stop
            if int(dut.dec_lwr_valid.value) and not self.lwr_stop:
                self.take_llr_write(int(dut.dec_lwr_data.value))
            self.hwr_stop = self.stop()
            dut.dec_hwr_stop.value = self.hwr_stop
            if int(dut.dec_hwr_valid.value) and not self.hwr_stop:
                self.take_hard_write(int(dut.dec_hwr_data.value))
            self.done_stop = self.stop()
            dut.dec_cdone_stop.value = self.done_stop
            if int(dut.dec_cdone_valid.value) and not self.done_stop:
                self.take_done(int(dut.dec_cdone_data.value))

            # responses in order after a random delay, never stopped
            rsp_valid = 0
            if self.read_queue and self.read_queue[0][0] <= self.cycle:
                rsp_valid = 1
                dut.sbf_clrd_rsp_data.value = self.read_queue[0][1]
            dut.sbf_clrd_rsp_valid.value = rsp_valid

            # go
            go_valid = 0
            if self.go_queue and self.go_queue[0][0] <= self.cycle:
                go_valid = 1
                dut.sch_cgo_data.value = self.go_queue[0][1]
            dut.sch_cgo_valid.value = go_valid
            self.go_stop_seen = int(dut.sch_cgo_stop.value)

            # kill
            kill_valid = 0
            if self.kill_queue and self.kill_queue[0][0] <= self.cycle:
                kill_valid = 1
                dut.sch_kill_dec_data.value = self.kill_queue[0][1]
            dut.sch_kill_dec_valid.value = kill_valid
            if kill_valid and int(dut.sch_kill_dec_stop.value):
                self.errors.append("kill channel stopped")

    req_stop = 0
    lwr_stop = 0
    hwr_stop = 0
    done_stop = 0
    go_stop_seen = 1

    def check_banks(self, word, what):
        slot = field(word, BA_SLOT_LSB, 3)
        enables = field(word, BA_EN_LSB, 8)
        blocks = [field(word, BA_BLOCKS_LSB + BLOCK_W * b, BLOCK_W) for b in range(NUM_BANKS)]
        if enables != 0xFF or len(set(blocks)) != 1 or blocks[0] >= BLOCKS:
            self.errors.append(f"{what}: bad request enables {enables:#x} blocks {blocks}")
        return slot, blocks[0]

    def take_read(self, word):
        slot, block = self.check_banks(word, "llr read")
        data = block_to_banks(self.llr[slot][block], block)
        delay = self.rng.choice((1, 1, 2, 3, 6))
        ready = max(self.cycle + delay, self.read_queue[-1][0] if self.read_queue else 0)
        self.read_queue.append((ready, data))

    def take_llr_write(self, word):
        slot, block = self.check_banks(word, "llr write")
        lanes = banks_to_block(word >> BA_REQ_W, block)
        self.llr[slot][block] = lanes
        self.llr_writes.setdefault(slot, []).append(block)

    def take_hard_write(self, word):
        slot = field(word, HD_SLOT_LSB, 3)
        block = field(word, HD_BLOCK_LSB, BLOCK_W)
        self.hard.setdefault(slot, {}).setdefault(block, []).append(word >> HD_REQ_W)

    def take_done(self, word):
        self.dones.append(dict(
            slot=field(word, CDONE_SLOT_LSB, 3),
            converged=field(word, CDONE_CONVERGED_LSB, 1),
            iterations=field(word, CDONE_ITERS_LSB, 6),
            unsat=field(word, CDONE_UNSAT_LSB, 12),
            crc_ok=field(word, CDONE_CRC_OK_LSB, 1),
            killed=field(word, CDONE_KILLED_LSB, 1),
            cycle=self.cycle,
        ))

    def load(self, slot, lc):
        lc = np.asarray(lc).reshape(BLOCKS, Z)
        self.llr[slot] = [list(int(v) for v in row) for row in lc]
        self.hard[slot] = {}
        self.llr_writes[slot] = []

    def go(self, slot, budget, final, offset, delay=0, sector_pass=1, code=None):
        word = (slot << CGO_SLOT_LSB) | (sector_pass << CGO_PASS_LSB) | (budget << CGO_BUDGET_LSB)
        word |= (int(final) << CGO_FINAL_LSB) | (offset << CGO_OFFSET_LSB)
        word |= (code or default_code()).select << CGO_CODE_LSB
        self.go_queue.append((self.cycle + delay, word))

    def kill(self, slot, delay=0):
        self.kill_queue.append((self.cycle + delay, slot))

    async def wait_done(self, limit):
        start = self.cycle
        while not self.dones:
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: no done within {limit} cycles")
            if self.errors:
                raise AssertionError("; ".join(self.errors))
            await FallingEdge(self.dut.clk)
        if self.errors:
            raise AssertionError("; ".join(self.errors))
        return self.dones.popleft()


PH_LOAD = 1
PH_ITER = 2
PH_SWEEP = 3
PH_UNLOAD = 4
PH_FINISH = 5


async def wait_phase(h, phase, limit):
    for _ in range(limit):
        if int(h.dut.u_lseq.phase_q.value) == phase:
            return
        await FallingEdge(h.dut.clk)
    raise AssertionError(f"watchdog: phase {phase} not reached within {limit} cycles")


def perf_counters(dut):
    return int(dut.u_lseq.perf_layer_cycles_q.value), int(dut.u_lseq.perf_layers_q.value)


def perf_counters_b(dut):
    return int(dut.u_lseq.perf_layer_cycles_b_q.value), int(dut.u_lseq.perf_layers_b_q.value)


def noisy_codeword(rng, amplitude, sigma, code=None):
    code = code or default_code()
    payload = rng.integers(0, 256, code.payload_bytes, dtype=np.uint8).tobytes()
    bits, _ = code.encode_payload(payload)
    noise = rng.normal(0.0, sigma, N) if sigma > 0 else np.zeros(N)
    lc = np.clip(np.round(amplitude * (1 - 2 * bits.astype(int)) + noise), -32, 31).astype(int)
    return lc


def cycle_limit(budget):
    return 2000 + 900 * (budget + 2)


async def run_sector(h, slot, lc, budget, final, offset, expect=None, log=None, code=None):
    """Runs one invocation and checks it against the reference model."""
    code = code or default_code()
    expect = expect or decode(lc, budget, final, offset, code=code)
    h.load(slot, lc)
    h.go(slot, budget, final, offset, code=code)
    done = await h.wait_done(cycle_limit(budget))
    check_done(h, slot, done, expect, log, code)
    return done, expect


def check_done(h, slot, done, expect, log=None, code=None):
    errors = []
    want_unsat = expect.unsat if expect.unsat is not None else 0
    want_crc = int(bool(expect.crc_ok)) if expect.crc_ok is not None else 0
    names = ("slot", "converged", "iterations", "unsat", "crc_ok", "killed")
    got = tuple(done[name] for name in names)
    want = (slot, int(expect.converged), expect.iterations, want_unsat, want_crc, 0)
    if got != want:
        errors.append(f"done {names} is {got}, expected {want}")

    if expect.extrinsic is None:
        errors += check_hard(h, slot, expect, (code or default_code()).info_cols)
    else:
        errors += check_extrinsic(h, slot, expect)
    if log:
        log.info("slot %d: %s at cycle %d", slot, got, done["cycle"])
    if errors:
        raise AssertionError("; ".join(errors))


def check_hard(h, slot, expect, info_cols):
    errors = []
    hard = h.hard.get(slot, {})
    writes = sum(len(words) for words in hard.values())
    if sorted(hard) != list(range(info_cols)) or writes != info_cols:
        return [f"{writes} hard-decision writes over {len(hard)} blocks"]
    bad = [block for block in range(info_cols)
           if hard[block][0] != pack_lanes(expect.hard[block * Z:(block + 1) * Z], 1)]
    if bad:
        errors.append(f"hard decisions differ in {len(bad)} blocks, first {bad[:8]}")
    if h.llr_writes.get(slot):
        errors.append("llr writes in a hard-decision unload")
    return errors


def check_extrinsic(h, slot, expect):
    errors = []
    blocks = h.llr_writes.get(slot, [])
    if sorted(blocks) != list(range(BLOCKS)):
        return [f"{len(blocks)} extrinsic writes over {len(set(blocks))} blocks"]
    got = np.array(h.llr[slot]).reshape(-1)
    bad = np.flatnonzero(got != expect.extrinsic)
    if bad.size:
        first = bad[:4]
        errors.append(f"extrinsic differs at {bad.size} bits, first {first.tolist()}: "
                      f"{got[first].tolist()}, expected {expect.extrinsic[first].tolist()}")
    if h.hard.get(slot):
        errors.append("hard-decision writes in an extrinsic unload")
    return errors


def cycles_per_iteration(dut, before, counters=perf_counters, layer_count=LAYERS):
    cycles, layers = counters(dut)
    layers -= before[1]
    per_iteration = layer_count * (cycles - before[0]) / max(layers, 1)
    dut._log.info("average cycles per iteration %.1f over %d layers, %d layers an iteration",
                  per_iteration, layers, layer_count)
    return per_iteration, layers


async def setup(dut, seed, stop_rate=0.25, array_bursts=None):
    h = Harness(dut, seed, stop_rate, array_bursts)
    await h.start()
    return h


@cocotb.test()
async def test_codeword_zero_iterations(dut):
    """A clean codeword stops after iteration 1 with zero counted iterations."""
    h = await setup(dut, 11)
    rng = np.random.default_rng(11)
    lc = noisy_codeword(rng, 12, 0)
    done, expect = await run_sector(h, 2, lc, 6, False, 1, log=dut._log)
    assert expect.converged and expect.iterations == 0


@cocotb.test()
async def test_noisy_sectors(dut):
    """Noisy codewords at several SNRs with both unload kinds, the gos queued back to back."""
    h = await setup(dut, 12)
    rng = np.random.default_rng(12)
    cases = [(2.0, 8, False, 1), (3.0, 10, True, 1), (3.5, 12, False, 2), (3.2, 3, False, 0),
             (2.5, 6, True, 3), (3.0, 5, False, 7)]
    expects = []
    before = perf_counters(dut)
    for slot, (sigma, budget, final, offset) in enumerate(cases):
        lc = noisy_codeword(rng, 8, sigma)
        expects.append(decode(lc, budget, final, offset))
        h.load(slot, lc)
        h.go(slot, budget, final, offset)
    for slot, (sigma, budget, final, offset) in enumerate(cases):
        done = await h.wait_done(cycle_limit(budget))
        check_done(h, slot, done, expects[slot], dut._log)
    cycles_per_iteration(dut, before)


@cocotb.test()
async def test_cycles_per_iteration(dut):
    """The layer schedule averages at most 480 cycles per iteration."""
    h = await setup(dut, 13, stop_rate=0.0)
    rng = np.random.default_rng(13)
    lc = noisy_codeword(rng, 8, 4.5)
    before = perf_counters(dut)
    await run_sector(h, 0, lc, 6, False, 1, log=dut._log)
    per_iteration, layers = cycles_per_iteration(dut, before)
    assert layers >= 60, "too few layers measured"
    assert per_iteration <= 480, f"{per_iteration:.1f} cycles per iteration"


@cocotb.test()
async def test_failed_sector(dut):
    """A final invocation that does not converge reports the sweep's unsatisfied count."""
    h = await setup(dut, 14)
    rng = np.random.default_rng(14)
    lc = noisy_codeword(rng, 8, 4.5)
    done, expect = await run_sector(h, 5, lc, 3, True, 1, log=dut._log)
    assert not expect.converged and expect.unsat > 0


@cocotb.test()
async def test_codeword_at_cap(dut):
    """Decisions that become a codeword in the last budgeted iteration converge by the sweep."""
    h = await setup(dut, 15)
    rng = np.random.default_rng(15)
    for _ in range(20):
        lc = noisy_codeword(rng, 8, 3.2)
        free = decode(lc, 20, False, 1)
        if free.stopped and free.iterations >= 2:
            break
    else:
        raise AssertionError("no sector found that stops after two or more iterations")
    budget = free.iterations
    expect = decode(lc, budget, True, 1)
    assert expect.swept and expect.converged and expect.iterations == budget
    await run_sector(h, 1, lc, budget, True, 1, expect=expect, log=dut._log)


@cocotb.test()
async def test_wrong_crc(dut):
    """A codeword whose dataword CRC does not match converges and is reported as miscorrected."""
    h = await setup(dut, 16)
    rng = np.random.default_rng(16)
    code = default_code()
    info = rng.integers(0, 2, code.k, dtype=np.uint8)
    bits = code.encode_bits(info)
    noise = rng.normal(0.0, 2.0, N)
    lc = np.clip(np.round(8 * (1 - 2 * bits.astype(int)) + noise), -32, 31).astype(int)
    done, expect = await run_sector(h, 3, lc, 8, False, 1, log=dut._log)
    assert expect.converged and expect.crc_ok is False


@cocotb.test()
async def test_kill(dut):
    """Kills in every phase and a kill for another slot, each followed by a clean sector."""
    h = await setup(dut, 17)
    rng = np.random.default_rng(17)
    windows = ((PH_LOAD, 40, 8, False), (PH_ITER, 300, 8, False), (PH_SWEEP, 100, 2, True),
               (PH_UNLOAD, 30, 2, False), (PH_UNLOAD, 60, 3, True))
    for phase, delay, budget, final in windows:
        lc = noisy_codeword(rng, 8, 4.5)
        h.load(4, lc)
        h.go(4, budget, final, 1)
        await wait_phase(h, phase, cycle_limit(budget))
        await ClockCycles(dut.clk, delay)
        assert int(dut.u_lseq.phase_q.value) == phase, "kill window missed"
        h.kill(4)
        done = await h.wait_done(cycle_limit(budget))
        assert done["killed"] == 1 and done["slot"] == 4, f"kill in phase {phase}: {done}"
        assert not h.read_queue, "responses outstanding after a killed done"
        assert int(dut.u_lseq.u_rd.pending_q.value) == 0, "scoreboard not empty after a kill"
        dut._log.info("kill in phase %d answered at cycle %d", phase, done["cycle"])
        lc = noisy_codeword(rng, 8, 3.0)
        await run_sector(h, 0, lc, 8, False, 1, log=dut._log)

    # a kill for a slot the decoder does not hold is dropped
    lc = noisy_codeword(rng, 8, 3.0)
    h.load(1, lc)
    h.go(1, 8, True, 1)
    h.kill(3, delay=300)
    done = await h.wait_done(cycle_limit(8))
    check_done(h, 1, done, decode(lc, 8, True, 1), dut._log)
    await ClockCycles(dut.clk, 20)
    assert not h.dones, "a second done after a dropped kill"



def converging_sector(rng, low, high, offset, code=None):
    """A noisy codeword that the model decodes in low to high counted iterations."""
    for _ in range(40):
        lc = noisy_codeword(rng, 8, 3.0, code)
        expect = decode(lc, 10, False, offset, code=code)
        if expect.converged and low <= expect.iterations <= high:
            return lc
    raise AssertionError(f"no sector found that converges in {low} to {high} iterations")


@cocotb.test()
async def test_converging_stream(dut):
    """Converging sectors and others while the detector stops llr reads and writes in bursts."""
    h = await setup(dut, 18, array_bursts=(0.25, 24))
    rng = np.random.default_rng(18)
    late_reads = [0]

    async def watch_late_reads():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_lseq.iter_issue.value) and int(dut.u_lseq.converged_q.value):
                late_reads[0] += 1

    cocotb.start_soon(watch_late_reads())
    offset = 2
    cases = [
        (converging_sector(rng, 2, 6, offset), 10, False),
        (noisy_codeword(rng, 8, 4.5), 3, False),
        (converging_sector(rng, 2, 6, offset), 10, False),
        (noisy_codeword(rng, 12, 0), 10, False),
        (noisy_codeword(rng, 8, 2.0), 10, True),
        (noisy_codeword(rng, 8, 4.5), 2, True),
        (converging_sector(rng, 2, 6, offset), 10, True),
        (noisy_codeword(rng, 8, 2.5), 10, False),
    ]
    hard_unloads = set()
    for index, (lc, budget, final) in enumerate(cases):
        slot = index % 6
        expect = decode(lc, budget, final, offset)
        hard_unloads.add(expect.extrinsic is None)
        h.load(slot, lc)
        h.go(slot, budget, final, offset)
        done = await h.wait_done(cycle_limit(budget))
        check_done(h, slot, done, expect, dut._log)
        pending = int(dut.u_lseq.u_rd.pending_q.value)
        assert pending == 0, f"sector {index}: pending-write bits {pending:036x} after its done"
    assert hard_unloads == {True, False}, "both unload kinds must be exercised"
    share = h.array_stopped / max(h.array_cycles, 1)
    dut._log.info("llr array stopped on %.1f%% of cycles, %d reads after convergence",
                  100 * share, late_reads[0])
    assert late_reads[0], "no sector converged with a layer partly read"
    assert 0.15 < share < 0.3, f"llr array stopped on {100 * share:.1f}% of cycles"



async def wait_signal(h, name, limit):
    for _ in range(limit):
        if int(getattr(h.dut, name).value):
            return
        await FallingEdge(h.dut.clk)
    raise AssertionError(f"watchdog: {name} not seen within {limit} cycles")


@cocotb.test()
async def test_kill_near_done(dut):
    """A kill while the converged result leaves, as the done is formed and once it is offered."""
    h = await setup(dut, 19)
    rng = np.random.default_rng(19)
    answers = []
    for when in ("unload", "finish", "offered") * 2:
        lc = noisy_codeword(rng, 8, 2.0)
        expect = decode(lc, 8, False, 1)
        h.load(3, lc)
        h.go(3, 8, False, 1)
        if when == "unload":
            await wait_phase(h, PH_UNLOAD, cycle_limit(8))
            await ClockCycles(dut.clk, 40)
        elif when == "finish":
            await wait_phase(h, PH_FINISH, cycle_limit(8))
        else:
            await wait_signal(h, "dec_cdone_valid", cycle_limit(8))
        h.kill(3)
        done = await h.wait_done(cycle_limit(8))
        if done["killed"]:
            assert done["slot"] == 3 and not done["converged"], f"kill at {when}: {done}"
            assert when != "offered", "a kill after the done was offered changed it"
        else:
            assert when != "unload", "a kill during the unload was dropped"
            check_done(h, 3, done, expect)
        answers.append((when, done["killed"]))
        await ClockCycles(dut.clk, 20)
        assert not h.dones, f"a second done after a kill at {when}"
        assert int(dut.u_lseq.u_rd.pending_q.value) == 0, "scoreboard not empty after a kill"
        lc = noisy_codeword(rng, 8, 2.0)
        await run_sector(h, 0, lc, 8, False, 1)
    dut._log.info("kill answers %s", answers)


def layer_degree(code, position):
    return len(code.column_order[code.layer_order[position]])


async def wait_read(h, layer, iteration, position, limit):
    """Waits for the read stream to reach a position of a layer in an iteration."""
    rd = h.dut.u_lseq.u_rd
    for _ in range(limit):
        if (int(rd.rd_layer_q.value) == layer and int(rd.rd_iter_q.value) == iteration
                and int(rd.rd_pos_q.value) >= position):
            return
        await FallingEdge(h.dut.clk)
    raise AssertionError(f"watchdog: layer {layer} of iteration {iteration} not read")


@cocotb.test()
async def test_code_b_sectors(dut):
    """Code-B sectors that converge after two or more iterations, fail the sweep or run out."""
    h = await setup(dut, 21)
    rng = np.random.default_rng(21)
    code = code_b()
    offset = 1
    cases = [
        (converging_sector(rng, 2, 6, offset, code), 10, False),
        (converging_sector(rng, 2, 8, offset, code), 10, True),
        (noisy_codeword(rng, 8, 4.5, code), 4, False),
        (noisy_codeword(rng, 8, 4.5, code), 3, True),
        (noisy_codeword(rng, 12, 0, code), 6, False),
        (converging_sector(rng, 3, 8, offset, code), 12, False),
    ]
    expects = []
    for slot, (lc, budget, final) in enumerate(cases):
        expects.append(decode(lc, budget, final, offset, code=code))
        h.load(slot, lc)
        h.go(slot, budget, final, offset, code=code)
    for slot, (lc, budget, final) in enumerate(cases):
        done = await h.wait_done(cycle_limit(budget))
        check_done(h, slot, done, expects[slot], dut._log, code)
    kinds = {(e.converged, e.extrinsic is None, e.swept) for e in expects}
    assert (True, True, False) in kinds and (False, False, False) in kinds, kinds
    assert any(e.swept and e.unsat for e in expects), "no failed sweep"
    assert max(e.iterations for e in expects if e.converged) >= 2
    assert all(e.crc_ok for e in expects if e.converged), "a converged sector with a bad crc"


@cocotb.test()
async def test_code_b_wrong_crc(dut):
    """A code-B codeword whose dataword CRC does not match converges and is miscorrected."""
    h = await setup(dut, 22)
    rng = np.random.default_rng(22)
    code = code_b()
    info = rng.integers(0, 2, code.k, dtype=np.uint8)
    bits = code.encode_bits(info)
    noise = rng.normal(0.0, 2.0, N)
    lc = np.clip(np.round(8 * (1 - 2 * bits.astype(int)) + noise), -32, 31).astype(int)
    done, expect = await run_sector(h, 3, lc, 8, False, 1, log=dut._log, code=code)
    assert expect.converged and expect.crc_ok is False


@cocotb.test()
async def test_code_b_kill_at_wrap(dut):
    """Kills as code B's last layer ends and as the next iteration's first layer reads."""
    h = await setup(dut, 23)
    rng = np.random.default_rng(23)
    code = code_b()
    last = LAYERS_B - 1
    points = ((last, 1, layer_degree(code, last) - 3), (0, 2, 1), (last, 2, 5))
    for layer, iteration, position in points:
        lc = noisy_codeword(rng, 8, 4.5, code)
        h.load(4, lc)
        h.go(4, 8, False, 1, code=code)
        await wait_read(h, layer, iteration, position, cycle_limit(8))
        if layer == 0:
            slot = int(dut.u_lseq.u_rd.rd_slot_q.value)
            assert slot == 1, f"first layer of iteration 2 in slot {slot} after 15 layers"
        h.kill(4)
        done = await h.wait_done(cycle_limit(8))
        assert done["killed"] == 1 and done["slot"] == 4, f"kill at layer {layer}: {done}"
        assert int(dut.u_lseq.u_rd.pending_q.value) == 0, "scoreboard not empty after a kill"
        dut._log.info("kill at layer %d of iteration %d answered at cycle %d", layer, iteration,
                      done["cycle"])
        lc = converging_sector(rng, 2, 6, 1, code)
        await run_sector(h, 0, lc, 10, False, 1, log=dut._log, code=code)
        lc = noisy_codeword(rng, 8, 3.0)
        await run_sector(h, 1, lc, 8, False, 1, log=dut._log)


@cocotb.test()
async def test_mixed_codes(dut):
    """Gos of both codes back to back, with the same idle gap between any two invocations."""
    h = await setup(dut, 24)
    rng = np.random.default_rng(24)
    code_a = default_code()
    gaps = []

    async def watch_gaps():
        idle = None
        previous = 0
        while True:
            await FallingEdge(dut.clk)
            phase = int(dut.u_lseq.phase_q.value)
            if phase == 0 and previous == PH_FINISH:
                idle = 1
            elif phase == 0 and idle is not None:
                idle += 1
            elif phase != 0 and idle is not None:
                gaps.append(idle)
                idle = None
            previous = phase

    cocotb.start_soon(watch_gaps())
    offset = 2
    sequence = [
        (code_a, converging_sector(rng, 2, 6, offset), 10, False),
        (code_a, noisy_codeword(rng, 8, 4.5), 3, False),
        (code_b(), converging_sector(rng, 2, 6, offset, code_b()), 10, False),
        (code_a, noisy_codeword(rng, 8, 2.5), 10, True),
        (code_b(), noisy_codeword(rng, 8, 4.5, code_b()), 3, True),
        (code_b(), noisy_codeword(rng, 8, 4.5, code_b()), 2, False),
    ]
    before_a = perf_counters(dut)
    before_b = perf_counters_b(dut)
    expects = []
    for slot, (code, lc, budget, final) in enumerate(sequence):
        expects.append(decode(lc, budget, final, offset, code=code))
        h.load(slot, lc)
        h.go(slot, budget, final, offset, code=code)
    for slot, (code, lc, budget, final) in enumerate(sequence):
        done = await h.wait_done(cycle_limit(budget))
        check_done(h, slot, done, expects[slot], dut._log, code)
    dut._log.info("idle cycles between invocations %s", gaps)
    assert len(gaps) == len(sequence) - 1, f"{len(gaps)} gaps measured"
    assert len(set(gaps)) == 1, f"idle gaps {gaps} differ between codes"
    per_a, layers_a = cycles_per_iteration(dut, before_a)
    per_b, layers_b = cycles_per_iteration(dut, before_b, perf_counters_b, LAYERS_B)
    assert layers_a > 0 and layers_b > 0, "layers of a code not counted"
    assert per_a <= 480 and per_b <= 480, f"{per_a:.1f} and {per_b:.1f} cycles per iteration"


@cocotb.test()
async def test_code_b_cycles_per_iteration(dut):
    """Code B averages at most 480 cycles per iteration, counted apart from code A."""
    h = await setup(dut, 25, stop_rate=0.0)
    rng = np.random.default_rng(25)
    code = code_b()
    lc = noisy_codeword(rng, 8, 4.5, code)
    before_a = perf_counters(dut)
    before_b = perf_counters_b(dut)
    _, expect = await run_sector(h, 0, lc, 6, False, 1, log=dut._log, code=code)
    assert not expect.converged and expect.iterations == 6
    per_iteration, layers = cycles_per_iteration(dut, before_b, perf_counters_b, LAYERS_B)
    assert perf_counters(dut) == before_a, "code A's counters moved in a code-B invocation"

    # every layer but the first of the invocation is counted, and each of its
    # circulants takes a cycle at least
    assert layers == 6 * LAYERS_B - 1, f"{layers} layers counted in 6 iterations"
    degrees = [layer_degree(code, index % LAYERS_B) for index in range(layers)]
    cycles = perf_counters_b(dut)[0] - before_b[0]
    assert cycles >= sum(degrees), f"{cycles} cycles for {sum(degrees)} circulants"
    assert per_iteration <= 480, f"{per_iteration:.1f} cycles per iteration"

    lc = noisy_codeword(rng, 8, 4.5)
    before_a = perf_counters(dut)
    before_b = perf_counters_b(dut)
    _, expect = await run_sector(h, 1, lc, 2, False, 1, log=dut._log)
    assert not expect.converged and expect.iterations == 2
    assert perf_counters_b(dut) == before_b, "code B's counters moved in a code-A invocation"
    layers = perf_counters(dut)[1] - before_a[1]
    assert layers == 2 * LAYERS - 1, f"{layers} layers of code A counted in 2 iterations"



@cocotb.test()
async def test_code_b_codeword_at_cap(dut):
    """A code-B sector that becomes a codeword in its last budgeted iteration converges by the sweep."""
    h = await setup(dut, 26)
    rng = np.random.default_rng(26)
    code = code_b()
    for _ in range(20):
        lc = noisy_codeword(rng, 8, 3.2, code)
        free = decode(lc, 20, False, 1, code=code)
        if free.stopped and free.iterations >= 2:
            break
    else:
        raise AssertionError("no code-B sector found that stops after two or more iterations")
    budget = free.iterations
    expect = decode(lc, budget, True, 1, code=code)
    assert expect.swept and expect.converged and expect.iterations == budget
    await run_sector(h, 1, lc, budget, True, 1, expect=expect, log=dut._log, code=code)


@cocotb.test()
async def test_code_b_kill_phases(dut):
    """Kills of code-B invocations in the load, the sweep and both unloads, each followed by a clean sector."""
    h = await setup(dut, 27)
    rng = np.random.default_rng(27)
    code = code_b()
    windows = ((PH_LOAD, 40, 8, False), (PH_SWEEP, 100, 2, True), (PH_UNLOAD, 30, 2, False),
               (PH_UNLOAD, 60, 3, True))
    for phase, delay, budget, final in windows:
        lc = noisy_codeword(rng, 8, 4.5, code)
        h.load(4, lc)
        h.go(4, budget, final, 1, code=code)
        await wait_phase(h, phase, cycle_limit(budget))
        await ClockCycles(dut.clk, delay)
        assert int(dut.u_lseq.phase_q.value) == phase, "kill window missed"
        h.kill(4)
        done = await h.wait_done(cycle_limit(budget))
        assert done["killed"] == 1 and done["slot"] == 4, f"kill in phase {phase}: {done}"
        assert not h.read_queue, "responses outstanding after a killed done"
        assert int(dut.u_lseq.u_rd.pending_q.value) == 0, "scoreboard not empty after a kill"
        lc = noisy_codeword(rng, 8, 3.0, code)
        await run_sector(h, 0, lc, 8, True, 1, log=dut._log, code=code)
