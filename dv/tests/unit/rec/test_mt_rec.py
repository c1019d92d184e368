import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, with_timeout

ROOT = Path(__file__).resolve().parents[4]
CLOCK_PS = 2084


def read_params(path):
    """Integer localparams of the channel layout header."""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+([A-Z_][A-Z0-9_]*)\s*=\s*([^;']+);")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            values[match.group(1)] = eval(match.group(2), {}, dict(values))
    return values


P = read_params(ROOT / "rtl" / "include" / "mt_params.vh")
NUM_BANKS = P["NUM_BANKS"]
BLOCKS = P["BLOCKS"]
BLOCK_W = P["BLOCK_W"]
GROUP_LANES = P["GROUP_LANES"]
LANES = P["LANES"]
SAMPLE_BITS = P["SAMPLE_ERASED_W"]
WORD_W = P["SMP_WORD_W"]
READERS = P["READERS"]
READER_W = P["SMP_READER_W"]
BOTH = (1 << READERS) - 1
SECTOR_SAMPLES = P["SECTOR_BITS"]
LAST_SAMPLE = SECTOR_SAMPLES - 1
POS_MAX = (1 << P["POS_W"]) - 1
FLAG_MASK = sum(1 << (SAMPLE_BITS * lane + SAMPLE_BITS - 1) for lane in range(READERS * GROUP_LANES))


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# erasure windows


class Window:
    """An erasure window with its reader mask, bit r set where it erases reader r."""

    def __init__(self, enable, first, last, readers=BOTH):
        self.enable = enable
        self.first = first
        self.last = last
        self.readers = readers

    def covers(self, position, reader=0):
        return bool(self.enable) and self.first <= position <= self.last and bool(self.readers >> reader & 1)

    def __repr__(self):
        return f"Window({self.enable}, {self.first}, {self.last}, readers {self.readers:#b})"


OFF = Window(0, 0, 0)


def encode_windows(windows):
    value = 0
    for index, window in enumerate(windows):
        lsb = index * P["EW_ONE_W"]
        value |= window.enable << (lsb + P["EW_EN_LSB"])
        value |= window.first << (lsb + P["EW_FIRST_LSB"])
        value |= window.last << (lsb + P["EW_LAST_LSB"])
        value |= window.readers << (lsb + P["EW_READERS_LSB"])
    return value


def word_flags(windows, bank, block):
    """Erasure flag bits that the windows add to a word, from the interface rule."""
    group = (bank - block) % NUM_BANKS
    flags = 0
    for reader in range(READERS):
        for lane in range(GROUP_LANES):
            position = LANES * block + GROUP_LANES * group + lane
            if any(window.covers(position, reader) for window in windows):
                flags |= 1 << (READER_W * reader + SAMPLE_BITS * lane + SAMPLE_BITS - 1)
    return flags


# channel words


def encode_rcmd(slot, tag, windows, pset):
    return (slot << P["RC_SLOT_LSB"]) | (tag << P["RC_TAG_LSB"]) | \
        (encode_windows(windows) << P["RC_EWIN_LSB"]) | (pset << P["RC_PSET_LSB"])


def encode_rjob(slot, tag, windows, pset):
    return (slot << P["RJ_SLOT_LSB"]) | (tag << P["RJ_TAG_LSB"]) | \
        (encode_windows(windows) << P["RJ_EWIN_LSB"]) | (pset << P["RJ_PSET_LSB"])


def encode_dgo(slot, pass_number, params, windows):
    return (slot << P["DGO_SLOT_LSB"]) | (pass_number << P["DGO_PASS_LSB"]) | \
        (params << P["DGO_PARAM_LSB"]) | (encode_windows(windows) << P["DGO_EWIN_LSB"])


def encode_request(slot, enables, blocks):
    value = (slot << P["BA_SLOT_LSB"]) | (enables << P["BA_EN_LSB"])
    for bank, block in enumerate(blocks):
        value |= block << (P["BA_BLOCKS_LSB"] + BLOCK_W * bank)
    return value


class Command:
    def __init__(self, rng, slot=None, tag=None, windows=None):
        self.slot = rng.randrange(1 << P["SLOT_W"]) if slot is None else slot
        self.tag = rng.randrange(1 << P["TAG_W"]) if tag is None else tag
        self.windows = windows if windows is not None else random_windows(rng)
        self.pset = rng.getrandbits(P["PSET_W"])

    def rcmd(self):
        return encode_rcmd(self.slot, self.tag, self.windows, self.pset)

    def rjob(self):
        return encode_rjob(self.slot, self.tag, self.windows, self.pset)


class Go:
    """A detector pass: its go and the sample reads the detector makes for it."""

    def __init__(self, rng, slot, windows, requests, pass_number=None):
        self.slot = slot
        self.pass_number = rng.randrange(1, 8) if pass_number is None else pass_number
        self.params = rng.getrandbits(P["DET_PARAM_W"])
        self.windows = windows
        self.requests = requests

    def data(self):
        return encode_dgo(self.slot, self.pass_number, self.params, self.windows)


def random_window(rng, enable=None):
    first = rng.randrange(SECTOR_SAMPLES)
    last = min(first + rng.choice([0, 1, 31, 32, 200, 2000, 9000]), POS_MAX)
    return Window(rng.randrange(2) if enable is None else enable, first, last)


def random_windows(rng):
    return [random_window(rng), random_window(rng)]


def random_requests(rng, slot, count, points=()):
    """Reads of random blocks, most of them near the given sample positions."""
    requests = []
    for _ in range(count):
        enables = rng.randrange(1, 1 << NUM_BANKS)
        blocks = []
        for _ in range(NUM_BANKS):
            if points and rng.random() < 0.7:
                block = rng.choice(points) // LANES + rng.randint(-1, 1)
                blocks.append(min(max(block, 0), BLOCKS - 1))
            else:
                blocks.append(rng.randrange(BLOCKS))
        requests.append((slot, enables, blocks))
    return requests


def edges(windows):
    return [position for window in windows for position in (window.first, window.last)
            if position <= LAST_SAMPLE]


# stand-ins and scoreboard


class RecBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.reset_left = 0
        self.reset_clear = False
        self.reset_release_cycle = None
        self.driven = {}

        # stop and gap rates
        self.rcmd_gap = 0.3
        self.rjob_stop = 0.3
        self.go_gap = 0.3
        self.request_gap = 0.2
        self.sbuf_stop = 0.2
        self.sbuf_latency = (1, 4)
        self.det_early = 0.5
        self.det_delay = (0, 6)

        self.commands = deque()
        self.expected_jobs = deque()
        self.jobs = 0
        self.job_cycles = []

        self.gos = deque()
        self.plans = deque()
        self.go_cycles = []
        self.gos_taken = 0

        self.errors = []
        self.checked_words = 0
        self.flagged_words = 0
        self.flagged_alone = [0] * READERS
        self.waiting_go_words = 0
        self.late_words = 0
        self._clear_state()

    def _clear_state(self):
        self.rcmd_valid = 0
        self.go_valid = 0
        # detector stand-in
        self.det_ready = True
        self.det_hold = 0
        self.det_early_pass = False
        self.pass_id = 0
        self.pass_requests = deque()
        self.pass_windows = None
        self.req_valid = 0
        self.req_current = None
        self.issued = deque()
        self.in_flight = {}
        self.expected_words = deque()
        # sample buffer stand-in
        self.sbuf_requests = deque()
        self.sbuf_pending = deque()
        self.sbuf_last_due = 0
        self.rsp_valid = 0
        self.raw_sent = deque()
        self.sbuf_stop_now = 0
        self.rjob_stop_now = 0

    def put(self, handle, value):
        key = id(handle)
        if self.driven.get(key) != value:
            handle.value = value
            self.driven[key] = value

    def start(self):
        dut = self.dut
        # Reset and clock go low at once, before any check can sample the
        # random start state with reset released.
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for name in ("reg_rcmd", "sch_dgo", "det_srd_req", "sbf_srd_rsp"):
            getattr(dut, f"{name}_valid").value = 0
            getattr(dut, f"{name}_data").value = 0
        for name in ("rec_rjob", "rec_dgo", "rec_srd_req", "rec_srd_rsp"):
            getattr(dut, f"{name}_stop").value = 0
        dut.rst_n.value = 0
        self.reset_left = 3
        cocotb.start_soon(self._run())

    async def reset(self, cycles=3):
        """Reset from the next edge on, dropping everything in flight."""
        self.reset_left = cycles
        self.reset_clear = True
        while self.reset_clear:
            await RisingEdge(self.dut.clk)

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # traffic
    def send_commands(self, commands):
        for command in commands:
            self.commands.append(command)

    def send_gos(self, gos):
        for go in gos:
            self.gos.append(go)

    def idle(self):
        return not (self.commands or self.expected_jobs or self.rcmd_valid or self.gos
                    or self.go_valid or self.plans or self.pass_requests or self.req_valid
                    or self.issued or self.expected_words or self.sbuf_pending
                    or self.rsp_valid or self.reset_left)

    async def wait_idle(self):
        while not self.idle():
            await RisingEdge(self.dut.clk)
        for _ in range(4):
            await RisingEdge(self.dut.clk)

    # per-cycle drive
    def _drive(self):
        dut = self.dut
        rng = self.rng

        # recovery commands
        if not self.rcmd_valid and self.commands and rng.random() >= self.rcmd_gap:
            command = self.commands[0]
            self.put(dut.reg_rcmd_data, command.rcmd())
            self.rcmd_valid = 1
        self.put(dut.reg_rcmd_valid, self.rcmd_valid)
        self.rjob_stop_now = int(rng.random() < self.rjob_stop)
        self.put(dut.rec_rjob_stop, self.rjob_stop_now)

        # scheduler gos
        if not self.go_valid and self.gos and rng.random() >= self.go_gap:
            go = self.gos[0]
            self.put(dut.sch_dgo_data, go.data())
            self.go_valid = 1
        self.put(dut.sch_dgo_valid, self.go_valid)

        # detector: one pass at a time, reads in order, never stops responses
        if self.req_valid == 0 and not self.det_ready:
            if self.pass_requests and rng.random() >= self.request_gap:
                self.req_current = self.pass_requests.popleft()
                self.put(dut.det_srd_req_data, encode_request(*self.req_current))
                self.req_valid = 1
            elif not self.pass_requests:
                self._det_pass_issued()
        self.put(dut.det_srd_req_valid, self.req_valid)
        self.put(dut.rec_dgo_stop, int(not self.det_ready))
        self.put(dut.rec_srd_rsp_stop, 0)

        # sample buffer: in-order responses after a random latency
        if not self.rsp_valid and self.sbuf_pending and self.sbuf_pending[0][0] <= self.cycle:
            self.put(dut.sbf_srd_rsp_data, self.sbuf_pending[0][1])
            self.rsp_valid = 1
        self.put(dut.sbf_srd_rsp_valid, self.rsp_valid)
        self.sbuf_stop_now = int(rng.random() < self.sbuf_stop)
        self.put(dut.rec_srd_req_stop, self.sbuf_stop_now)

    def _det_pass_issued(self):
        """All reads of the pass are out: wait for the next go when allowed."""
        older = sum(count for pass_id, count in self.in_flight.items() if pass_id != self.pass_id)
        mine = self.in_flight.get(self.pass_id, 0)
        if older or (mine and not self.det_early_pass):
            return
        if self.det_hold > 0:
            self.det_hold -= 1
            return
        self.det_ready = True

    def _start_pass(self, data):
        if not self.plans:
            self.error("go with no plan")
            return
        go = self.plans.popleft()
        if data != go.data():
            self.error(f"go data {data:x}, expected {go.data():x}")
        self.pass_id += 1
        self.pass_windows = go.windows
        self.pass_requests = deque(go.requests)
        self.det_ready = False
        self.det_early_pass = self.rng.random() < self.det_early
        self.det_hold = self.rng.randint(*self.det_delay)
        self.gos_taken += 1
        self.go_cycles.append(self.cycle)

    def _make_words(self, enables):
        value = 0
        for bank in range(NUM_BANKS):
            if not (enables >> bank) & 1:
                continue
            word = self.rng.getrandbits(WORD_W) & ~FLAG_MASK
            lanes = READERS * GROUP_LANES
            flags = self.rng.getrandbits(lanes) & self.rng.getrandbits(lanes) & self.rng.getrandbits(lanes)
            for lane in range(lanes):
                if (flags >> lane) & 1:
                    word |= 1 << (SAMPLE_BITS * lane + SAMPLE_BITS - 1)
            value |= word << (WORD_W * bank)
        return value

    # per-cycle sample
    def _sample(self):
        dut = self.dut

        # commands in, jobs out
        if self.rcmd_valid and dut.reg_rcmd_stop.value == 0:
            self.expected_jobs.append(self.commands.popleft())
            self.rcmd_valid = 0
        if not self.rjob_stop_now and dut.rec_rjob_valid.value == 1:
            data = dut.rec_rjob_data.value.to_unsigned()
            if not self.expected_jobs:
                self.error(f"unexpected job {data:x}")
            else:
                command = self.expected_jobs.popleft()
                if data != command.rjob():
                    self.error(f"job {data:x}, expected {command.rjob():x}")
            self.jobs += 1
            self.job_cycles.append(self.cycle)

        # gos in, gos out
        if self.go_valid and dut.sch_dgo_stop.value == 0:
            self.plans.append(self.gos.popleft())
            self.go_valid = 0
        go_waiting = dut.rec_dgo_valid.value == 1
        if self.det_ready and go_waiting:
            self._start_pass(dut.rec_dgo_data.value.to_unsigned())

        # detector reads
        if self.req_valid and dut.det_srd_req_stop.value == 0:
            self.issued.append(self.req_current)
            self.expected_words.append((self.req_current, self.pass_windows, self.pass_id))
            self.in_flight[self.pass_id] = self.in_flight.get(self.pass_id, 0) + 1
            self.req_valid = 0

        # sample buffer takes reads
        if not self.sbuf_stop_now and dut.rec_srd_req_valid.value == 1:
            data = dut.rec_srd_req_data.value.to_unsigned()
            if not self.issued:
                self.error(f"unexpected read {data:x}")
            else:
                request = self.issued.popleft()
                if data != encode_request(*request):
                    self.error(f"read {data:x}, expected {encode_request(*request):x}")
                due = max(self.cycle + self.rng.randint(*self.sbuf_latency), self.sbuf_last_due + 1)
                self.sbuf_last_due = due
                self.sbuf_pending.append((due, self._make_words(request[1])))

        # sample buffer responses
        if self.rsp_valid and dut.sbf_srd_rsp_stop.value == 0:
            self.raw_sent.append(self.sbuf_pending.popleft()[1])
            self.rsp_valid = 0

        # detector takes gated words
        if dut.rec_srd_rsp_valid.value == 1:
            self._check_words(dut.rec_srd_rsp_data.value.to_unsigned(), go_waiting)

    def _check_words(self, data, go_waiting):
        if not self.expected_words or not self.raw_sent:
            self.error("unexpected sample response")
            return
        (slot, enables, blocks), windows, pass_id = self.expected_words.popleft()
        raw = self.raw_sent.popleft()
        self.in_flight[pass_id] -= 1
        if pass_id != self.pass_id:
            self.late_words += 1
        elif go_waiting and not self.det_ready:
            self.waiting_go_words += 1
        for bank in range(NUM_BANKS):
            if not (enables >> bank) & 1:
                continue
            raw_word = field(raw, WORD_W * bank, WORD_W)
            added = word_flags(windows, bank, blocks[bank])
            expected = raw_word | added
            got = field(data, WORD_W * bank, WORD_W)
            self.checked_words += 1
            self.flagged_words += int(added & ~raw_word != 0)
            halves = [field(added, READER_W * reader, READER_W) for reader in range(READERS)]
            for reader in range(READERS):
                if halves[reader] and not any(halves[other] for other in range(READERS) if other != reader):
                    self.flagged_alone[reader] += 1
            if got != expected:
                self.error(f"pass {pass_id} bank {bank} block {blocks[bank]} windows {windows}: "
                           f"flags {got & FLAG_MASK:x}, expected {expected & FLAG_MASK:x}, "
                           f"samples {'equal' if (got ^ raw_word) & ~FLAG_MASK == 0 else 'changed'}")

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.reset_left > 0:
                self.reset_left -= 1
                self.put(dut.rst_n, 0)
                self._clear_state()
                if self.reset_clear:
                    self.reset_clear = False
                    for queue in (self.commands, self.expected_jobs, self.gos, self.plans):
                        queue.clear()
                for name in ("reg_rcmd", "sch_dgo", "det_srd_req", "sbf_srd_rsp"):
                    self.put(getattr(dut, f"{name}_valid"), 0)
                self.reset_release_cycle = self.cycle + 1
                continue
            self.put(dut.rst_n, 1)
            self._drive()
            await ReadOnly()
            self._sample()

    def finish(self):
        assert not self.errors, "\n".join(self.errors)
        assert self.idle(), "traffic left over"


async def watchdog(tb, coroutine, cycles):
    await with_timeout(coroutine, cycles * CLOCK_PS, "ps")
    tb.finish()


def bench(dut):
    tb = RecBench(dut, random.Random(cocotb.RANDOM_SEED))
    tb.start()
    return tb


def window_gos(tb, windows_list, requests=24):
    rng = tb.rng
    gos = []
    for windows in windows_list:
        go_slot = rng.randrange(1 << P["SLOT_W"])
        points = edges(windows)
        gos.append(Go(rng, go_slot, windows, random_requests(rng, go_slot, requests, points)))
    return gos


# tests


@cocotb.test()
async def test_recovery_jobs(dut):
    """Recovery commands leave as jobs in order with every field."""
    tb = bench(dut)
    commands = [Command(tb.rng) for _ in range(60)]
    commands[0] = Command(tb.rng, slot=7, tag=255, windows=[Window(1, POS_MAX, POS_MAX)] * 2)
    tb.rjob_stop = 0.5

    async def body():
        tb.send_commands(commands)
        await tb.wait_idle()
        assert tb.jobs == len(commands), f"{tb.jobs} jobs for {len(commands)} commands"

    await watchdog(tb, body(), 2000)


@cocotb.test()
async def test_windows_off(dut):
    """Disabled windows add no flag, whatever their bounds."""
    tb = bench(dut)
    windows_list = [[random_window(tb.rng, 0), random_window(tb.rng, 0)] for _ in range(6)]
    windows_list.append([Window(0, 0, LAST_SAMPLE), Window(0, 0, POS_MAX)])
    gos = window_gos(tb, windows_list)

    async def body():
        tb.send_gos(gos)
        tb.send_commands([Command(tb.rng) for _ in range(8)])
        await tb.wait_idle()
        assert tb.gos_taken == len(gos)
        assert tb.checked_words > 0 and tb.flagged_words == 0

    await watchdog(tb, body(), 3000)


@cocotb.test()
async def test_one_window(dut):
    """One enabled window in either position."""
    tb = bench(dut)
    windows_list = []
    for index in range(12):
        window = random_window(tb.rng, 1)
        other = random_window(tb.rng, 0)
        windows_list.append([window, other] if index % 2 == 0 else [other, window])
    gos = window_gos(tb, windows_list)

    async def body():
        tb.send_gos(gos)
        await tb.wait_idle()
        assert tb.gos_taken == len(gos)
        assert tb.flagged_words > 0

    await watchdog(tb, body(), 5000)


@cocotb.test()
async def test_two_windows(dut):
    """Both windows enabled, apart, touching and overlapping."""
    tb = bench(dut)
    rng = tb.rng
    windows_list = []
    for _ in range(8):
        windows_list.append([random_window(rng, 1), random_window(rng, 1)])
    start = rng.randrange(1000, 30000)
    windows_list.append([Window(1, start, start + 100), Window(1, start + 101, start + 400)])
    windows_list.append([Window(1, start, start + 700), Window(1, start + 300, start + 500)])
    windows_list.append([Window(1, start + 50, start + 90), Window(1, start, start + 600)])
    gos = window_gos(tb, windows_list)

    async def body():
        tb.send_gos(gos)
        await tb.wait_idle()
        assert tb.gos_taken == len(gos)
        assert tb.flagged_words > 0

    await watchdog(tb, body(), 5000)


@cocotb.test()
async def test_window_edges(dut):
    """Windows that start and end on word and block edges, and degenerate ones."""
    tb = bench(dut)
    rng = tb.rng
    block = rng.randrange(2, BLOCKS - 3)
    base = LANES * block
    cases = [
        [Window(1, 31, 32), OFF],
        [Window(1, base + 255, base + 256), OFF],
        [OFF, Window(1, base + 32, base + 63)],
        [Window(1, base + 33, base + 62), Window(1, base + 96, base + 96)],
        [Window(1, base + 224, base + LANES + 31), Window(1, base - 1, base)],
        [Window(1, base, base + LANES - 1), Window(1, base + 2 * LANES, base + 3 * LANES)],
        [Window(1, base + 100, base + 99), Window(1, base + 64, base + 64)],
        [Window(1, base + 200, base + 100), OFF],
    ]
    gos = window_gos(tb, cases, requests=20)

    async def body():
        tb.send_gos(gos)
        await tb.wait_idle()
        assert tb.gos_taken == len(gos)
        assert tb.flagged_words > 0

    await watchdog(tb, body(), 5000)


@cocotb.test()
async def test_sector_ends(dut):
    """A window from sample 0 and one to the last sample 36,863, and past it."""
    tb = bench(dut)
    rng = tb.rng
    cases = [
        [Window(1, 0, rng.randrange(0, 600)), Window(1, LAST_SAMPLE - rng.randrange(600),
                                                     LAST_SAMPLE)],
        [Window(1, 0, 0), Window(1, LAST_SAMPLE, LAST_SAMPLE)],
        [Window(1, LAST_SAMPLE - 40, POS_MAX), Window(1, 0, LAST_SAMPLE)],
    ]
    gos = []
    for windows in cases:
        slot = rng.randrange(1 << P["SLOT_W"])
        points = [0, 1, 300, LAST_SAMPLE - 300, LAST_SAMPLE]
        gos.append(Go(rng, slot, windows, random_requests(rng, slot, 24, points)))

    async def body():
        tb.send_gos(gos)
        await tb.wait_idle()
        assert tb.gos_taken == len(gos)
        assert tb.flagged_words > 0

    await watchdog(tb, body(), 3000)


@cocotb.test()
async def test_two_jobs_in_flight(dut):
    """The second go waits in the buffer while words of the first pass return."""
    tb = bench(dut)
    rng = tb.rng
    tb.go_gap = 0.0
    tb.request_gap = 0.0
    tb.sbuf_latency = (3, 4)
    tag5 = Command(rng, slot=2, tag=5, windows=[Window(1, 1000, 2999), OFF])
    tag9 = Command(rng, slot=6, tag=9, windows=[Window(1, 20000, 21999), OFF])
    points = [1000, 2999, 20000, 21999]

    async def round_trip(early):
        tb.det_early = 1.0 if early else 0.0
        tb.det_delay = (0, 0)
        tb.send_commands([tag5, tag9])
        await tb.wait_idle()
        gos = [
            Go(rng, tag5.slot, tag5.windows, random_requests(rng, tag5.slot, 16, points), 1),
            Go(rng, tag9.slot, tag9.windows, random_requests(rng, tag9.slot, 16, points), 1),
            Go(rng, tag5.slot, tag5.windows, random_requests(rng, tag5.slot, 16, points), 2),
            Go(rng, tag9.slot, tag9.windows, random_requests(rng, tag9.slot, 16, points), 2),
        ]
        tb.send_gos(gos)
        await tb.wait_idle()

    async def body():
        await round_trip(early=False)
        assert tb.waiting_go_words > 0, "no word returned while a go waited"
        await round_trip(early=True)
        assert tb.late_words > 0, "no word of a pass returned after the next go"
        assert tb.jobs == 4 and tb.gos_taken == 8
        assert tb.flagged_words > 0

    await watchdog(tb, body(), 3000)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with every channel busy, then transfers from the first cycle on."""
    tb = bench(dut)
    rng = tb.rng

    async def body():
        for _ in range(3):
            windows_list = [[random_window(rng, 1), random_window(rng)] for _ in range(4)]
            tb.send_gos(window_gos(tb, windows_list, requests=30))
            tb.send_commands([Command(rng) for _ in range(20)])
            for _ in range(rng.randrange(40, 160)):
                await RisingEdge(dut.clk)
            assert not tb.idle(), "traffic ended before the reset"

            await tb.reset(rng.randint(2, 4))
            command = Command(rng)
            go = window_gos(tb, [[random_window(rng, 1), random_window(rng, 1)]])[0]
            tb.rcmd_gap = 0.0
            tb.go_gap = 0.0
            tb.rjob_stop = 0.0
            tb.send_commands([command])
            tb.send_gos([go])
            await tb.wait_idle()
            release = tb.reset_release_cycle
            assert tb.job_cycles[-1] == release + 1, \
                f"job out at cycle {tb.job_cycles[-1]}, reset released at {release}"
            assert tb.go_cycles[-1] == release + 1, \
                f"go out at cycle {tb.go_cycles[-1]}, reset released at {release}"
            tb.rcmd_gap = 0.3
            tb.go_gap = 0.3
            tb.rjob_stop = 0.3
        tb.send_gos(window_gos(tb, [[random_window(rng, 1), random_window(rng, 1)]]))
        await tb.wait_idle()
        assert tb.flagged_words > 0

    await watchdog(tb, body(), 6000)


@cocotb.test()
async def test_reader_windows(dut):
    """A window erases only the readers of its mask, in every combination of
    masks and overlaps, and the recovery job carries the masks."""
    tb = bench(dut)
    rng = tb.rng
    windows_list = []
    start = rng.randrange(1000, 30000)
    for first_readers, second_readers in ((1, 2), (2, 1), (1, 1), (2, 2), (3, 1), (2, 3)):
        windows_list.append([Window(1, start, start + 700, first_readers),
                             Window(1, start + 300, start + 1200, second_readers)])
    for _ in range(6):
        windows = [random_window(rng, 1), random_window(rng, 1)]
        for window in windows:
            window.readers = rng.choice([1, 2, 3])
        windows_list.append(windows)
    gos = window_gos(tb, windows_list)
    commands = []
    for readers in ((1, 2), (2, 3), (3, 1)):
        windows = random_windows(rng)
        for window, mask in zip(windows, readers):
            window.readers = mask
        commands.append(Command(rng, windows=windows))

    async def body():
        tb.send_gos(gos)
        tb.send_commands(commands)
        await tb.wait_idle()
        assert tb.gos_taken == len(gos)
        assert tb.jobs == len(commands)
        assert all(count > 0 for count in tb.flagged_alone), f"words flagged in one reader {tb.flagged_alone}"

    await watchdog(tb, body(), 6000)
