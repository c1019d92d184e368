import os
import random
import re
from collections import deque
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from mtmodel import detector
from mtmodel.params import MODE_JOINT, MODE_READER0, MODE_READER1, MODE_UNUSED, ParamSet

ROOT = Path(__file__).resolve().parents[4]


def read_params(path):
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        name, expression = match.groups()
        expression = re.sub(r"\d+'[dD](\d+)", r"\1", expression)
        expression = re.sub(r"\d+'[bB]([01]+)", lambda m: str(int(m.group(1), 2)), expression)
        try:
            values[name] = int(eval(expression, {}, dict(values)))
        except Exception:
            pass
    return values


P = read_params(ROOT / "rtl" / "include" / "mt_params.vh")
BANKS = P["NUM_BANKS"]
BLOCKS = P["BLOCKS"]
GROUP = P["GROUP_LANES"]
N = P["SECTOR_BITS"]
SMP_W = P["SAMPLE_ERASED_W"]
LLR_W = P["LLR_W"]
SMP_WORD_W = P["SMP_WORD_W"]
SMP_READER_W = P["SMP_READER_W"]
LLR_WORD_W = P["LLR_WORD_W"]
BLOCK_W = P["BLOCK_W"]
SLOT_W = P["SLOT_W"]
PASS_LIMIT = 2560
WINDOW = 2304
SUB = 64
SLOTS = 6
WATCHDOG = 4000
# 1 runs every test with the engine clocks running, as CLOCK_CTRL.ENGINE_CLOCKS_ON does
CLOCKS_ON = int(os.environ.get("DET_ENGINE_CLOCKS_ON", "0"))


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def word_index(n):
    block = n >> 8
    lane = n & 255
    group = lane >> 5
    return (group + block) % BANKS, block, lane & 31


class SlotArrays:
    """Sample and LLR arrays of mt_sbuf, as seen on the detector ports."""

    def __init__(self, rng):
        self.rng = rng
        self.samples = {}
        self.llrs = {}

    def _word(self, store, bank, address, width):
        if (bank, address) not in store:
            store[(bank, address)] = self.rng.getrandbits(width)
        return store[(bank, address)]

    @staticmethod
    def _pack(values, width):
        words = {}
        mask = (1 << width) - 1
        for n, value in enumerate(values):
            bank, block, lane = word_index(n)
            words.setdefault((bank, block), 0)
            words[(bank, block)] |= (int(value) & mask) << (width * lane)
        return words

    def load_samples(self, slot, samples, erased, samples1=None, erased1=None):
        """Reader 0 in the low half of each word, reader 1 above it, random where not given."""
        words = {}
        for reader, (values, flags) in enumerate(((samples, erased), (samples1, erased1))):
            if values is None:
                lanes = [self.rng.getrandbits(SMP_W) for _ in range(N)]
            else:
                lanes = [(int(r) & 63) | (64 if e else 0) for r, e in zip(values, flags)]
            for key, word in self._pack(lanes, SMP_W).items():
                words[key] = words.get(key, 0) | word << (SMP_READER_W * reader)
        for (bank, block), word in words.items():
            self.samples[(bank, slot * BLOCKS + block)] = word

    def load_llrs(self, slot, values):
        for (bank, block), word in self._pack(values, LLR_W).items():
            self.llrs[(bank, slot * BLOCKS + block)] = word

    def scramble_llrs(self, slot):
        for bank in range(BANKS):
            for block in range(BLOCKS):
                self.llrs[(bank, slot * BLOCKS + block)] = self.rng.getrandbits(LLR_WORD_W)

    def read_llrs(self, slot):
        out = np.zeros(N, dtype=np.int64)
        for n in range(N):
            bank, block, lane = word_index(n)
            word = self.llrs[(bank, slot * BLOCKS + block)]
            out[n] = signed(field(word, LLR_W * lane, LLR_W), LLR_W)
        return out

    def read(self, store, request, width):
        slot = field(request, P["BA_SLOT_LSB"], SLOT_W)
        enables = field(request, P["BA_EN_LSB"], BANKS)
        data = 0
        for bank in range(BANKS):
            if enables >> bank & 1:
                block = field(request, P["BA_BLOCKS_LSB"] + BLOCK_W * bank, BLOCK_W)
                assert block < BLOCKS, f"read of block {block}"
                data |= self._word(store, bank, slot * BLOCKS + block, width) << (width * bank)
            else:
                data |= self.rng.getrandbits(width) << (width * bank)
        return data

    def write(self, request):
        slot = field(request, P["BA_SLOT_LSB"], SLOT_W)
        enables = field(request, P["BA_EN_LSB"], BANKS)
        for bank in range(BANKS):
            if enables >> bank & 1:
                block = field(request, P["BA_BLOCKS_LSB"] + BLOCK_W * bank, BLOCK_W)
                assert block < BLOCKS, f"write of block {block}"
                word = field(request, P["BA_REQ_W"] + LLR_WORD_W * bank, LLR_WORD_W)
                self.llrs[(bank, slot * BLOCKS + block)] = word


class Bench:
    def __init__(self, dut, seed, stop_rate=0.05, clocks_on=CLOCKS_ON):
        self.dut = dut
        self.clocks_on = clocks_on
        self.rng = random.Random(seed)
        self.mem = SlotArrays(self.rng)
        self.stop_rate = stop_rate
        self.cycle = 0
        self.dones = []
        self.go_cycles = []
        self.writes = []
        self.requests = {"sample": 0, "llr": 0, "write": 0}
        self.go_pending = None
        self.kill_pending = None
        self.kill_cycles = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("sch_dgo_valid", "sch_kill_det_valid", "sbf_srd_rsp_valid",
                     "sbf_dlrd_rsp_valid", "det_srd_req_stop", "det_lrd_req_stop",
                     "det_lwr_stop", "det_ddone_stop"):
            getattr(dut, name).value = 0
        dut.engine_clocks_on.value = self.clocks_on
        dut.sch_dgo_data.value = 0
        dut.sch_kill_det_data.value = 0
        dut.sbf_srd_rsp_data.value = 0
        dut.sbf_dlrd_rsp_data.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.agent())

    def stop(self):
        return 1 if self.rng.random() < self.stop_rate else 0

    async def agent(self):
        dut = self.dut
        sample_rsp = deque()
        llr_rsp = deque()
        last_ready = {"sample": 0, "llr": 0}
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            now = self.cycle

            # requests, stopped now and then
            stops = {}
            for name in ("det_srd_req", "det_lrd_req", "det_lwr", "det_ddone"):
                stops[name] = self.stop()
                getattr(dut, name + "_stop").value = stops[name]

            if int(dut.det_lwr_valid.value) and not stops["det_lwr"]:
                request = dut.det_lwr_data.value.to_unsigned()
                self.mem.write(request)
                self.writes.append(now)
                self.requests["write"] += 1
            for kind, name, store, width, queue in (
                    ("sample", "det_srd_req", self.mem.samples, SMP_WORD_W, sample_rsp),
                    ("llr", "det_lrd_req", self.mem.llrs, LLR_WORD_W, llr_rsp)):
                if int(getattr(dut, name + "_valid").value) and not stops[name]:
                    request = getattr(dut, name + "_data").value.to_unsigned()
                    ready = max(last_ready[kind] + 1, now + 2 + self.rng.randint(0, 1))
                    last_ready[kind] = ready
                    queue.append((ready, self.mem.read(store, request, width)))
                    self.requests[kind] += 1
            if int(dut.det_ddone_valid.value) and not stops["det_ddone"]:
                data = dut.det_ddone_data.value.to_unsigned()
                self.dones.append((now, field(data, P["DDONE_SLOT_LSB"], SLOT_W),
                                   field(data, P["DDONE_KILLED_LSB"], 1)))

            # responses in request order, never stopped by the detector
            for queue, prefix in ((sample_rsp, "sbf_srd_rsp"), (llr_rsp, "sbf_dlrd_rsp")):
                if queue and queue[0][0] <= now:
                    assert not int(getattr(dut, prefix + "_stop").value), "response stopped"
                    getattr(dut, prefix + "_valid").value = 1
                    getattr(dut, prefix + "_data").value = queue.popleft()[1]
                else:
                    getattr(dut, prefix + "_valid").value = 0

            # go and kill
            dut.sch_dgo_valid.value = 0
            if self.go_pending is not None:
                dut.sch_dgo_valid.value = 1
                dut.sch_dgo_data.value = self.go_pending
                if not int(dut.sch_dgo_stop.value):
                    self.go_pending = None
                    self.go_cycles.append(now)
            if self.kill_pending is not None:
                dut.sch_kill_det_valid.value = 1
                dut.sch_kill_det_data.value = self.kill_pending
                self.kill_pending = None
                self.kill_cycles.append(now)
            else:
                dut.sch_kill_det_valid.value = 0

    async def go(self, slot, pass_number, params):
        value = slot | (pass_number << P["DGO_PASS_LSB"])
        value |= (params.to_bus() & ((1 << P["DET_PARAM_W"]) - 1)) << P["DGO_PARAM_LSB"]
        count = len(self.go_cycles)
        self.go_pending = value
        await self.wait(lambda: len(self.go_cycles) > count, "go accepted")
        return self.go_cycles[-1]

    async def kill(self, slot):
        self.kill_pending = slot
        await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def wait(self, condition, what, limit=WATCHDOG):
        start = self.cycle
        while not condition():
            assert self.cycle - start < limit, f"watchdog: no {what} within {limit} cycles"
            await FallingEdge(self.dut.clk)

    async def run_pass(self, slot, pass_number, params):
        count = len(self.dones)
        go_cycle = await self.go(slot, pass_number, params)
        await self.wait(lambda: len(self.dones) > count, "done")
        assert len(self.dones) == count + 1, "more than one done"
        done_cycle, done_slot, killed = self.dones[-1]
        assert done_slot == slot, f"done for slot {done_slot}, expected {slot}"
        assert not killed, "done marked killed without a kill"
        cycles = done_cycle - go_cycle
        self.dut._log.info("pass %d on slot %d took %d cycles", pass_number, slot, cycles)
        assert cycles <= PASS_LIMIT, f"pass took {cycles} cycles, limit {PASS_LIMIT}"
        return cycles


def random_params(rng, oshift=None, oscale=None):
    taps = [rng.randint(4, 14), rng.randint(-4, 12), rng.randint(-6, 6), rng.randint(-4, 4),
            rng.randint(-3, 3)]
    coefs = [[rng.randint(-16, 15), rng.randint(-16, 15)] for _ in range(8)]
    return ParamSet(taps=taps, np=coefs, dshift=rng.randint(0, 7), ashift=rng.randint(0, 7),
                    oshift=rng.randint(0, 15) if oshift is None else oshift,
                    oscale=rng.randint(0, 15) if oscale is None else oscale)


def random_sector(rng, params):
    nprng = np.random.default_rng(rng.getrandbits(32))
    bits = nprng.integers(0, 2, N)
    symbols = 1 - 2 * bits
    ideal = np.convolve(symbols, params.taps)[:N]
    noise = nprng.normal(0.0, rng.uniform(1.0, 8.0), N)
    samples = np.clip(np.rint(ideal + noise), -32, 31).astype(np.int64)
    erased = np.zeros(N, dtype=bool)

    # erasure runs, several of them across window and sub-window seams
    seams = [WINDOW * e for e in range(1, 16)] + [SUB * rng.randint(1, N // SUB - 1)
                                                  for _ in range(6)]
    for seam in rng.sample(seams, 8):
        length = rng.randint(1, 90)
        start = max(0, seam - rng.randint(0, length))
        erased[start:start + length] = True
    for _ in range(10):
        start = rng.randint(0, N - 1)
        erased[start:start + rng.randint(1, 20)] = True
    erased[0:rng.randint(0, 3)] = True
    erased[N - rng.randint(0, 3):] = True
    samples[erased] = nprng.integers(-32, 32, int(erased.sum()))
    return samples, erased


def random_apriori(rng):
    nprng = np.random.default_rng(rng.getrandbits(32))
    values = nprng.integers(-31, 32, N)
    values[nprng.random(N) < 0.01] = -32
    return values


def compare(dut, got, expected):
    bad = np.nonzero(got != expected)[0]
    seams = [WINDOW * e + d for e in range(1, 16) for d in (-2, -1, 0, 1)]
    seam_bad = [n for n in seams if got[n] != expected[n]]
    if len(bad):
        for n in bad[:12]:
            dut._log.error("bit %d (engine %d, sub-window %d, position %d): Lc %d, expected %d",
                           n, n // WINDOW, (n % WINDOW) // SUB, n % SUB, got[n], expected[n])
    assert not len(bad), (f"{len(bad)} of {N} Lc values differ, {len(seam_bad)} at window "
                          f"seams, first at bit {bad[0]}")


def seed_of(name):
    return int(os.environ.get("RANDOM_SEED", "1")) * 1000 + sum(map(ord, name))


async def checked_pass(bench, slot, pass_number, params, samples, erased, apriori):
    bench.mem.load_samples(slot, samples, erased)
    if pass_number == 1:
        bench.mem.scramble_llrs(slot)
        apriori = np.zeros(N, dtype=np.int64)
    else:
        bench.mem.load_llrs(slot, apriori)
    expected = detector.detect(samples, erased, apriori, params)
    cycles = await bench.run_pass(slot, pass_number, params)
    compare(bench.dut, bench.mem.read_llrs(slot), expected)
    return cycles


@cocotb.test()
async def pass_one(dut):
    """Pass 1 ignores the LLR array and matches the model at every bit."""
    bench = Bench(dut, seed_of("pass_one"))
    await bench.start()
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    await checked_pass(bench, 2, 1, params, samples, erased, None)
    assert bench.requests["llr"] == 0, "pass 1 read the LLR array"


@cocotb.test()
async def pass_two_apriori(dut):
    """Pass 2 with a-priori values everywhere, seams included."""
    bench = Bench(dut, seed_of("pass_two_apriori"), stop_rate=0.3)
    await bench.start()
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    await checked_pass(bench, 5, 2, params, samples, erased, random_apriori(bench.rng))

    # the next pass of the same slot reads back what this one wrote
    params = random_params(bench.rng, oshift=0)
    apriori = bench.mem.read_llrs(5)
    await checked_pass(bench, 5, 3, params, samples, erased, apriori)


@cocotb.test()
async def kill_then_clean(dut):
    """A kill in mid-pass gives one killed done, then a clean pass matches."""
    bench = Bench(dut, seed_of("kill_then_clean"), stop_rate=0.1)
    await bench.start()
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    apriori = random_apriori(bench.rng)
    bench.mem.load_samples(1, samples, erased)
    bench.mem.load_llrs(1, apriori)

    count = len(bench.dones)
    await bench.go(1, 2, params)
    await ClockCycles(dut.clk, bench.rng.randint(200, 2000))

    # a kill for a slot the detector does not hold is dropped
    await bench.kill(3)
    assert len(bench.dones) == count, "kill of another slot ended the pass"
    await bench.kill(1)
    await bench.wait(lambda: len(bench.dones) > count, "killed done")
    done_cycle, done_slot, killed = bench.dones[-1]
    assert done_slot == 1 and killed, f"expected a killed done for slot 1, got {bench.dones[-1]}"
    writes = len(bench.writes)
    await ClockCycles(dut.clk, 100)
    assert len(bench.dones) == count + 1, "more than one done after the kill"
    assert len(bench.writes) == writes, "LLR write after the killed done"

    # a late kill for the finished slot is dropped too
    await bench.kill(1)
    await ClockCycles(dut.clk, 10)
    assert len(bench.dones) == count + 1, "a dropped kill produced a done"

    await checked_pass(bench, 1, 2, params, samples, erased, apriori)


@cocotb.test()
async def kill_with_go(dut):
    """A kill in the cycle its go is taken still gives exactly one killed done."""
    bench = Bench(dut, seed_of("kill_with_go"))
    await bench.start()
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    bench.mem.load_samples(4, samples, erased)
    bench.mem.scramble_llrs(4)
    await ClockCycles(dut.clk, 3)
    bench.kill_pending = 4
    await bench.go(4, 1, params)
    assert bench.kill_cycles == bench.go_cycles, "go and kill were not taken together"
    await bench.wait(lambda: len(bench.dones) == 1, "killed done")
    assert bench.dones[0][1:] == (4, 1), f"expected a killed done for slot 4, got {bench.dones[0]}"
    assert bench.requests["write"] == 0, "a pass killed with its go wrote LLRs"
    await ClockCycles(dut.clk, 50)
    assert len(bench.dones) == 1, "more than one done"


@cocotb.test()
async def extreme_values(dut):
    """Full-range taps, predictors, samples and a-priori values with the widest shifts and scale."""
    bench = Bench(dut, seed_of("extreme_values"))
    await bench.start()
    rng = bench.rng
    params = ParamSet(taps=[rng.choice([-32, 31]) for _ in range(5)],
                      np=[[rng.choice([-16, 15]), rng.choice([-16, 15])] for _ in range(8)],
                      dshift=0, ashift=7, oshift=rng.randint(0, 15), oscale=15)
    nprng = np.random.default_rng(rng.getrandbits(32))
    samples = nprng.choice([-32, 31], N)
    erased = nprng.random(N) < 0.02
    apriori = nprng.choice([-32, -31, 31], N)
    await checked_pass(bench, 0, 2, params, samples, erased, apriori)


MODE_NAMES = {MODE_READER0: "reader-0 mode", MODE_READER1: "reader-1 mode",
              MODE_JOINT: "joint mode", MODE_UNUSED: "mode 3"}
ERASURE_KINDS = ("reader 0", "reader 1", "both")


def two_reader_params(rng, mode, oshift=None):
    first = random_params(rng, oshift=oshift)
    second = random_params(rng)
    return ParamSet(taps=first.taps, np=first.np, dshift=first.dshift, ashift=first.ashift,
                    oshift=first.oshift, oscale=first.oscale, mode=mode, taps1=second.taps,
                    np1=second.np, dshift1=second.dshift)


def erasure_runs(rng):
    erased = np.zeros(N, dtype=bool)
    seams = [WINDOW * e for e in range(1, 16)] + [SUB * rng.randint(1, N // SUB - 1)
                                                  for _ in range(6)]
    for seam in rng.sample(seams, 6):
        length = rng.randint(1, 90)
        start = max(0, seam - rng.randint(0, length))
        erased[start:start + length] = True
    for _ in range(8):
        start = rng.randint(0, N - 1)
        erased[start:start + rng.randint(1, 20)] = True
    erased[0:rng.randint(0, 3)] = True
    erased[N - rng.randint(0, 3):] = True
    return erased


def two_reader_sector(rng, params, kind):
    """Both readers over one track, erased on reader 0, on reader 1, or on both."""
    nprng = np.random.default_rng(rng.getrandbits(32))
    symbols = 1 - 2 * nprng.integers(0, 2, N)
    samples = []
    for taps in (params.taps, params.taps1):
        ideal = np.convolve(symbols, taps)[:N]
        noise = nprng.normal(0.0, rng.uniform(1.0, 8.0), N)
        samples.append(np.clip(np.rint(ideal + noise), -32, 31).astype(np.int64))
    erased = [np.zeros(N, dtype=bool), np.zeros(N, dtype=bool)]
    if kind in ("reader 0", "both"):
        erased[0] |= erasure_runs(rng)
    if kind in ("reader 1", "both"):
        erased[1] |= erasure_runs(rng)
    if kind == "both":
        # runs erased in both readers at once
        common = erasure_runs(rng)
        erased[0] |= common
        erased[1] |= common
    for reader in range(2):
        samples[reader][erased[reader]] = nprng.integers(-32, 32, int(erased[reader].sum()))
    return samples[0], erased[0], samples[1], erased[1]


async def checked_two_reader_pass(bench, slot, pass_number, params, sector, apriori):
    """A pass with both readers in the slot; reader 1 is random where the mode ignores it."""
    samples, erased, samples1, erased1 = sector
    if params.detector_mode == MODE_READER0:
        samples1 = erased1 = None
    bench.mem.load_samples(slot, samples, erased, samples1, erased1)
    if pass_number == 1:
        bench.mem.scramble_llrs(slot)
        apriori = np.zeros(N, dtype=np.int64)
    else:
        bench.mem.load_llrs(slot, apriori)
    expected = detector.detect(samples, erased, apriori, params, samples1, erased1)
    cycles = await bench.run_pass(slot, pass_number, params)
    compare(bench.dut, bench.mem.read_llrs(slot), expected)
    return cycles


async def run_mode(dut, name, mode):
    bench = Bench(dut, seed_of(name), stop_rate=0.1)
    await bench.start()
    cycles = []
    for slot, kind in enumerate(ERASURE_KINDS):
        params = two_reader_params(bench.rng, mode)
        sector = two_reader_sector(bench.rng, params, kind)
        dut._log.info("%s, erasures on %s", MODE_NAMES[mode], kind)
        cycles.append(await checked_two_reader_pass(bench, slot, 1, params, sector, None))
        cycles.append(await checked_two_reader_pass(bench, slot, 2, params, sector,
                                                    random_apriori(bench.rng)))
    dut._log.info("%s: pass cycles from %d to %d, limit %d", MODE_NAMES[mode], min(cycles),
                  max(cycles), PASS_LIMIT)


@cocotb.test()
async def mode_reader0(dut):
    """Reader-0 mode ignores reader 1's random lanes, on pass 1 and with a-priori values."""
    await run_mode(dut, "mode_reader0", MODE_READER0)


@cocotb.test()
async def mode_reader1(dut):
    """Reader-1 mode uses reader 1's samples, flags, target, predictors and DSHIFT alone."""
    await run_mode(dut, "mode_reader1", MODE_READER1)


@cocotb.test()
async def mode_joint(dut):
    """Joint mode sums both readers' distances, with either or both readers erased."""
    await run_mode(dut, "mode_joint", MODE_JOINT)


@cocotb.test()
async def mode_unused(dut):
    """The unused mode 3 acts as reader 0 alone."""
    await run_mode(dut, "mode_unused", MODE_UNUSED)


@cocotb.test()
async def mode_of_each_go(dut):
    """Back-to-back passes of one slot each run in the mode their own go carries."""
    bench = Bench(dut, seed_of("mode_of_each_go"), stop_rate=0.3)
    await bench.start()
    params = two_reader_params(bench.rng, MODE_JOINT)
    sector = two_reader_sector(bench.rng, params, "both")
    for pass_number, mode in enumerate((MODE_JOINT, MODE_READER0, MODE_READER1, MODE_JOINT,
                                        MODE_UNUSED, MODE_READER1), start=1):
        params = two_reader_params(bench.rng, mode, oshift=0)
        apriori = None if pass_number == 1 else bench.mem.read_llrs(3)
        await checked_two_reader_pass(bench, 3, pass_number, params, sector, apriori)


@cocotb.test()
async def extreme_joint(dut):
    """Full-range values in both readers give the widest joint branch metrics."""
    bench = Bench(dut, seed_of("extreme_joint"))
    await bench.start()
    rng = bench.rng

    def full_range_taps():
        return [rng.choice([-32, 31]) for _ in range(5)]

    def full_range_predictors():
        return [[rng.choice([-16, 15]), rng.choice([-16, 15])] for _ in range(8)]

    params = ParamSet(taps=full_range_taps(), np=full_range_predictors(), dshift=0, ashift=7,
                      oshift=rng.randint(0, 15), oscale=15, mode=MODE_JOINT,
                      taps1=full_range_taps(), np1=full_range_predictors(), dshift1=0)
    nprng = np.random.default_rng(rng.getrandbits(32))
    sector = (nprng.choice([-32, 31], N), nprng.random(N) < 0.02, nprng.choice([-32, 31], N),
              nprng.random(N) < 0.02)
    apriori = nprng.choice([-32, -31, 31], N)
    await checked_two_reader_pass(bench, 0, 2, params, sector, apriori)


CLOCK_SETTINGS = {0: "engine clocks gated", 1: "engine clocks running"}


@cocotb.test()
async def clocks_gated_and_running(dut):
    """The same pass with the engine clocks gated and running gives the same LLRs, the model's."""
    bench = Bench(dut, seed_of("clocks_gated_and_running"), stop_rate=0.1)
    await bench.start()
    params = two_reader_params(bench.rng, MODE_JOINT)
    sector = two_reader_sector(bench.rng, params, "both")
    apriori = random_apriori(bench.rng)
    results = {}
    for clocks_on in (0, 1, 0):
        dut.engine_clocks_on.value = clocks_on
        await checked_two_reader_pass(bench, 2, 2, params, sector, apriori)
        results.setdefault(clocks_on, []).append(bench.mem.read_llrs(2))
    for got in results[1] + results[0][1:]:
        assert np.array_equal(got, results[0][0]), "LLRs differ between gated and running clocks"


@cocotb.test()
async def kill_then_go(dut):
    """A kill followed at once by the next go, late and early in the pass, clocks gated and running."""
    bench = Bench(dut, seed_of("kill_then_go"), stop_rate=0.1)
    await bench.start()
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    apriori = random_apriori(bench.rng)
    next_params = random_params(bench.rng)
    next_samples, next_erased = random_sector(bench.rng, next_params)
    bench.mem.load_samples(1, samples, erased)
    bench.mem.load_llrs(1, apriori)
    clean = await checked_pass(bench, 1, 2, params, samples, erased, apriori)
    expected = detector.detect(next_samples, next_erased, np.zeros(N, dtype=np.int64), next_params)

    # kills in the first two periods, when only forward and warm-up issues are in
    # flight, then from the middle of the pass to past its done, so that every
    # state meets one
    delays = [40, 90, bench.rng.randint(100, clean - 100)] + [clean - d for d in (40, 20, 10, 5, 2, 0)]
    results = {}
    for delay in delays:
        for clocks_on in (0, 1):
            dut.engine_clocks_on.value = clocks_on
            bench.mem.load_llrs(1, apriori)
            count = len(bench.dones)
            await bench.go(1, 2, params)
            await ClockCycles(dut.clk, delay)
            next_value = 3 | (1 << P["DGO_PASS_LSB"])
            next_value |= (next_params.to_bus() & ((1 << P["DET_PARAM_W"]) - 1)) << P["DGO_PARAM_LSB"]
            bench.mem.load_samples(3, next_samples, next_erased)
            bench.mem.scramble_llrs(3)
            bench.kill_pending = 1
            bench.go_pending = next_value
            await bench.wait(lambda: len(bench.dones) >= count + 2, "done of the next pass")
            first, second = bench.dones[count], bench.dones[count + 1]
            assert first[1] == 1, f"first done for slot {first[1]}, expected 1"
            assert second[1:] == (3, 0), f"expected a clean done for slot 3, got {second}"
            got = bench.mem.read_llrs(3)
            compare(dut, got, expected)
            results.setdefault(delay, []).append(got)
        assert np.array_equal(*results[delay]), f"LLRs differ with the kill {delay} cycles in"


async def toggle_clocks(bench, low, high):
    while True:
        await ClockCycles(bench.dut.clk, bench.rng.randint(low, high))
        bench.dut.engine_clocks_on.value = 1 - int(bench.dut.engine_clocks_on.value)


@cocotb.test()
async def clocks_toggled(dut):
    """ENGINE_CLOCKS_ON toggled in mid-pass and between passes leaves every LLR as the model's."""
    bench = Bench(dut, seed_of("clocks_toggled"), stop_rate=0.1)
    await bench.start()
    toggler = cocotb.start_soon(toggle_clocks(bench, 1, 400))
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    await checked_pass(bench, 0, 1, params, samples, erased, None)
    await checked_pass(bench, 0, 2, params, samples, erased, bench.mem.read_llrs(0))
    toggler.cancel()


@cocotb.test()
async def go_after_reset(dut):
    """A go waiting at the end of reset is taken in the first cycles and matches the model."""
    bench = Bench(dut, seed_of("go_after_reset"))
    params = random_params(bench.rng)
    samples, erased = random_sector(bench.rng, params)
    bench.mem.load_samples(4, samples, erased)
    bench.mem.scramble_llrs(4)
    expected = detector.detect(samples, erased, np.zeros(N, dtype=np.int64), params)
    value = 4 | (1 << P["DGO_PASS_LSB"])
    value |= (params.to_bus() & ((1 << P["DET_PARAM_W"]) - 1)) << P["DGO_PARAM_LSB"]
    bench.go_pending = value
    await bench.start()
    await bench.wait(lambda: len(bench.dones) == 1, "done")
    assert bench.go_cycles[0] <= 2, f"go taken {bench.go_cycles[0]} cycles after reset"
    compare(dut, bench.mem.read_llrs(4), expected)
