"""Stand-ins for mt_sbuf, mt_det, mt_dec and the hard-decision reads around the
control cluster, an APB driver, an m_axis sink and the scoreboard."""

import collections
import os
import random
import re
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from mtmodel.params import EW_READER_MASKS, RESET_REGS, ParamSet

REPO = os.environ.get("MT_REPO", os.path.abspath(os.path.join(os.path.dirname(__file__), "../../../..")))

# register map of the interface specification
ID = 0x000
STATUS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
CAPS = 0x010
CLOCK_CTRL = 0x014
LMS_CTRL = 0x018
LMS_STATUS = 0x01C
STAGE_NORMAL = 0x040
STAGE_RECOVERY = 0x060
ACTIVE_NORMAL = 0x080
ACTIVE_RECOVERY = 0x0A0
APPLY = 0x0C0
JOB_PUSH = 0x100
JOB_PUSH_B = 0x130
ABORT = 0x104
RECOVER = 0x108
RELEASE = 0x10C
TAG_UNRESERVE = 0x110
EW0 = 0x114
EW1 = 0x118
EW_CTRL = 0x11C
REC0 = 0x120
REC1 = 0x124
REC_POP = 0x128
EW_READERS = 0x12C
COUNTERS = 0x140
COUNT_CLEAR = 0x17C
STAGE_NORMAL_R1 = 0x200
STAGE_RECOVERY_R1 = 0x220
ACTIVE_NORMAL_R1 = 0x240
ACTIVE_RECOVERY_R1 = 0x260
READER_MODE = 0x1C
MODE_READER0, MODE_READER1, MODE_JOINT = range(3)
COUNTER_NAMES = ["SECTORS", "GOOD", "FAILED", "MISCORRECTED", "ABORTED", "FORMAT_ERROR",
                 "UNKNOWN", "RECORD_DROPS", "ITERATIONS", "PASSES"]

IRQ_RECORD = 1 << 0
IRQ_JOB_REJECT = 1 << 1
IRQ_UNKNOWN_TAG = 1 << 2
IRQ_ABORT_UNKNOWN = 1 << 3
IRQ_RECORD_OVERFLOW = 1 << 4
IRQ_ENC_ERROR = 1 << 5

GOOD, FAILED, MISCORRECTED, ABORTED, FORMAT_ERROR = range(5)
STATUS_NAMES = ["GOOD", "FAILED", "MISCORRECTED", "ABORTED", "FORMAT_ERROR"]

OUT_BEATS = 264
INFO_BLOCKS = 132
OUT_BEATS_B = 258
CODE_A, CODE_B = 0, 1


def load_params(path):
    """Field layouts of the channels, read from the shared include file."""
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


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def hd_word(tag, block):
    return random.Random(tag * 1009 + block * 7 + 3).getrandbits(256)


# reset values and writable fields of a parameter set, from the interface specification
# DEC_CTRL holds OFFSET_B in bits 6:4
PARAM_RESET = (0x00020C0A, 0, 0, 0, 0, 0, 0x01040302, 0x0A280601 | P["OFFSET_B_RESET"] << 4)


def param_mask(index):
    return {0: 0x3F3F3F3F, 1: 0x3F, 6: 0x0F0F0707, 7: 0x3F3F0777}.get(index, 0x1F1F1F1F)


# the reader 1 block of a set: R1_TARGET0, R1_TARGET1, R1_NP0 to R1_NP3, R1_DET_SCALE, READER_MODE
R1_RESET = (0x00020C0A, 0, 0, 0, 0, 0, 0x00000002, 0)


def r1_mask(index):
    return {0: 0x3F3F3F3F, 1: 0x3F, 6: 0x7, 7: 0x3}.get(index, 0x1F1F1F1F)


def window_readers(select):
    """Reader mask of an EW_READERS field: bit r set where the window erases reader r."""
    return EW_READER_MASKS[select & 3]


class Pset:
    """A parameter set as its release 1.0 registers and its reader 1 block,
    with the model's parameter bus."""

    def __init__(self, regs, r1_regs=R1_RESET):
        self.r1 = [value & r1_mask(index) for index, value in enumerate(r1_regs)]
        self.base = ParamSet.from_regs(regs, self.r1)

    def __getattr__(self, name):
        return getattr(self.__dict__["base"], name)

    def bus(self):
        return self.base.to_bus()

    def det_param(self):
        return self.bus() & ((1 << P["DET_PARAM_W"]) - 1)


def turbo(pset, script):
    """Turbo schedule of the algorithm specification: the invocations with their
    budget and final flag, and the sector's result. An outcome is ("conv", k,
    crc_ok) or ("fail", unsat)."""
    pass_cap = max(pset.pass_cap, 1)
    iter_cap = max(pset.iter_cap, 1)
    budget = max(pset.budget, 1)
    used = 0
    invocations = []
    for pass_number in range(1, pass_cap + 1):
        this_budget = min(budget, iter_cap - used)
        final = pass_number == pass_cap or budget >= iter_cap - used
        outcome = script[pass_number - 1] if pass_number - 1 < len(script) else ("fail", 77)
        if outcome[0] == "conv":
            counted = min(outcome[1], this_budget)
            invocations.append((pass_number, this_budget, final, True, counted, 0, outcome[2]))
            used += counted
            return invocations, dict(status=GOOD if outcome[2] else MISCORRECTED, passes=pass_number,
                                     iters=used, unsat=0, data=True)
        invocations.append((pass_number, this_budget, final, False, this_budget, outcome[1], False))
        used += this_budget
        if final:
            return invocations, dict(status=FAILED, passes=pass_number, iters=used, unsat=outcome[1],
                                     data=True)
    raise AssertionError("turbo schedule ran past its pass cap")


@dataclass
class Sector:
    tag: int
    script: list = field(default_factory=lambda: [("conv", 3, True)])
    fill: int = 30
    len_ok: bool = True
    start_at: int = 0
    det_latency: int = None
    dec_latency: int = None
    slot: int = None
    pset: Pset = None
    start_cycle: int = None
    started: bool = False
    filled: bool = False
    killed: bool = False
    done_cycle: int = None
    order: int = None
    wait_det: int = None
    wait_dec: int = None
    windows: int = 0
    recovery: bool = False
    code: int = CODE_A
    dgo_cycles: list = field(default_factory=list)
    dgo_params: list = field(default_factory=list)
    dgo_windows: list = field(default_factory=list)


@dataclass
class Packet:
    tag: int
    status: int
    status_only: int
    passes: int
    iters: int
    unsat: int
    beats: list
    first_status: int
    cycle: int
    code: int = CODE_A


class Source:
    """Valid/stop source fed from a queue."""

    def __init__(self, env, name):
        self.valid = getattr(env.dut, name + "_valid")
        self.stop = getattr(env.dut, name + "_stop")
        self.data = getattr(env.dut, name + "_data")
        self.queue = collections.deque()
        self.driving = False
        self.xfer = False
        self.sent = []

    def reset(self):
        self.queue.clear()
        self.driving = False
        self.xfer = False
        self.valid.value = 0

    def drive(self):
        new_head = False
        if self.xfer:
            self.sent.append(self.queue.popleft())
            new_head = True
        driving = bool(self.queue)
        if driving != self.driving:
            self.valid.value = int(driving)
            new_head = True
        self.driving = driving
        if driving and new_head:
            self.data.value = self.queue[0]

    def sample(self):
        self.xfer = self.driving and int(self.stop.value) == 0


class Sink:
    """Valid/stop sink with a random stop."""

    def __init__(self, env, name, stop_chance):
        self.env = env
        self.name = name
        self.valid = getattr(env.dut, name + "_valid")
        self.stop = getattr(env.dut, name + "_stop")
        self.data = getattr(env.dut, name + "_data")
        self.stop_chance = stop_chance
        self.stopping = False
        self.taken = None

    def reset(self):
        self.taken = None
        self.stopping = False
        self.stop.value = 0

    def drive(self):
        stopping = self.stop_chance > 0 and self.env.rng.random() < self.stop_chance
        if stopping != self.stopping:
            self.stop.value = int(stopping)
        self.stopping = stopping

    def sample(self):
        self.taken = None
        if not self.stopping and int(self.valid.value):
            self.taken = int(self.data.value)


class CtlEnv:
    def __init__(self, dut, seed=None, timeout=200000):
        self.dut = dut
        seed = int(os.environ.get("MT_SEED", "1")) if seed is None else seed
        self.rng = random.Random(seed * 7919 + sum(map(ord, cocotb.top._name)))
        self.cycle = 0
        self.timeout = timeout
        self.in_reset = True
        self.errors = []
        self.tready_chance = 0.85
        self.det_latency = (4, 40)
        self.dec_latency = (4, 60)
        self.hrd_latency = (1, 5)

        self.sev = Source(self, "sbf_sev")
        self.bind = Source(self, "sbf_bind")
        self.ddone = Source(self, "det_ddone")
        self.cdone = Source(self, "dec_cdone")
        self.hrd_rsp = Source(self, "sbf_hrd_rsp")
        self.lms_done = Source(self, "lms_done")
        self.lms_pub = Source(self, "lms_pub")
        self.sources = [self.bind, self.sev, self.ddone, self.cdone, self.hrd_rsp, self.lms_done, self.lms_pub]
        self.grant = Sink(self, "sch_grant", 0.2)
        self.dgo = Sink(self, "rec_dgo", 0.2)
        self.cgo = Sink(self, "sch_cgo", 0.2)
        self.kill_sbf = Sink(self, "sch_kill_sbf", 0.2)
        self.kill_det = Sink(self, "sch_kill_det", 0.2)
        self.kill_dec = Sink(self, "sch_kill_dec", 0.2)
        self.hrd_req = Sink(self, "out_hrd_req", 0.1)
        self.lms_go = Sink(self, "sch_lms_go", 0.2)
        # mt_lms never stops its answers
        self.lan = Sink(self, "reg_lan", 0.0)
        self.sinks = [self.grant, self.dgo, self.cgo, self.kill_sbf, self.kill_det, self.kill_dec,
                      self.hrd_req, self.lms_go, self.lan]
        # mt_lms: the goes taken, and the training in progress
        self.lms_latency = (20, 200)
        self.lms_gos = []
        self.lans = []

        # register model
        self.stage_regs = list(RESET_REGS)
        self.apply_log = [(-1, list(RESET_REGS))]
        self.stage_recovery = list(RESET_REGS)
        self.active_recovery = list(RESET_REGS)
        self.ew_regs = [0, 0, 0]
        self.stage_r1 = list(R1_RESET)
        self.apply_log_r1 = [(-1, list(R1_RESET))]
        self.stage_recovery_r1 = list(R1_RESET)
        self.active_recovery_r1 = list(R1_RESET)
        self.ew_readers = 0

        # scoreboard
        self.pending = collections.deque()
        self.sectors = {}
        self.unknown_sectors = []
        self.slot_sector = {}
        self.packets = []
        self.records = []
        self.lms_records = []
        self.hold_tags = set()
        self.events = collections.Counter()
        self.apb_busy = False
        self.record_poll = True
        self.watch_races = False
        self.watch_records = False
        self.record_cycles = []
        self.aborted_tags = set()
        self.recovery_scripts = {}
        self.recovered = {}
        self.start_count = 0
        self.beats = []
        self._soft_reset()

    def _soft_reset(self):
        self.granted = None
        self.filling = None
        self.det_job = None
        self.dec_job = None
        self.hrd_pipe = collections.deque()
        self.beats = []
        self.tready = False
        self.start_now = None
        self.slot_sector = {}
        self.lms_job = None
        self.lms_queue = collections.deque()
        self.lms_free = False

    # clock, reset and the cycle loop

    async def start(self, reset_cycles=5):
        dut = self.dut
        # rst_n falls before the first rising clock edge. At time zero it holds
        # its random initial value and only a falling edge applies the
        # asynchronous reset, so without one the first edge would check the
        # random power-up state of the reset synchronizer and the units.
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        for name in ["psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot", "enc_error",
                     "m_axis_tready", "lms_place_free", "lms_training"]:
            getattr(dut, name).value = 0
        for source in self.sources:
            source.reset()
        for sink in self.sinks:
            sink.reset()
        await Timer(5, unit="ns")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
        cocotb.start_soon(self._loop())
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_out_of_reset()

    async def wait_out_of_reset(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not self.in_reset:
                break
        await RisingEdge(self.dut.clk)

    async def reset_pulse(self, cycles=3):
        """Assert rst_n in mid-traffic; every stand-in drops its work."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > self.timeout:
                self.error(f"watchdog: {self.timeout} cycles")
                raise AssertionError(f"watchdog: test ran past {self.timeout} cycles")
            if self.in_reset:
                for source in self.sources:
                    source.reset()
                for sink in self.sinks:
                    sink.reset()
                self._soft_reset()
                dut.m_axis_tready.value = 0
                self.tready = False
                dut.lms_place_free.value = 0
                dut.lms_training.value = 0
            else:
                self._apply_transfers()
                self._stand_ins()
                for source in self.sources:
                    source.drive()
                for sink in self.sinks:
                    sink.drive()
                tready = self.rng.random() < self.tready_chance
                if tready != self.tready:
                    dut.m_axis_tready.value = int(tready)
                self.tready = tready
            await ReadOnly()
            was_reset = self.in_reset
            self.in_reset = int(dut.rst_n_sync.value) == 0
            if self.in_reset:
                if int(dut.m_axis_tvalid.value) or int(dut.pready.value) or int(dut.irq.value):
                    self.error("output active while in reset")
                continue
            if was_reset:
                continue
            for source in self.sources:
                source.sample()
            for sink in self.sinks:
                sink.sample()
            self._sample_start()
            self._sample_output()
            if self.watch_races:
                self._sample_races()
            if self.watch_records and int(dut.rec_seen.value):
                self.record_cycles.append(self.cycle)

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error(text)

    # stand-ins

    def _apply_transfers(self):
        if self.grant.taken is not None:
            if self.granted is not None:
                self.error("second grant while one is outstanding")
            self.granted = self.grant.taken
        if self.kill_sbf.taken is not None:
            self.events["kill_sbf"] += 1
            sector = self.filling
            if sector is not None and sector.slot == self.kill_sbf.taken and not sector.filled:
                self._queue_filled(sector, killed=True)
        if self.dgo.taken is not None:
            self._take_dgo(self.dgo.taken)
        if self.kill_det.taken is not None:
            self.events["kill_det"] += 1
            job = self.det_job
            if job is not None and job["slot"] == self.kill_det.taken and not job["killed"]:
                job["killed"] = True
                job["due"] = min(job["due"], self.cycle + self.rng.randint(1, 3))
        if self.cgo.taken is not None:
            self._take_cgo(self.cgo.taken)
        if self.kill_dec.taken is not None:
            self.events["kill_dec"] += 1
            job = self.dec_job
            if job is not None and job["slot"] == self.kill_dec.taken and not job["killed"]:
                job["killed"] = True
                job["due"] = min(job["due"], self.cycle + self.rng.randint(1, 3))
        if self.lms_go.taken is not None:
            go = self.lms_go.taken
            entry = dict(slot=bits(go, P["LGO_SLOT_LSB"], P["SLOT_W"]), readers=bits(go, P["LGO_READERS_LSB"], 2),
                         mu=bits(go, P["LGO_MU_LSB"], 3), epoch=bits(go, P["LGO_EPOCH_LSB"], 16),
                         taps0=bits(go, P["LGO_TAPS0_LSB"], 30), taps1=bits(go, P["LGO_TAPS1_LSB"], 30),
                         cycle=self.cycle)
            self.lms_gos.append(entry)
            self.lms_queue.append(dict(entry))
        if self.lan.taken is not None:
            self.lans.append((self.cycle, self.lan.taken))
        if self.hrd_req.taken is not None:
            request = self.hrd_req.taken
            slot = bits(request, P["HD_SLOT_LSB"], P["SLOT_W"])
            block = bits(request, P["HD_BLOCK_LSB"], P["BLOCK_W"])
            if block >= INFO_BLOCKS:
                self.error(f"hard-decision read of block {block}")
            due = self.cycle + self.rng.randint(*self.hrd_latency)
            if self.hrd_pipe:
                due = max(due, self.hrd_pipe[-1][0])
            sector = self.slot_sector.get(slot)
            self.hrd_pipe.append((due, hd_word(sector.tag if sector else 0, block)))

    def _queue_filled(self, sector, killed):
        if sector.len_ok and not killed:
            sector.wait_det = self.cycle
        sector.filled = True
        sector.killed = killed
        payload = (P["SEV_KIND_FILLED"] | sector.slot << P["SEV_SLOT_LSB"]
                   | (int(sector.len_ok and not killed)) << P["SEV_LEN_OK_LSB"]
                   | int(killed) << P["SEV_KILLED_LSB"])
        self.sev.queue.append(payload)
        self.filling = None

    def _stand_ins(self):
        # sample input: one sector fills at a time, on the granted slot
        sector = self.filling
        if sector is not None and not sector.filled and self.cycle >= sector.start_cycle + sector.fill:
            self._queue_filled(sector, killed=False)
        self.start_now = None
        if self.filling is None and self.granted is not None and self.pending:
            head = self.pending[0]
            if self.cycle >= head.start_at:
                self.start_now = self.pending.popleft()

        # detector
        job = self.det_job
        if job is not None and self.cycle >= job["due"]:
            self.ddone.queue.append(job["slot"] | int(job["killed"]) << P["DDONE_KILLED_LSB"])
            self.det_job = None
            sector = self.slot_sector.get(job["slot"])
            if sector is not None and not job["killed"]:
                sector.wait_dec = self.cycle

        # decoder
        job = self.dec_job
        if job is not None and self.cycle >= job["due"]:
            if job["killed"]:
                payload = job["slot"] | 1 << P["CDONE_KILLED_LSB"]
            else:
                payload = (job["slot"] | int(job["converged"]) << P["CDONE_CONVERGED_LSB"]
                           | job["iters"] << P["CDONE_ITERS_LSB"] | job["unsat"] << P["CDONE_UNSAT_LSB"]
                           | int(job["crc_ok"]) << P["CDONE_CRC_OK_LSB"])
            self.cdone.queue.append(payload)
            self.dec_job = None
            sector = self.slot_sector.get(job["slot"])
            if sector is not None:
                sector.done_cycle = self.cycle
                if not job["killed"] and not job["converged"] and not job["final"]:
                    sector.wait_det = self.cycle

        # hard-decision reads
        while self.hrd_pipe and self.hrd_pipe[0][0] <= self.cycle:
            self.hrd_rsp.queue.append(self.hrd_pipe.popleft()[1])

        # mt_lms: one training at a time, its done, then one registered place_free pulse
        self.dut.lms_place_free.value = int(self.lms_free)
        self.lms_free = False
        if self.lms_done.xfer:
            self.lms_free = True
            self.lms_job = None
        if self.lms_job is None and self.lms_queue:
            self.lms_job = self.lms_queue.popleft()
            self.lms_job["due"] = self.cycle + self.rng.randint(*self.lms_latency)
        job = self.lms_job
        if job is not None and not job.get("done") and self.cycle >= job["due"]:
            job["done"] = True
            self.lms_done.queue.append(job["slot"])
        self.dut.lms_training.value = int(self.lms_job is not None or bool(self.lms_queue))

    def _take_dgo(self, payload):
        slot = bits(payload, P["DGO_SLOT_LSB"], P["SLOT_W"])
        pass_number = bits(payload, P["DGO_PASS_LSB"], P["PASS_W"])
        param = bits(payload, P["DGO_PARAM_LSB"], P["DET_PARAM_W"])
        windows = bits(payload, P["DGO_EWIN_LSB"], P["EWIN_W"])
        sector = self.slot_sector.get(slot)
        if sector is not None and windows != sector.windows:
            self.error(f"tag {sector.tag}: detector go with erasure windows {windows:#x}, "
                       f"expected {sector.windows:#x}")
        if self.det_job is not None:
            self.error(f"detector go for slot {slot} while busy")
        if sector is None:
            self.error(f"detector go for slot {slot} with no sector")
            return
        expected_param = sector.pset.det_param()
        sector.dgo_params.append(param)
        sector.dgo_windows.append(windows)
        if param != expected_param:
            self.error(f"tag {sector.tag}: detector parameters {param:#x}, expected {expected_param:#x}")
        sector.det_passes = getattr(sector, "det_passes", 0) + 1
        sector.dgo_cycles.append(self.cycle)
        if pass_number != sector.det_passes:
            self.error(f"tag {sector.tag}: detector pass {pass_number}, expected {sector.det_passes}")
        latency = sector.det_latency if sector.det_latency is not None else self.rng.randint(*self.det_latency)
        self.det_job = dict(slot=slot, due=self.cycle + latency, killed=False, tag=sector.tag)
        self._check_oldest(sector, "wait_det", "detector")
        self.events["dgo"] += 1

    def _take_cgo(self, payload):
        slot = bits(payload, P["CGO_SLOT_LSB"], P["SLOT_W"])
        pass_number = bits(payload, P["CGO_PASS_LSB"], P["PASS_W"])
        budget = bits(payload, P["CGO_BUDGET_LSB"], P["ITER_W"])
        final = bits(payload, P["CGO_FINAL_LSB"], 1)
        offset = bits(payload, P["CGO_OFFSET_LSB"], P["OFFSET_W"])
        sector = self.slot_sector.get(slot)
        if self.dec_job is not None:
            self.error(f"decoder go for slot {slot} while busy")
        if sector is None:
            self.error(f"decoder go for slot {slot} with no sector")
            return
        invocations, _ = turbo(sector.pset, sector.script)
        if not 1 <= pass_number <= len(invocations):
            self.error(f"tag {sector.tag}: decoder pass {pass_number} outside the schedule")
            return
        _, want_budget, want_final, converged, counted, unsat, crc_ok = invocations[pass_number - 1]
        code = bits(payload, P["CGO_CODE_LSB"], P["CODE_SEL_W"])
        want_offset = sector.pset.offset_b if sector.code == CODE_B else sector.pset.offset
        if (budget, final, offset, code) != (want_budget, int(want_final), want_offset, sector.code):
            self.error(f"tag {sector.tag} pass {pass_number}: decoder go budget {budget} final {final} "
                       f"offset {offset} code {code}, expected {want_budget} {int(want_final)} {want_offset} "
                       f"{sector.code}")
        sector.cgo_codes = getattr(sector, "cgo_codes", []) + [(code, offset)]
        if not want_final and not converged:
            unsat = self.rng.randrange(1 << 12)
        latency = sector.dec_latency if sector.dec_latency is not None else self.rng.randint(*self.dec_latency)
        self.dec_job = dict(slot=slot, due=self.cycle + latency, killed=False, converged=converged,
                            iters=counted, unsat=unsat, crc_ok=crc_ok, tag=sector.tag, final=want_final)
        self._check_oldest(sector, "wait_dec", "decoder")
        self.events["cgo"] += 1

    def _check_oldest(self, chosen, mark, unit):
        """The unit takes the oldest waiting sector; one waiting for a few cycles
        must have been visible to the scheduler."""
        for other in self.slot_sector.values():
            since = getattr(other, mark)
            if (other is not chosen and since is not None and since <= self.cycle - 8
                    and other.order is not None and chosen.order is not None and other.order < chosen.order
                    and other.tag not in self.aborted_tags):
                self.error(f"{unit} took tag {chosen.tag} before the older tag {other.tag}")
        setattr(chosen, mark, None)

    def _sample_start(self):
        sector = self.start_now
        if sector is None:
            return
        # the start beat is accepted on the coming edge, with the active set before it
        cfg = int(self.dut.cfg_pset_normal.value)
        regs = [r for edge, r in self.apply_log if edge <= self.cycle][-1]
        r1_regs = [r for edge, r in self.apply_log_r1 if edge <= self.cycle][-1]
        expected = Pset(regs, r1_regs)
        if cfg != expected.bus():
            self.error(f"tag {sector.tag}: active parameter bus {cfg:#x}, expected {expected.bus():#x}")
        sector.pset = expected
        sector.slot = self.granted
        sector.start_cycle = self.cycle
        sector.started = True
        if self.sectors.get(sector.tag) is sector:
            sector.order = self.start_count
            self.start_count += 1
        self.granted = None
        self.filling = sector
        self.slot_sector[sector.slot] = sector
        sector.version = int(self.dut.cfg_lms_version.value)
        payload = (P["SEV_KIND_START"] | sector.slot << P["SEV_SLOT_LSB"] | sector.tag << P["SEV_TAG_LSB"]
                   | cfg << P["SEV_PSET_LSB"] | sector.version << P["SEV_VERSION_LSB"])
        self.bind.queue.append(sector.tag)
        self.sev.queue.append(payload)

    def _sample_output(self):
        dut = self.dut
        if not (int(dut.m_axis_tvalid.value) and self.tready):
            return
        user = int(dut.m_axis_tuser.value)
        keep = int(dut.m_axis_tkeep.value)
        if keep != 0xFFFF:
            self.error(f"TKEEP {keep:#x}")
        self.beats.append((int(dut.m_axis_tdata.value), user))
        if int(dut.m_axis_tlast.value):
            first_user = self.beats[0][1]
            for _, beat_user in self.beats[:-1]:
                if beat_user != first_user:
                    self.error("TUSER changed inside a packet")
            last_diff = (first_user ^ user) & ~(0x7 << 8)
            if last_diff:
                self.error(f"last beat TUSER differs outside the status: {first_user:#x} {user:#x}")
            if user & 0x3 << 22:
                self.error(f"TUSER reserved bits set {user:#x}")
            packet = Packet(tag=bits(user, 0, 8), status=bits(user, 8, 3), status_only=bits(user, 11, 1),
                            passes=bits(user, 12, 3), iters=bits(user, 16, 6), unsat=bits(user, 24, 12),
                            beats=[d for d, _ in self.beats], first_status=bits(first_user, 8, 3),
                            cycle=self.cycle, code=bits(user, P["OU_CODE_LSB"], 1))
            self.packets.append(packet)
            self.beats = []

    def _sample_races(self):
        """Count the cycles where an abort reaches the scheduler together with an answer."""
        dut = self.dut
        if not int(dut.reg_cmd_valid.value):
            return
        if bits(int(dut.reg_cmd_data.value), P["CMD_KIND_LSB"], 2) != P["CMD_ABORT"]:
            return
        tag = bits(int(dut.reg_cmd_data.value), P["CMD_TAG_LSB"], 8)
        sector = self.sectors.get(tag)
        if sector is None or sector.slot is None:
            return
        if self.ddone.xfer and bits(self.ddone.queue[0], 0, 3) == sector.slot:
            self.events["abort_with_ddone"] += 1
        if self.cdone.xfer and bits(self.cdone.queue[0], 0, 3) == sector.slot:
            self.events["abort_with_cdone"] += 1
        if self.sev.xfer and self.sev.queue[0] & 1 and bits(self.sev.queue[0], 1, 3) == sector.slot:
            self.events["abort_with_filled"] += 1
        if int(dut.out_rel_valid.value) and int(dut.out_rel_data.value) == sector.slot:
            self.events["abort_with_rel"] += 1
        if int(dut.sch_cpl_valid.value) and bits(int(dut.sch_cpl_data.value), 0, 3) == sector.slot:
            self.events["abort_with_cpl"] += 1

    # test-facing helpers

    def add_sector(self, sector, known=True):
        self.pending.append(sector)
        if known:
            self.sectors[sector.tag] = sector
        else:
            self.unknown_sectors.append(sector)
        return sector

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, predicate, limit=100000, what="condition"):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if predicate():
                return
        raise AssertionError(f"timed out waiting for {what}")

    async def apb(self, addr, write=False, data=0, check_ready=True):
        """One APB4 access; returns (read data, slverr, access cycle)."""
        while self.apb_busy:
            await RisingEdge(self.dut.clk)
        self.apb_busy = True
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data
        dut.pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            access_cycle = self.cycle
            ready = int(dut.pready.value)
            rdata = int(dut.prdata.value)
            slverr = int(dut.pslverr.value)
            if ready:
                break
            waits += 1
            if check_ready:
                self.error(f"PREADY low in an access phase at {addr:#x}")
            await RisingEdge(dut.clk)
            if waits > 20:
                raise AssertionError("APB access never completed")
        if write and addr == ABORT:
            self.aborted_tags.add(data & 0xFF)
        if write and addr == APPLY and not slverr:
            regs = list(self.apply_log[-1][1])
            if data & 1:
                regs = list(self.stage_regs)
            self.apply_log.append((access_cycle + 1, regs))
            r1_regs = list(self.stage_r1) if data & 1 else list(self.apply_log_r1[-1][1])
            self.apply_log_r1.append((access_cycle + 1, r1_regs))
        if write and addr == APPLY and not slverr and data & 2:
            self.active_recovery = list(self.stage_recovery)
            self.active_recovery_r1 = list(self.stage_recovery_r1)
        if write and STAGE_NORMAL_R1 <= addr < STAGE_NORMAL_R1 + 32 and not slverr:
            index = (addr - STAGE_NORMAL_R1) // 4
            self.stage_r1[index] = data & r1_mask(index)
        if write and STAGE_RECOVERY_R1 <= addr < STAGE_RECOVERY_R1 + 32 and not slverr:
            index = (addr - STAGE_RECOVERY_R1) // 4
            self.stage_recovery_r1[index] = data & r1_mask(index)
        if write and addr == EW_READERS and not slverr:
            self.ew_readers = data & 0xF
        if write and STAGE_NORMAL <= addr < STAGE_NORMAL + 32 and not slverr:
            index = (addr - STAGE_NORMAL) // 4
            self.stage_regs[index] = data & param_mask(index)
        if write and STAGE_RECOVERY <= addr < STAGE_RECOVERY + 32 and not slverr:
            index = (addr - STAGE_RECOVERY) // 4
            self.stage_recovery[index] = data & param_mask(index)
        if write and addr in (EW0, EW1, EW_CTRL) and not slverr:
            self.ew_regs[(addr - EW0) // 4] = data & (0x3 if addr == EW_CTRL else 0xFFFFFFFF)
        if write and addr == RECOVER and not slverr:
            self._recovery_started(data & 0xFF, data >> 8 & 0xFF, access_cycle)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        self.apb_busy = False
        return rdata, slverr, access_cycle

    async def read(self, addr):
        rdata, slverr, _ = await self.apb(addr)
        return rdata, slverr

    async def write(self, addr, data):
        _, slverr, _ = await self.apb(addr, True, data)
        return slverr

    async def push(self, tag, in_order=False, hold=False, expect_ok=True, code=CODE_A):
        register = JOB_PUSH_B if code == CODE_B else JOB_PUSH
        slverr = await self.write(register, tag | int(in_order) << 8 | int(hold) << 9)
        if expect_ok is not None and bool(slverr) == expect_ok:
            self.error(f"push of tag {tag}: PSLVERR {slverr}, expected {int(not expect_ok)}")
        if hold and not slverr:
            self.hold_tags.add(tag)
        return slverr

    def window_bus(self):
        """Erasure windows of the EW registers as the channel field."""
        bus = 0
        for window in range(2):
            enable = self.ew_regs[2] >> window & 1
            first = self.ew_regs[window] & 0xFFFF
            last = self.ew_regs[window] >> 16
            readers = window_readers(self.ew_readers >> (2 * window))
            one = (enable << P["EW_EN_LSB"] | first << P["EW_FIRST_LSB"] | last << P["EW_LAST_LSB"]
                   | readers << P["EW_READERS_LSB"])
            bus |= one << (window * P["EW_ONE_W"])
        return bus

    def _recovery_started(self, held_tag, new_tag, cycle):
        """An accepted RECOVER: the held slot restarts under the new tag."""
        held = self.sectors.get(held_tag)
        job = self.recovery_scripts.pop(new_tag, None)
        if held is None or held.slot is None or job is None:
            self.error(f"RECOVER {held_tag} to {new_tag} accepted without a held sector or a script")
            return
        script, latencies = job
        sector = Sector(tag=new_tag, script=script, slot=held.slot, recovery=True, started=True, filled=True,
                        code=held.code, **latencies)
        sector.pset = Pset(self.active_recovery, self.active_recovery_r1)
        sector.windows = self.window_bus()
        sector.start_cycle = cycle
        sector.order = self.start_count
        sector.wait_det = cycle
        self.slot_sector[held.slot] = sector
        self.sectors[new_tag] = sector
        self.hold_tags.add(new_tag)
        self.recovered[held_tag] = sector

    async def recover(self, held_tag, new_tag, script=None, expect_ok=True, **latencies):
        """RECOVER write; the script is what the decoder stand-in answers for the new job."""
        self.recovery_scripts[new_tag] = (script if script is not None else [("conv", 3, True)], latencies)
        slverr = await self.write(RECOVER, held_tag | new_tag << 8)
        if bool(slverr) == expect_ok:
            self.error(f"RECOVER {held_tag} to {new_tag}: PSLVERR {slverr}, expected {int(not expect_ok)}")
        self.recovery_scripts.pop(new_tag, None)
        return slverr

    async def drain_records(self):
        while True:
            rec0, _ = await self.read(REC0)
            if not rec0 >> 31:
                return
            rec1, _ = await self.read(REC1)
            await self.write(REC_POP, 0)
            self.records.append(dict(tag=bits(rec0, 0, 8), status=bits(rec0, 8, 3), passes=bits(rec0, 12, 3),
                                     iters=bits(rec0, 16, 6), held=bits(rec0, 24, 1), unsat=bits(rec1, 0, 12),
                                     code=bits(rec0, 25, 1)))
            self.lms_records.append(dict(tag=bits(rec0, 0, 8), trained=bits(rec1, 12, 1), version=bits(rec1, 16, 8)))

    async def record_poller(self):
        while True:
            await self.cycles(97)
            if self.record_poll and not self.in_reset:
                await self.drain_records()

    async def settle(self, limit=60000):
        """Wait until the stand-ins, the output and the slot table are idle."""
        dut = self.dut
        quiet = 0
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            busy = (self.pending or self.filling is not None or self.det_job or self.dec_job or self.hrd_pipe
                    or self.lms_job is not None or self.lms_queue
                    or any(s.queue for s in self.sources) or int(dut.m_axis_tvalid.value)
                    or (int(dut.sch_busy_map.value) & ~int(dut.sch_held_map.value)))
            quiet = 0 if busy else quiet + 1
            if quiet > 40:
                await RisingEdge(dut.clk)
                return
        raise AssertionError("traffic did not settle")

    # scoreboard

    def expected_result(self, sector):
        if not sector.len_ok:
            return dict(status=FORMAT_ERROR, passes=0, iters=0, unsat=0, data=False)
        return turbo(sector.pset, sector.script)[1]

    def check_packet(self, packet, sector, aborted=None):
        """aborted: True when the test requires ABORTED, None when either is allowed."""
        result = self.expected_result(sector) if sector.pset is not None or not sector.len_ok else None
        if packet.status == ABORTED and aborted is not False:
            if len(packet.beats) == 1:
                if packet.beats[0] != 0:
                    self.error(f"tag {packet.tag}: aborted status-only beat with data")
                if packet.first_status != ABORTED:
                    self.error(f"tag {packet.tag}: one-beat packet changed status")
            elif len(packet.beats) > OUT_BEATS:
                self.error(f"tag {packet.tag}: cut packet of {len(packet.beats)} beats")
            else:
                # cut while in progress: the data beats before the cut are the sector's
                if packet.status_only:
                    self.error(f"tag {packet.tag}: cut packet marked status-only")
                for index, data in enumerate(packet.beats[:-1]):
                    if data != self._beat(sector.tag, index):
                        self.error(f"tag {packet.tag}: data beat {index} wrong in a cut packet")
                        break
            return
        if aborted:
            self.error(f"tag {packet.tag}: status {STATUS_NAMES[packet.status]}, expected ABORTED")
            return
        if result is None:
            self.error(f"tag {packet.tag}: packet for a sector that never started")
            return
        got = (packet.status, packet.passes, packet.iters, packet.unsat)
        want = (result["status"], result["passes"], result["iters"], result["unsat"])
        if got != want:
            self.error(f"tag {packet.tag}: status, passes, iterations, unsat {got}, expected {want}")
        if packet.code != sector.code:
            self.error(f"tag {packet.tag}: TUSER code {packet.code}, expected {sector.code}")
        if result["data"]:
            if packet.status_only or len(packet.beats) != (OUT_BEATS_B if sector.code == CODE_B else OUT_BEATS):
                self.error(f"tag {packet.tag}: {len(packet.beats)} beats, status only {packet.status_only}")
            else:
                for index, data in enumerate(packet.beats):
                    if data != self._beat(sector.tag, index):
                        self.error(f"tag {packet.tag}: data beat {index} {data:#x}")
                        break
        elif not packet.status_only or len(packet.beats) != 1 or packet.beats[0] != 0:
            self.error(f"tag {packet.tag}: expected one status-only beat")

    @staticmethod
    def _beat(tag, index):
        word = hd_word(tag, index // 2)
        return (word >> (128 * (index % 2))) & ((1 << 128) - 1)

    def packets_of(self, tag):
        return [p for p in self.packets if p.tag == tag]

    def check_all(self, aborted=(), either=(), absent=()):
        """Every known sector leaves exactly once, unknown sectors never."""
        counts = collections.Counter(p.tag for p in self.packets)
        for tag, sector in self.sectors.items():
            if tag in absent:
                if counts[tag]:
                    self.error(f"tag {tag}: {counts[tag]} packets, expected none")
                continue
            if counts[tag] != 1:
                self.error(f"tag {tag}: {counts[tag]} packets, expected one")
                continue
            packet = self.packets_of(tag)[0]
            if tag in aborted:
                self.check_packet(packet, sector, aborted=True)
            elif tag in either:
                self.check_packet(packet, sector, aborted=None)
            else:
                self.check_packet(packet, sector, aborted=False)
        for sector in self.unknown_sectors:
            if sector.tag not in self.sectors and counts[sector.tag]:
                self.error(f"unknown tag {sector.tag} left m_axis")

    def check_records(self):
        if len(self.records) != len(self.packets):
            self.error(f"{len(self.records)} records for {len(self.packets)} packets")
        for record, packet in zip(self.records, self.packets):
            want = dict(tag=packet.tag, status=packet.status, passes=packet.passes, iters=packet.iters,
                        unsat=packet.unsat, code=packet.code)
            got = {k: record[k] for k in want}
            if got != want:
                self.error(f"record {got} for packet {want}")
            held = int(packet.tag in self.hold_tags and packet.status in (FAILED, MISCORRECTED))
            if record["held"] != held and not getattr(self, "held_relaxed", False):
                self.error(f"tag {packet.tag}: record held {record['held']}, expected {held}")

    async def check_counters(self, sectors=None, unknown=None, drops=0):
        values = {}
        for index, name in enumerate(COUNTER_NAMES):
            values[name], _ = await self.read(COUNTERS + 4 * index)
        by_status = collections.Counter(p.status for p in self.packets)
        want = dict(GOOD=by_status[GOOD], FAILED=by_status[FAILED], MISCORRECTED=by_status[MISCORRECTED],
                    ABORTED=by_status[ABORTED], FORMAT_ERROR=by_status[FORMAT_ERROR],
                    ITERATIONS=sum(p.iters for p in self.packets), PASSES=sum(p.passes for p in self.packets),
                    RECORD_DROPS=drops)
        if sectors is not None:
            want["SECTORS"] = sectors
        if unknown is not None:
            want["UNKNOWN"] = unknown
        for name, value in want.items():
            if values[name] != value:
                self.error(f"counter {name} {values[name]}, expected {value}")

    def finish(self):
        if self.errors:
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")
