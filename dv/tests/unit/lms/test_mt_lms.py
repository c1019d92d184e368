import random
import re
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from mtmodel import lms  # noqa: E402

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
FRAC = P["LMS_FRAC"]
SETS = P["NP_SETS"]
COEF_W = P["COEF_W"]
NP_W = P["NP_W"]
TAP_W = P["TAP_W"]
TAPS = P["TAPS"]
BLOCKS = P["INFO_BLOCKS"]
# information blocks of a code-A and a code-B sector
CODE_BLOCKS = (BLOCKS, P["INFO_BLOCKS_B"])
LANES = P["LANES"]
GROUP_LANES = P["GROUP_LANES"]
GROUPS = LANES // GROUP_LANES
BITS = BLOCKS * LANES
LANE_W = P["SAMPLE_ERASED_W"]
READER_W = P["SMP_READER_W"]
SLOTS = P["NUM_SLOTS_MAX"]
PLACES = P["LMS_PLACES"]
EPOCH_MASK = (1 << P["LMS_EPOCH_W"]) - 1
Q_LOW = -16 << FRAC
Q_HIGH = 15 << FRAC

# go to landing of one sector with the arrays busy, from the feature's targets
TRAINING_BUDGET = 2300
# a go that finds a free place is taken within this many cycles
GO_WAIT_LIMIT = 8

# worst traffic of the other array requesters, from the sample buffer's read bounds
ARRAY_LATENCY = 3
PASS_CYCLES = (2460, 2500)
PASS_START_BUSY = (17, 21)
PERIOD_CYCLES = 64
PERIOD_BUSY = 5
UNLOAD_BUSY = (128, 138)
UNLOAD_GAP = 150
TRAINING_SPAN = 2150


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


def pack_np(pairs):
    word = 0
    for n, (p1, p2) in enumerate(pairs):
        word |= (p1 & 0x1F) << (10 * n) | (p2 & 0x1F) << (10 * n + 5)
    return word


def unpack_np(word):
    return [(signed(field(word, 10 * n, COEF_W), COEF_W), signed(field(word, 10 * n + 5, COEF_W), COEF_W))
            for n in range(SETS)]


def pack_taps(taps):
    return sum((tap & 0x3F) << (TAP_W * i) for i, tap in enumerate(taps))


# model

def zero_state():
    return [(0, 0) for _ in range(SETS)]


def seeded_state(pairs):
    return [(p1 << FRAC, p2 << FRAC) for p1, p2 in pairs]


def as_pairs(values):
    """The model's state or published sets as a list of eight (first, second) integers."""
    array = np.asarray(values, dtype=object).reshape(SETS, 2)
    return [(int(a), int(b)) for a, b in array]


def model_statistics(sector, reader):
    key = ("stats", reader)
    if key not in sector.cache:
        sector.cache[key] = lms.lms_statistics(sector.samples[reader], sector.erased[reader], sector.bits,
                                               sector.taps[reader], lms.info_bits(sector.code))
    return sector.cache[key]


def model_update(state, sector, reader):
    """The model's new state and published sets for one reader of a sector."""
    stats = model_statistics(sector, reader)
    new_state = as_pairs(lms.lms_update(list(state), stats, sector.mu, frac=FRAC))
    return new_state, as_pairs(lms.lms_publish(new_state, frac=FRAC))


# sector data

class Sector:
    number = 0

    def __init__(self, slot, readers, mu, epoch, taps, samples, erased, bits):
        Sector.number += 1
        self.name = f"sector {Sector.number} (slot {slot}, readers {readers:02b}, mu {mu})"
        self.slot = slot
        self.readers = readers
        self.mu = mu
        self.epoch = epoch
        self.taps = taps
        self.samples = samples
        self.erased = erased
        self.bits = bits
        self.code = 0
        self.cache = {}
        self.go_queued = None
        self.go_cycle = None
        self.last_response = None
        self.publish_cycle = None
        self.land_cycle = None
        self.expected = None
        self.answer_cycle = None
        self.landed = None
        self.done_cycle = None
        self.sample_reads = 0
        self.hd_reads = 0

        lanes = (erased.astype(np.int64) << 6) | (samples.astype(np.int64) & 0x3F)
        self.lanes = lanes.reshape(2, BLOCKS, GROUPS, GROUP_LANES)
        packed = np.packbits(bits.astype(np.uint8).reshape(BLOCKS, LANES), axis=1, bitorder="little")
        self.hd_words = [int.from_bytes(row.tobytes(), "little") for row in packed]
        self.sample_words = {}

    def sample_word(self, block, group):
        key = (block, group)
        if key not in self.sample_words:
            word = 0
            for reader in range(2):
                for lane, value in enumerate(self.lanes[reader, block, group]):
                    word |= int(value) << (reader * READER_W + LANE_W * lane)
            self.sample_words[key] = word
        return self.sample_words[key]

    def go_word(self):
        return (self.slot << P["LGO_SLOT_LSB"] | self.readers << P["LGO_READERS_LSB"] | self.mu << P["LGO_MU_LSB"]
                | (self.epoch & EPOCH_MASK) << P["LGO_EPOCH_LSB"] | pack_taps(self.taps[0]) << P["LGO_TAPS0_LSB"]
                | pack_taps(self.taps[1]) << P["LGO_TAPS1_LSB"] | self.code << P["LGO_CODE_LSB"])

    @property
    def blocks(self):
        return CODE_BLOCKS[self.code]


def erasure_mask(gen, style):
    erased = np.zeros(BITS, dtype=bool)
    if style == "none":
        return erased
    if style == "all":
        erased[:] = True
        return erased
    if style == "heavy":
        return gen.random(BITS) < 0.6
    if style == "sparse":
        # a few short windows of samples, many across block and word edges, so that every
        # contributing bit and every set with nothing to add shows in the update
        erased[:] = True
        for _ in range(gen.integers(1, 40)):
            if gen.random() < 0.5:
                edge = int(gen.integers(1, BLOCKS)) * LANES + int(gen.integers(0, GROUPS)) * GROUP_LANES
                start = edge - int(gen.integers(0, 8))
            else:
                start = int(gen.integers(0, BITS - 8))
            erased[start:start + int(gen.integers(3, 9))] = False
        if gen.random() < 0.3:
            erased[:int(gen.integers(4, 10))] = False
        return erased
    if style == "single":
        erased[:] = True
        for _ in range(gen.integers(1, 4)):
            start = int(gen.integers(0, BITS - 3))
            erased[start:start + 3] = False
        return erased
    # runs of every length, and single erasures on block and word edges
    for _ in range(gen.integers(0, 40)):
        start = int(gen.integers(0, BITS))
        erased[start:start + int(gen.geometric(0.15))] = True
    for _ in range(gen.integers(0, 12)):
        edge = int(gen.integers(1, BLOCKS)) * LANES + int(gen.integers(-3, 3))
        erased[edge] = True
    for _ in range(gen.integers(0, 12)):
        edge = int(gen.integers(0, BLOCKS)) * LANES + int(gen.integers(1, GROUPS)) * GROUP_LANES + int(
            gen.integers(-2, 2))
        erased[edge] = True
    for k in range(5):
        if gen.random() < 0.3:
            erased[k] = True
    if gen.random() < 0.3:
        erased[BITS - int(gen.integers(1, 4)):] = True
    return erased


def make_sector(gen, slot, readers, mu, epoch, style="normal", erasures="random"):
    """Random sector data: bits, and for each reader a target, samples and erasures."""
    bits = gen.integers(0, 2, BITS).astype(np.int64)
    if style == "zeros":
        bits[:] = 0
    symbols = 1 - 2 * bits
    taps, samples, erased = [], [], []
    for _ in range(2):
        if style == "extreme":
            target = [int(t) for t in gen.choice([-32, -31, 31, 30, 0], TAPS)]
        elif style == "wild":
            target = [int(t) for t in gen.integers(-32, 32, TAPS)]
        elif style in ("offset", "alternate"):
            target = [int(t) for t in gen.integers(-5, 6, TAPS)]
        elif style == "quiet":
            # no taps beyond the noise terms' reach, so the terms are the noise alone
            target = [int(base + gen.integers(-4, 5)) for base in (10, 12, 2)] + [0, 0]
        else:
            target = [int(np.clip(base + gen.integers(-4, 5), -32, 31)) for base in (10, 12, 2, 0, 0)]
        clean = np.zeros(BITS)
        for i, tap in enumerate(target):
            clean[i:] += tap * symbols[:BITS - i]
        if style == "extreme":
            values = gen.choice([-32, 31], BITS)
        elif style == "quiet":
            values = clean + gen.choice([-1, 0, 0, 0, 1], BITS)
        elif style == "offset":
            values = clean + gen.choice([-6, 6])
        elif style == "alternate":
            values = clean + 6 * (1 - 2 * (np.arange(BITS) % 2))
        else:
            white = gen.normal(0, gen.uniform(1, 6), BITS + 2)
            colour = gen.uniform(-0.9, 0.9, 2)
            noise = white[2:] + colour[0] * white[1:-1] + colour[1] * white[:-2]
            values = clean + noise
        taps.append(target)
        samples.append(np.clip(np.rint(values), -32, 31).astype(np.int64))
        erased.append(erasure_mask(gen, erasures))
    return Sector(slot, readers, mu, epoch, taps, np.array(samples), np.array(erased), bits)


# array stand-in: one request channel and its response channel

class ArrayPort:
    def __init__(self, bench, name, request, response):
        self.bench = bench
        self.name = name
        self.request = request
        self.response = response
        self.stop_rate = 0.0
        self.busy_rate = 0.0
        self.busy_length = (2, 12)
        self.latency = (1, 3)
        self.outstanding_limit = 6
        self.traffic = None
        self.clear()

    def clear(self):
        self.pending = deque()
        self.current = None
        self.busy_left = 0
        self.stop_now = 0
        self.held_request = None
        self.last_served = 0
        self.worst_wait = 0

    def drive(self, cycle):
        bench = self.bench
        rng = bench.rng
        if self.busy_left > 0:
            self.busy_left -= 1
        elif rng.random() < self.busy_rate:
            self.busy_left = rng.randint(*self.busy_length)
        self.stop_now = int(self.busy_left > 0 or rng.random() < self.stop_rate
                            or len(self.pending) >= self.outstanding_limit)
        bench.put(getattr(bench.dut, f"{self.request}_stop"), self.stop_now)
        if self.current is None and self.pending and self.pending[0][0] <= cycle:
            self.current = self.pending.popleft()
        bench.put(getattr(bench.dut, f"{self.response}_valid"), int(self.current is not None))
        if self.current is not None:
            bench.put(getattr(bench.dut, f"{self.response}_data"), self.current[1])

    def serve(self, cycle):
        """One read a cycle, in order, in the first cycle the other requesters leave free."""
        served = max(cycle, self.last_served + 1)
        while self.traffic.busy(served):
            served += 1
        self.last_served = served
        return served + ARRAY_LATENCY

    def sample(self, cycle, answer):
        bench = self.bench
        dut = bench.dut
        valid = int(getattr(dut, f"{self.request}_valid").value)
        data = int(getattr(dut, f"{self.request}_data").value) if valid else None
        if self.held_request is not None and (not valid or data != self.held_request):
            bench.error(f"{self.name} request dropped or changed while stopped")
        self.held_request = data if valid and self.stop_now else None
        if valid and not self.stop_now:
            word, sector = answer(data)
            if self.traffic is None:
                ready = cycle + bench.rng.randint(*self.latency)
            else:
                ready = self.serve(cycle)
            self.worst_wait = max(self.worst_wait, ready - cycle)
            self.pending.append((ready, word, sector))
        if self.current is not None:
            if int(getattr(dut, f"{self.response}_stop").value):
                bench.error(f"{self.name} response stopped")
            else:
                sector = self.current[2]
                if sector is not None:
                    sector.last_response = cycle
                self.current = None


class DetectorPasses:
    """Sample bank traffic of the detector and the input, as a pass starts every PASS_CYCLES."""

    def __init__(self, rng, first_pass):
        self.rng = rng
        self.first_pass = first_pass
        self.period = rng.randint(*PASS_CYCLES)
        self.start_busy = {}

    def busy(self, cycle):
        index, offset = divmod(cycle - self.first_pass, self.period)
        if index not in self.start_busy:
            self.start_busy[index] = self.rng.randint(*PASS_START_BUSY)
        if offset < self.start_busy[index]:
            return True
        return offset >= PERIOD_CYCLES and offset % PERIOD_CYCLES < PERIOD_BUSY


class DecoderUnloads:
    """Hard-decision array traffic: mt_out reads every other cycle, and two or three unloads of a
    decoded sector fall in one training."""

    def __init__(self, rng, begin):
        count = rng.choice([2, 3])
        share = TRAINING_SPAN // count
        self.windows = []
        for index in range(count):
            start = begin + index * share + rng.randrange(share - UNLOAD_BUSY[1] - UNLOAD_GAP)
            self.windows.append((start, start + rng.randint(*UNLOAD_BUSY)))

    def busy(self, cycle):
        return cycle % 2 == 1 or any(start <= cycle < end for start, end in self.windows)


class LmsBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.gen = np.random.default_rng(rng.randrange(1 << 32))
        self.cycle = 0
        self.errors = []
        self.error_kinds = {}
        self.driven = {}
        self.reset_left = 0
        self.log = dut._log

        self.samples = ArrayPort(self, "sample", "lms_smp_req", "sbf_lsmp_rsp")
        self.decisions = ArrayPort(self, "decision", "lms_hd_req", "sbf_lhd_rsp")
        self.done_stop_rate = 0.0
        self.pub_stop_rate = 0.0
        self.pub_hold = False
        self.lan_delay = (0, 0)
        self.land_times = []
        self.limits = set()
        self._clear()

    def _clear(self):
        self.go_queue = deque()
        self.go_current = None
        self.go_wait = 0
        self.held = []
        self.order = deque()
        self.publish_order = deque()
        self.done_order = deque()
        self.state = [zero_state(), zero_state()]
        # mt_lms only carries the epoch, so every width and the wrap are tried
        self.epoch = self.rng.choice([0, EPOCH_MASK - 1, self.rng.getrandbits(P["LMS_EPOCH_W"])])
        self.writes = []
        self.lan = deque()
        self.lan_current = None
        self.awaiting = None
        self.seed_cycles = []
        self.answer_cycle = 0
        self.write_on_landing = False
        self.pub_seen = None
        self.done_seen = None
        self.done_stop_now = 0
        self.pub_stop_now = 0
        self.place_free_due = None
        self.finished = []
        self.samples.clear()
        self.decisions.clear()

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
        for name in ("sch_lms_go_valid", "sch_lms_go_data", "lms_done_stop", "lms_smp_req_stop",
                     "sbf_lsmp_rsp_valid", "sbf_lsmp_rsp_data", "lms_hd_req_stop", "sbf_lhd_rsp_valid",
                     "sbf_lhd_rsp_data", "lms_pub_stop", "reg_lan_valid", "reg_lan_data"):
            getattr(dut, name).value = 0
        self.reset_left = 3
        cocotb.start_soon(self._run())

    def error(self, text):
        """Keep the first few errors of each kind, so that one frequent error hides no other."""
        kind = re.sub(r"-?\d+", "#", text)[:60]
        self.error_kinds[kind] = self.error_kinds.get(kind, 0) + 1
        if self.error_kinds[kind] <= 3:
            self.errors.append(f"cycle {self.cycle}: {text}")
            self.log.error(f"cycle {self.cycle}: {text}")

    # stimulus

    def free_slots(self):
        taken = {sector.slot for sector in self.held} | {sector.slot for sector in self.go_queue}
        if self.go_current is not None:
            taken.add(self.go_current.slot)
        return [slot for slot in range(SLOTS) if slot not in taken]

    def places_taken(self):
        return len(self.held) + len(self.go_queue) + int(self.go_current is not None)

    def sector(self, readers=None, mu=None, epoch=None, style="normal", erasures="random", code=0):
        slot = self.rng.choice(self.free_slots())
        readers = readers if readers is not None else self.rng.choice([1, 2, 3])
        mu = mu if mu is not None else self.rng.randrange(8)
        epoch = self.epoch if epoch is None else epoch
        sector = make_sector(self.gen, slot, readers, mu, epoch, style, erasures)
        sector.code = code
        return sector

    def go(self, sector):
        assert self.places_taken() < PLACES, "the queue holds three sectors"
        sector.go_queued = self.cycle
        self.go_queue.append(sector)
        return sector

    def write(self, seed=0, predictors=None):
        """A write of the control register: a new epoch, and a seed of the readers in seed."""
        if predictors is None:
            predictors = [[(self.rng.randrange(-16, 16), self.rng.randrange(-16, 16)) for _ in range(SETS)]
                          for _ in range(2)]
        self.writes.append((seed, predictors))

    async def step(self, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=20000, text="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {text}")

    async def finished_sector(self, sector, limit=20000):
        await self.until(lambda: sector.done_cycle is not None, limit, sector.name)

    async def idle(self, limit=40000):
        await self.until(lambda: not self.held and not self.go_queue and self.go_current is None
                         and self.awaiting is None and not self.lan and self.lan_current is None, limit, "idle")
        await self.step(20)

    async def reset(self, cycles=3):
        self.reset_left = cycles
        await self.step(cycles + 2)

    # per-cycle drive and sample

    def _drive(self):
        dut = self.dut
        rng = self.rng

        if self.go_current is None and self.go_queue:
            self.go_current = self.go_queue.popleft()
            self.go_wait = 0
        self.put(dut.sch_lms_go_valid, int(self.go_current is not None))
        if self.go_current is not None:
            self.put(dut.sch_lms_go_data, self.go_current.go_word())

        self.samples.drive(self.cycle)
        self.decisions.drive(self.cycle)

        self.done_stop_now = int(rng.random() < self.done_stop_rate)
        self.put(dut.lms_done_stop, self.done_stop_now)
        self.pub_stop_now = int(self.pub_hold or rng.random() < self.pub_stop_rate)
        self.put(dut.lms_pub_stop, self.pub_stop_now)

        if self.lan_current is None and self.lan and self.lan[0][0] <= self.cycle:
            self.lan_current = self.lan.popleft()[1]
        self.put(dut.reg_lan_valid, int(self.lan_current is not None))
        if self.lan_current is not None:
            self.put(dut.reg_lan_data, self.lan_current["word"])

    def _answer_sample(self, data):
        slot = field(data, P["LSR_SLOT_LSB"], 3)
        block = field(data, P["LSR_BLOCK_LSB"], 8)
        group = field(data, P["LSR_GROUP_LSB"], 3)
        sector = self._holder(slot, "sample read")
        blocks = BLOCKS if sector is None else sector.blocks
        if block >= blocks:
            self.error(f"sample read of block {block} of slot {slot}, past the information blocks of its code")
        if sector is None or block >= blocks:
            return self.rng.getrandbits(2 * READER_W), None
        sector.sample_reads += 1
        return sector.sample_word(block, group), sector

    def _answer_decision(self, data):
        slot = field(data, P["HD_SLOT_LSB"], 3)
        block = field(data, P["HD_BLOCK_LSB"], 8)
        sector = self._holder(slot, "decision read")
        blocks = BLOCKS if sector is None else sector.blocks
        if block >= blocks:
            self.error(f"decision read of block {block} of slot {slot}, past the information blocks of its code")
        if sector is None or block >= blocks:
            return self.rng.getrandbits(LANES), None
        sector.hd_reads += 1
        return sector.hd_words[block], sector

    def _holder(self, slot, what):
        for sector in self.held:
            if sector.slot == slot:
                return sector
        self.error(f"{what} of slot {slot}, which is not in training")
        return None

    def _expect(self, sector):
        """The model's update of every trained reader at the state as it stands now, and at the state
        before each seed that came after both the sector's last array response and the last answer."""
        states = [[list(self.state[0]), list(self.state[1])]]
        computed_after = max(sector.last_response or 0, self.answer_cycle)
        for cycle, before in reversed(self.seed_cycles):
            if cycle > computed_after:
                states.append(before)
        choices = []
        for state in states:
            choice = {}
            for reader in range(2):
                if sector.readers >> reader & 1:
                    choice[reader] = model_update(state[reader], sector, reader)
            choices.append(choice)
        return choices

    def _sample(self):
        dut = self.dut

        # training level before this edge's transfers
        training = int(dut.lms_training.value)
        if training != int(bool(self.held)):
            self.error(f"lms_training {training} with {len(self.held)} sectors held")

        place_free = int(dut.lms_place_free.value)
        if place_free != int(self.place_free_due == self.cycle):
            self.error(f"lms_place_free {place_free}, expected {int(self.place_free_due == self.cycle)}")
        if self.place_free_due is not None and self.place_free_due <= self.cycle:
            self.place_free_due = None

        if int(dut.reg_lan_stop.value):
            self.error("reg_lan_stop asserted")

        # go
        if self.go_current is not None:
            if not int(dut.sch_lms_go_stop.value):
                sector = self.go_current
                sector.go_cycle = self.cycle
                self.held.append(sector)
                self.publish_order.append(sector)
                self.done_order.append(sector)
                self.go_current = None
            else:
                self.go_wait += 1
                if self.go_wait == GO_WAIT_LIMIT and len(self.held) < PLACES:
                    self.error(f"go of {self.go_current.name} stopped {GO_WAIT_LIMIT} cycles with "
                               f"{len(self.held)} places taken")

        # arrays
        self.samples.sample(self.cycle, self._answer_sample)
        self.decisions.sample(self.cycle, self._answer_decision)

        # publish
        pub_valid = int(dut.lms_pub_valid.value)
        if pub_valid:
            data = int(dut.lms_pub_data.value)
            if self.pub_seen is None:
                self._check_publish(data)
            elif data != self.pub_seen[1]:
                self.error("publish changed while stopped")
            if not self.pub_stop_now:
                self._land(self.pub_seen[0], data)
                self.pub_seen = None
        elif self.pub_seen is not None:
            self.error("publish dropped while stopped")
            self.pub_seen = None

        # control register writes land after a publish on the same edge
        writes, self.writes = self.writes, []
        for seed, predictors in writes:
            self.epoch = (self.epoch + 1) & EPOCH_MASK
            if seed:
                word = (1 << P["LAN_KIND_LSB"] | seed << P["LAN_SEED_LSB"] | pack_np(predictors[0]) << P["LAN_NP0_LSB"]
                        | pack_np(predictors[1]) << P["LAN_NP1_LSB"])
                self._queue_lan(dict(kind="seed", seed=seed, predictors=predictors, word=word))

        # answers and control events
        if self.lan_current is not None:
            self._deliver(self.lan_current)
            self.lan_current = None

        # done
        done_valid = int(dut.lms_done_valid.value)
        if done_valid:
            slot = int(dut.lms_done_data.value)
            if self.done_seen is None:
                self.done_seen = slot
                expected = self.done_order[0] if self.done_order else None
                if expected is None:
                    self.error(f"done of slot {slot} with no sector in training")
                elif slot != expected.slot:
                    self.error(f"done of slot {slot}, expected slot {expected.slot} of {expected.name}")
                elif expected.answer_cycle is None or expected.answer_cycle >= self.cycle:
                    self.error(f"done of {expected.name} before its answer")
            elif slot != self.done_seen:
                self.error("done changed while stopped")
            if not self.done_stop_now:
                self.done_seen = None
                self.place_free_due = self.cycle + 1
                if self.done_order:
                    sector = self.done_order.popleft()
                    sector.done_cycle = self.cycle
                    if sector in self.held:
                        self.held.remove(sector)
                    self.finished.append(sector)
        elif self.done_seen is not None:
            self.error("done dropped while stopped")
            self.done_seen = None

    def _check_publish(self, data):
        sector = self.publish_order.popleft() if self.publish_order else None
        self.pub_seen = (sector, data)
        if sector is None:
            self.error("publish with no sector in training")
            return
        if self.awaiting is not None:
            self.error(f"publish of {sector.name} before the answer to {self.awaiting.name}")
        sector.publish_cycle = self.cycle
        readers = field(data, P["LPB_READERS_LSB"], 2)
        epoch = field(data, P["LPB_EPOCH_LSB"], P["LMS_EPOCH_W"])
        if readers != sector.readers:
            self.error(f"publish of {sector.name} with readers {readers:02b}")
        if epoch != sector.epoch & EPOCH_MASK:
            self.error(f"publish of {sector.name} with epoch {epoch}, expected {sector.epoch & EPOCH_MASK}")
        seen = {reader: unpack_np(field(data, P[f"LPB_NP{reader}_LSB"], NP_W)) for reader in range(2)}
        choices = self._expect(sector)
        sector.expected = choices[0]
        # A seed that comes while the update is computed may leave some sets from the old state
        # and some from the seeded one. Such an update is stale, so mt_reg always drops it.
        late = 0
        for reader, (_, published) in choices[0].items():
            allowed = [{choice[reader][1][n] for choice in choices} for n in range(SETS)]
            wrong = [n for n in range(SETS) if seen[reader][n] not in allowed[n]]
            late += sum(seen[reader][n] != published[n] for n in range(SETS))
            if wrong:
                self.error(f"publish of {sector.name} reader {reader}: sets {wrong} are "
                           f"{[seen[reader][n] for n in wrong]}, expected {[published[n] for n in wrong]} "
                           f"from state {[self.state[reader][n] for n in wrong]}")
        if late:
            self.log.info(f"publish of {sector.name}: {late} sets from the state before a seed that came after "
                          f"its reads")

    def _land(self, sector, data):
        """mt_reg lands a publish of the current epoch unless a control write takes effect on the edge."""
        epoch = field(data, P["LPB_EPOCH_LSB"], P["LMS_EPOCH_W"])
        if self.write_on_landing:
            self.writes.append((0, None))
            self.write_on_landing = False
        landed = int(epoch == self.epoch and not self.writes)
        if sector is not None:
            sector.landed = landed
            sector.land_cycle = self.cycle
            self.land_times.append((sector, self.cycle - sector.go_cycle))
        self.awaiting = sector
        self._queue_lan(dict(kind="answer", landed=landed, sector=sector, word=landed << P["LAN_LANDED_LSB"]))

    def _queue_lan(self, event):
        due = self.cycle + 1 + self.rng.randint(*self.lan_delay)
        if self.lan:
            due = max(due, self.lan[-1][0])
        self.lan.append((due, event))

    def _deliver(self, event):
        if event["kind"] == "seed":
            before = [list(self.state[0]), list(self.state[1])]
            for reader in range(2):
                if event["seed"] >> reader & 1:
                    self.state[reader] = seeded_state(event["predictors"][reader])
            self.seed_cycles.append((self.cycle, before))
            self.seed_cycles = self.seed_cycles[-4:]
            return
        sector = event["sector"]
        self.awaiting = None
        self.answer_cycle = self.cycle
        if sector is None:
            return
        sector.answer_cycle = self.cycle
        if event["landed"] and sector.expected is not None:
            for reader, (new_state, _) in sector.expected.items():
                self.state[reader] = new_state
                self.limits |= {value for pair in new_state for value in pair if value in (Q_LOW, Q_HIGH)}

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.reset_left > 0:
                self.reset_left -= 1
                self.put(dut.rst_n, 0)
                self._clear()
                for name in ("sch_lms_go_valid", "sbf_lsmp_rsp_valid", "sbf_lhd_rsp_valid", "reg_lan_valid"):
                    self.put(getattr(dut, name), 0)
                continue
            self.put(dut.rst_n, 1)
            self._drive()
            await ReadOnly()
            self._sample()

    # checks

    def check_sector(self, sector):
        if sector.done_cycle is None:
            self.error(f"{sector.name} not done")
        if sector.publish_cycle is None:
            self.error(f"{sector.name} never published")

    def finish(self):
        counts = [f"{count} x {kind}" for kind, count in self.error_kinds.items()]
        assert not self.errors, "\n".join(self.errors + counts)


def bench(dut):
    tb = LmsBench(dut, random.Random(cocotb.RANDOM_SEED))
    tb.start()
    return tb


async def run(tb, body, cycles=300000):
    await with_timeout(body(), cycles * CLOCK_PS, "ps")
    tb.finish()


def arrays_busy(tb, level):
    """Stops and waits on the array ports as the higher-priority requesters cause them."""
    for port in (tb.samples, tb.decisions):
        port.stop_rate = 0.1 * level
        port.busy_rate = 0.01 * level
        port.latency = (1, 1 + 2 * level)


async def train(tb, sector, limit=20000):
    tb.go(sector)
    await tb.finished_sector(sector, limit)
    tb.check_sector(sector)
    return sector


# tests


@cocotb.test()
async def test_reader_modes(dut):
    """One sector at a time in every reader mode, from the reset state and then trained on."""
    tb = bench(dut)

    async def body():
        await tb.step(5)
        for readers in (1, 2, 3, 3, 1, 2):
            await train(tb, tb.sector(readers=readers, mu=tb.rng.randrange(8)))
        await tb.idle()

    await run(tb, body)


@cocotb.test()
async def test_erasures(dut):
    """Erasure runs, erasures on block and word edges and on bits 0 to 4, sectors with every
    sample erased and sectors with every bit zero, with the arrays busy."""
    tb = bench(dut)

    async def body():
        await tb.step(5)
        arrays_busy(tb, 2)
        tb.done_stop_rate = 0.3
        tb.pub_stop_rate = 0.3
        tb.write(3)
        cases = [("random", "normal"), ("random", "normal"), ("heavy", "normal"), ("all", "normal"),
                 ("random", "zeros"), ("random", "wild"), ("none", "normal")]
        cases += [("sparse", "quiet")] * 6 + [("single", "quiet")] * 6 + [("sparse", "normal"), ("sparse", "wild")] * 2
        for erasures, style in cases:
            mu = tb.rng.choice([0, 0, 1, 2, 5, 7]) if erasures in ("sparse", "single") else None
            await train(tb, tb.sector(erasures=erasures, style=style, mu=mu))
            if tb.rng.random() < 0.3:
                tb.write(tb.rng.randrange(1, 4))
        await tb.idle()

    await run(tb, body)


@cocotb.test()
async def test_full_queue(dut):
    """Three gos back to back, again and again, with the arrays busy and the done stopped."""
    tb = bench(dut)

    async def body():
        await tb.step(5)
        arrays_busy(tb, 1)
        tb.done_stop_rate = 0.5
        tb.pub_stop_rate = 0.2
        tb.lan_delay = (0, 2)
        sectors = []
        for _ in range(2):
            for _ in range(PLACES):
                sectors.append(tb.go(tb.sector()))
            # refill each place as soon as it frees
            for _ in range(4):
                await tb.until(lambda: tb.places_taken() < PLACES, 30000, "a free place")
                sectors.append(tb.go(tb.sector()))
            await tb.idle(60000)
        for sector in sectors:
            tb.check_sector(sector)
        if [sector.slot for sector in tb.finished] != [sector.slot for sector in sectors]:
            tb.error("sectors finished out of go order")

    await run(tb, body, 600000)


@cocotb.test()
async def test_stale_epochs(dut):
    """Control writes during training and on the landing edge, and gos of an older epoch: every
    dropped update leaves the state, so the next update starts from the old one."""
    tb = bench(dut)
    rng = tb.rng

    async def write_in_reads(sector):
        await tb.until(lambda: sector.go_cycle is not None, 1000, "go")
        await tb.step(rng.randrange(10, 500))
        tb.write()

    async def body():
        await tb.step(5)
        arrays_busy(tb, 1)
        tb.pub_stop_rate = 0.3
        drops = 0
        for number in range(8):
            kind = number % 4
            sector = tb.sector(epoch=(tb.epoch - 1) & EPOCH_MASK if kind == 1 else None)
            if kind == 2:
                cocotb.start_soon(write_in_reads(sector))
            if kind == 3:
                tb.write_on_landing = True
            await train(tb, sector)
            drops += int(sector.landed == 0)
        await train(tb, tb.sector(readers=3))
        await tb.idle()
        tb.log.info(f"{drops} of 8 updates dropped")
        if drops < 6:
            tb.error(f"only {drops} updates dropped")

    await run(tb, body)


@cocotb.test()
async def test_seeds(dut):
    """Seeds at random times: during the reads, while the update waits to be taken, on its
    landing edge and right after it, each in every reader combination."""
    tb = bench(dut)
    rng = tb.rng

    async def seed_later(delay, seed):
        await tb.step(delay)
        tb.write(seed)

    async def seed_held_publish(seed):
        tb.pub_hold = True
        await tb.until(lambda: tb.dut.lms_pub_valid.value == 1, 20000, "publish")
        await tb.step(rng.randrange(1, 6))
        tb.write(seed)
        await tb.step(rng.randrange(0, 4))
        tb.pub_hold = False

    async def seed_after_reads(sector, seed):
        # between the last response and the publish, where the update may take either state
        for _ in range(20000):
            ports_idle = all(port.current is None and not port.pending for port in (tb.samples, tb.decisions))
            if sector.sample_reads >= BLOCKS * GROUPS and sector.hd_reads >= BLOCKS and ports_idle:
                break
            await tb.step()
        await tb.step(rng.randrange(0, 30))
        tb.write(seed)

    async def seed_after_landing(seed):
        await tb.until(lambda: tb.awaiting is not None, 20000, "landing")
        await tb.step(rng.randrange(0, 3))
        tb.write(seed)

    async def body():
        await tb.step(5)
        tb.write(3)
        await tb.step(10)
        for number in range(12):
            seed = 1 + number % 3
            when = number // 3
            sector = tb.sector()
            if when == 0:
                cocotb.start_soon(seed_later(rng.randrange(10, 2200), seed))
            elif when == 1:
                cocotb.start_soon(seed_held_publish(seed))
            elif when == 2:
                cocotb.start_soon(seed_after_reads(sector, seed))
            else:
                cocotb.start_soon(seed_after_landing(seed))
            await train(tb, sector)
            await tb.step(rng.randrange(0, 20))
        await train(tb, tb.sector(readers=3))
        await tb.idle()

    await run(tb, body)


@cocotb.test()
async def test_mu_range(dut):
    """Every MU from 0 to 7 on both readers, queued two deep."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.write(3)
        await tb.step(10)
        steps = list(range(8)) * 2
        rng.shuffle(steps)
        sectors = []
        for mu in steps:
            await tb.until(lambda: tb.places_taken() < 2, 30000, "a free place")
            sectors.append(tb.go(tb.sector(readers=3, mu=mu)))
        await tb.idle()
        for sector in sectors:
            tb.check_sector(sector)

    await run(tb, body, 600000)


@cocotb.test()
async def test_saturation(dut):
    """Full-scale samples and targets, and a constant or alternating noise from states seeded at the
    limits, with small MU, drive the state past both limits."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        for number in range(12):
            style = ("extreme", "offset", "alternate")[number % 3]
            if style != "extreme":
                tb.write(3, [[(rng.choice([-16, 15]), rng.choice([-16, 15])) for _ in range(SETS)]
                             for _ in range(2)])
                await tb.step(5)
            await train(tb, tb.sector(readers=rng.choice([1, 2, 3]), mu=rng.choice([0, 0, 1]), style=style,
                                      erasures=rng.choice(["random", "none"])))
        await tb.idle()
        tb.log.info(f"state values at a limit: {sorted(tb.limits)}")
        if tb.limits != {Q_LOW, Q_HIGH}:
            tb.error(f"the state reached only the limits {sorted(tb.limits)}")

    await run(tb, body)


@cocotb.test()
async def test_reset_during_training(dut):
    """Reset in the reads, while a publish waits and while a done waits, then training from the
    reset state."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        for moment in ("reads", "publish", "done"):
            tb.write(3)
            await tb.step(5)
            await train(tb, tb.sector(readers=3))
            first = tb.go(tb.sector())
            tb.go(tb.sector())
            if moment == "reads":
                await tb.step(rng.randrange(20, 1500))
            elif moment == "publish":
                tb.pub_hold = True
                await tb.until(lambda: tb.dut.lms_pub_valid.value == 1, 20000, "publish")
                await tb.step(rng.randrange(1, 5))
            else:
                tb.done_stop_rate = 1.0
                await tb.until(lambda: tb.dut.lms_done_valid.value == 1, 20000, "done")
            await tb.reset(rng.randrange(1, 4))
            tb.pub_hold = False
            tb.done_stop_rate = 0.0
            if first.done_cycle is not None:
                tb.error(f"{first.name} done before the reset")
            for _ in range(50):
                await tb.step()
                for name in ("lms_done_valid", "lms_pub_valid", "lms_smp_req_valid", "lms_hd_req_valid",
                             "lms_training", "lms_place_free"):
                    if int(getattr(tb.dut, name).value):
                        tb.error(f"{name} after a reset with nothing in training")
            await train(tb, tb.sector(readers=3))
        await tb.idle()

    await run(tb, body)


@cocotb.test()
async def test_training_time(dut):
    """Go to landing of single sectors under random array stops, then under the worst traffic the
    sample buffer states for its lowest-priority reads, against the training budget."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.write(3)
        await tb.step(10)

        # random stops and waits
        worst = {}
        for level in (0, 1, 2, 3):
            arrays_busy(tb, level)
            for _ in range(3):
                sector = await train(tb, tb.sector())
                time = sector.land_cycle - sector.go_cycle
                worst[level] = max(worst.get(level, 0), time)
                tb.log.info(f"{sector.name}: {time} cycles, {sector.sample_reads} sample and {sector.hd_reads} "
                            f"decision reads")
        arrays_busy(tb, 0)

        # stated worst traffic, with the pass phase and the unload times spread over the training
        trials = 6
        share = TRAINING_SPAN // trials
        patterns = {}
        for pattern in ("detector passes", "decoder unloads", "both"):
            tb.samples.worst_wait = 0
            tb.decisions.worst_wait = 0
            longest = 0
            for trial in range(trials):
                begin = tb.cycle
                if pattern != "decoder unloads":
                    tb.samples.traffic = DetectorPasses(rng, begin + trial * share + rng.randrange(share))
                if pattern != "detector passes":
                    tb.decisions.traffic = DecoderUnloads(rng, begin)
                sector = await train(tb, tb.sector())
                time = sector.land_cycle - sector.go_cycle
                longest = max(longest, time)
                tb.log.info(f"{pattern}: {sector.name}: {time} cycles")
                tb.samples.traffic = None
                tb.decisions.traffic = None
                await tb.step(rng.randrange(50))
            patterns[pattern] = (longest, tb.samples.worst_wait, tb.decisions.worst_wait)

            # the stand-in must have stalled the reads as stated, or the figure proves nothing
            if pattern != "decoder unloads" and tb.samples.worst_wait < PASS_START_BUSY[0] + ARRAY_LATENCY:
                tb.error(f"{pattern}: longest sample read wait only {tb.samples.worst_wait} cycles")
            if pattern != "detector passes" and tb.decisions.worst_wait < UNLOAD_BUSY[0] + ARRAY_LATENCY:
                tb.error(f"{pattern}: longest decision read wait only {tb.decisions.worst_wait} cycles")
        await tb.idle()

        for level, time in worst.items():
            tb.log.info(f"array level {level}: worst go to landing {time} cycles")
        for pattern, (time, sample_wait, decision_wait) in patterns.items():
            tb.log.info(f"{pattern}: worst go to landing {time} cycles, longest read wait {sample_wait} "
                        f"(sample) and {decision_wait} (decision) cycles")
        if worst[2] > TRAINING_BUDGET:
            tb.error(f"go to landing {worst[2]} cycles with the arrays busy, budget {TRAINING_BUDGET}")
        for pattern, (time, _, _) in patterns.items():
            if time > TRAINING_BUDGET:
                tb.error(f"go to landing {time} cycles under {pattern}, budget {TRAINING_BUDGET}")

    await run(tb, body)


@cocotb.test()
async def test_random_traffic(dut):
    """Gos, writes and seeds at random, with random stops on every channel."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        await tb.step(5)
        tb.write(3)
        sectors = []
        for _ in range(14):
            arrays_busy(tb, rng.randrange(3))
            tb.done_stop_rate = rng.choice([0.0, 0.3])
            tb.pub_stop_rate = rng.choice([0.0, 0.3])
            tb.lan_delay = rng.choice([(0, 0), (0, 3)])
            await tb.until(lambda: tb.places_taken() < PLACES, 30000, "a free place")
            sectors.append(tb.go(tb.sector(style=rng.choice(["normal", "normal", "wild"]))))
            if rng.random() < 0.5:
                await tb.step(rng.randrange(0, 3000))
            roll = rng.random()
            if roll < 0.2:
                tb.write(rng.randrange(4))
        await tb.idle(60000)
        for sector in sectors:
            tb.check_sector(sector)

    await run(tb, body, 800000)


@cocotb.test()
async def test_code_b(dut):
    """Code-B sectors train over their 129 information blocks, one at a time and back to back with code-A
    sectors in the queue, in every reader mode, with the arrays busy: every update against the model over
    the code's bits, and every block of the code read once, none past it."""
    tb = bench(dut)

    async def body():
        await tb.step(5)
        for readers in (1, 2, 3):
            sector = await train(tb, tb.sector(readers=readers, code=1))
            if (sector.hd_reads, sector.sample_reads) != (CODE_BLOCKS[1], CODE_BLOCKS[1] * GROUPS):
                tb.error(f"{sector.name}: {sector.hd_reads} decision and {sector.sample_reads} sample reads")
        await tb.idle()

        arrays_busy(tb, 2)
        tb.done_stop_rate = 0.3
        tb.pub_stop_rate = 0.3
        codes = [1, 0, 1, 1, 0, 0, 1, 0, 1, 1]
        sectors = []
        for code in codes:
            await tb.until(lambda: tb.places_taken() < PLACES, 30000, "a free place")
            erasures = tb.rng.choice(["random", "random", "heavy", "sparse"])
            sectors.append(tb.go(tb.sector(code=code, erasures=erasures)))
        await tb.idle(60000)
        for sector in sectors:
            tb.check_sector(sector)
            reads = (sector.hd_reads, sector.sample_reads)
            if reads != (sector.blocks, sector.blocks * GROUPS):
                tb.error(f"{sector.name} of code {'AB'[sector.code]}: {reads[0]} decision and {reads[1]} sample reads")
        if [sector.slot for sector in tb.finished[-len(sectors):]] != [sector.slot for sector in sectors]:
            tb.error("sectors finished out of go order")

    await run(tb, body, 600000)
