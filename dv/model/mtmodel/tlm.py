import dataclasses
from dataclasses import dataclass, field
from typing import Optional

import numpy as np

from . import code as code_module
from .code import INFO_COLS, PAYLOAD_BYTES, Z, bytes_from_bits
from .lms import LMS_FRAC, LMS_MU_RESET, lms_publish, lms_statistics, lms_update, seed_state
from .oec import (CTX_BROKEN, CTX_COLLECTING, CTX_FROZEN, CTX_NOT_COLLECTED, IRQ_GROUP_BROKEN, IRQ_MEMBER_DROP,
                  OuterModel, WriteGroups, decode_rebuild)
from .params import NP_SETS, RESET_READER1_REGS, RESET_REGS, ParamSet, enabled_windows
from .sector import (ABORTED, FAILED, FORMAT_ERROR, GOOD, MISCORRECTED, RECOVERED, RECOVERY_MISMATCH, STATUS_NAMES,
                     SectorResult, run_sector)

QUEUE_DEPTH = 16
RECORD_DEPTH = 16
SECTOR_BEATS = 4608
SAMPLES_PER_BEAT = 8
SAMPLE_W = 6
READER_BITS = SAMPLES_PER_BEAT * SAMPLE_W
READER1_FLAGS_LSB = 9
START_BIT = 8
OUT_BEATS = 264
BYTES_PER_BEAT = 16
KEEP_ALL = 0xFFFF

# codes, by the value of a code field
CODE_A = 0
CODE_B = 1
CODE_NAMES = ("A", "B")
INFO_BLOCKS_OF = (INFO_COLS, 129)
PAYLOAD_OF = (PAYLOAD_BYTES, 4124)
OUT_BEATS_OF = (OUT_BEATS, 258)
ENC_PAYLOAD_BEATS_OF = (528, 516)

# encoder streams
ENC_BYTES_PER_BEAT = 8
ENC_PAYLOAD_BEATS = 528
ENC_LAST_KEEP = 0x0F
ENC_KEEP_ALL = 0xFF
ENC_CODEWORD_BEATS = 576

# meeting windows of the interface specification, in cycles
PUSH_SETUP = 16
TAG_FREE_DELAY = 8
RECORD_DELAY = 8
ABORT_MEET = 4

# A push that meets a binding of a full queue has no window in the specification,
# so its outcome is left free for this many cycles.
MEET_WINDOW = 16

# status-only packets of jobs aborted in the queue that the output holds ahead of m_axis
ABORT_STORE = 7

# while the output has room, a kept place is freed within this many cycles
TAKE_DELAY = 16

ID_VALUE = 0x4D540100
CAPS_CODE_B = 1 << 4
CAPS_VALUE = 2 | CAPS_CODE_B

# register map
ID = 0x000
STATUS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
CAPS = 0x010
CLOCK_CTRL = 0x014
LMS_CTRL = 0x018
LMS_STATUS = 0x01C
STAGING_NORMAL = 0x040
STAGING_RECOVERY = 0x060
ACTIVE_NORMAL = 0x080
ACTIVE_RECOVERY = 0x0A0
APPLY = 0x0C0
JOB_PUSH = 0x100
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
JOB_PUSH_B = 0x130
COUNTERS = 0x140
COUNT_CLEAR = 0x17C
READER1_STAGING_NORMAL = 0x200
READER1_STAGING_RECOVERY = 0x220
READER1_ACTIVE_NORMAL = 0x240
READER1_ACTIVE_RECOVERY = 0x260
READER1_END = 0x280
ENC_GROUP = 0x300
OEC_OPEN = 0x304
OEC_REBUILD = 0x308
OEC_STATUS = 0x30C
CTX_BASE = 0x310
CTX_END = 0x350

COUNTER_NAMES = ("SECTORS", "GOOD", "FAILED", "MISCORRECTED", "ABORTED", "FORMAT_ERROR",
                 "UNKNOWN", "RECORD_DROPS", "ITERATIONS", "PASSES", "RECOVERED", "RECOVERY_MISMATCH")
STATUS_COUNTERS = {GOOD: "GOOD", FAILED: "FAILED", MISCORRECTED: "MISCORRECTED", ABORTED: "ABORTED",
                   FORMAT_ERROR: "FORMAT_ERROR", RECOVERED: "RECOVERED", RECOVERY_MISMATCH: "RECOVERY_MISMATCH"}

# IRQ_STATUS bits
IRQ_RECORD = 1 << 0
IRQ_JOB_REJECT = 1 << 1
IRQ_UNKNOWN_TAG = 1 << 2
IRQ_ABORT_UNKNOWN = 1 << 3
IRQ_RECORD_OVERFLOW = 1 << 4
IRQ_ENC_ERROR = 1 << 5
IRQ_OUTER = IRQ_MEMBER_DROP | IRQ_GROUP_BROKEN
IRQ_MASK = 0xFF

# CLOCK_CTRL bit 0, ENGINE_CLOCKS_ON
CLOCK_CTRL_MASK = 0x1

# noise-predictor adaptation, as in mt_params.vh
LMS_PLACES = 3
LMS_CTRL_MASK = 0x73
LMS_MU_LSB = 4
LMS_VERSION_MASK = 0xFFFF
LMS_EPOCH_MASK = 0xFFFF
LMS_TRAINING_BIT = 16
LMS_PLACES_LSB = 17
REC1_UNSAT_MASK = 0xFFF
REC1_TRAINED_BIT = 12
REC1_VERSION_LSB = 16
REC1_VERSION_MASK = 0xFF
TRAIN_BITS = INFO_COLS * Z
TRAIN_BITS_OF = tuple(blocks * Z for blocks in INFO_BLOCKS_OF)

# readers that each READER_MODE value selects for training; the unused value acts as reader 0
SELECTED_READERS = (0b01, 0b10, 0b11, 0b01)

# predictor registers of a set, two sets a register
NP_REGS = (2, 3, 4, 5)

# Landings and freed places are seen only through register reads, so an observation counts for a
# last beat or start beat only this many cycles later.
LMS_SLACK = 16

# an update is answered within 2,300 cycles of the later of its last beat and the answer before it
LMS_ANSWER_CYCLES = 2300

# readable fields of the eight parameter registers
PARAM_MASKS = (0x3F3F3F3F, 0x0000003F, 0x1F1F1F1F, 0x1F1F1F1F, 0x1F1F1F1F, 0x1F1F1F1F,
               0x0F0F0707, 0x3F3F0777)

# DEC_CTRL's offset of code B, beside the offset of code A in bits 2:0
DEC_CTRL = 7
OFFSET_B_LSB = 4
OFFSET_B_MASK = 7
OFFSET_B_RESET = RESET_REGS[DEC_CTRL] >> OFFSET_B_LSB & OFFSET_B_MASK
TOP_RESET_REGS = RESET_REGS
READER1_MASKS = (0x3F3F3F3F, 0x0000003F, 0x1F1F1F1F, 0x1F1F1F1F, 0x1F1F1F1F, 0x1F1F1F1F,
                 0x00000007, 0x00000003)

# named bits of the registers that traffic changes; every other bit reads zero
STATUS_QUEUED_MASK = 0x1F
STATUS_RECORD_BIT = 24
READ_MASKS = {STATUS: 0x013F3F1F, IRQ_STATUS: IRQ_MASK, REC0: 0x833F77FF, REC1: 0x00FF1FFF,
              LMS_CTRL: LMS_CTRL_MASK, LMS_STATUS: 0x0007FFFF}

RW, RO, WO = "RW", "RO", "WO"

MASK32 = 0xFFFFFFFF

# JOB_PUSH membership fields
MEMBER_BIT = 10
INDEX_LSB = 11
GROUP_LSB = 17
ENC_GROUP_CODE_BIT = 24
ENC_GROUP_MASK = 0x1033F | 1 << ENC_GROUP_CODE_BIT
OPEN_CODE_BIT = 31
CTX_CODE_BIT = 31
REC0_CODE_BIT = 25
TUSER_CODE_BIT = 15


def ctx_status(context):
    return CTX_BASE + 0x10 * context


def ctx_flags(context):
    return CTX_BASE + 0x10 * context + 4


def ctx_bitmap_lo(context):
    return CTX_BASE + 0x10 * context + 8


def ctx_bitmap_hi(context):
    return CTX_BASE + 0x10 * context + 12


def push_word(tag, in_order=False, hold=False, group=None, index=0):
    word = tag | int(in_order) << 8 | int(hold) << 9
    if group is not None:
        word |= 1 << MEMBER_BIT | (index & 0x3F) << INDEX_LSB | (group & 0x7FFF) << GROUP_LSB
    return word


def enc_group_word(G, E, enable=True, code=CODE_A):
    return (G & 0x3F) | (E & 3) << 8 | int(enable) << 16 | (code & 1) << ENC_GROUP_CODE_BIT


def open_word(context, group, G, E, code=CODE_A):
    return (group & 0x7FFF) | (G & 0x3F) << 16 | (E & 3) << 24 | (context & 3) << 28 | (code & 1) << OPEN_CODE_BIT


def push_address(code):
    return JOB_PUSH_B if code == CODE_B else JOB_PUSH


def rebuild_word(context, tag, a, b=None):
    word = (tag & 0xFF) | (context & 3) << 8 | (a & 0x3F) << 16
    if b is not None:
        word |= (b & 0x3F) << 24 | 1 << 31
    return word


def register_access(addr):
    """Access type of a byte address, or None when it is not a register."""
    if addr & 3:
        return None
    if addr in (ID, STATUS, CAPS):
        return RO
    if addr in (IRQ_STATUS, IRQ_ENABLE, CLOCK_CTRL, EW0, EW1, EW_CTRL, EW_READERS, LMS_CTRL):
        return RW
    if addr == LMS_STATUS:
        return RO
    if STAGING_NORMAL <= addr < ACTIVE_NORMAL or READER1_STAGING_NORMAL <= addr < READER1_ACTIVE_NORMAL:
        return RW
    if ACTIVE_NORMAL <= addr < APPLY or READER1_ACTIVE_NORMAL <= addr < READER1_END:
        return RO
    if addr in (APPLY, JOB_PUSH, JOB_PUSH_B, ABORT, RECOVER, RELEASE, TAG_UNRESERVE, REC_POP, COUNT_CLEAR):
        return WO
    if addr in (REC0, REC1):
        return RO
    if COUNTERS <= addr < COUNTERS + 4 * len(COUNTER_NAMES):
        return RO
    if addr == ENC_GROUP:
        return RW
    if addr in (OEC_OPEN, OEC_REBUILD):
        return WO
    if addr == OEC_STATUS or CTX_BASE <= addr < CTX_END:
        return RO
    return None


def tuser_fields(tuser):
    return {
        "tag": tuser & 0xFF,
        "status": (tuser >> 8) & 0x7,
        "status_only": (tuser >> 11) & 1,
        "passes": (tuser >> 12) & 0x7,
        "iterations": (tuser >> 16) & 0x3F,
        "unsat": (tuser >> 24) & 0xFFF,
        "code": (tuser >> TUSER_CODE_BIT) & 1,
        "reserved": (tuser >> 22) & 3,
    }


def make_tuser(tag, status, status_only, passes, iterations, unsat, code=CODE_A):
    return (tag | (status << 8) | (status_only << 11) | (passes << 12) | (code << TUSER_CODE_BIT)
            | (iterations << 16) | (unsat << 24))


def unpack_beats(tdata, tuser, reader=0):
    """Samples and erasure flags of one reader from a list of accepted beats."""
    # tdata is 96 bits wide, so each reader's half is cut out before numpy sees it
    lane_mask = (1 << READER_BITS) - 1
    data = np.asarray([(int(v) >> (READER_BITS * reader)) & lane_mask for v in tdata], dtype=np.uint64)
    shifts = (SAMPLE_W * np.arange(SAMPLES_PER_BEAT)).astype(np.uint64)
    raw = ((data[:, None] >> shifts[None, :]) & np.uint64(63)).astype(np.int64)
    samples = np.where(raw >= 32, raw - 64, raw).ravel()
    user = np.asarray(tuser, dtype=np.int64) >> (READER1_FLAGS_LSB if reader else 0)
    erased = ((user[:, None] >> np.arange(SAMPLES_PER_BEAT)[None, :]) & 1).astype(bool).ravel()
    return samples, erased


def pack_beats(samples, erased, samples1=None, erased1=None):
    """Beats (tdata, erasure flags of tuser) of a sector, the inverse of unpack_beats."""
    shifts = (SAMPLE_W * np.arange(SAMPLES_PER_BEAT)).astype(np.uint64)

    def reader_beats(values, flags):
        s = (np.asarray(values, dtype=np.int64) & 63).reshape(-1, SAMPLES_PER_BEAT).astype(np.uint64)
        e = np.asarray(flags, dtype=np.int64).reshape(-1, SAMPLES_PER_BEAT)
        words = np.bitwise_or.reduce(s << shifts[None, :], axis=1)
        bits = np.bitwise_or.reduce(e << np.arange(SAMPLES_PER_BEAT)[None, :], axis=1)
        return [int(v) for v in words], [int(v) for v in bits]

    tdata, flags = reader_beats(samples, erased)
    if samples1 is not None:
        if erased1 is None:
            erased1 = np.zeros(len(samples1), dtype=bool)
        tdata1, flags1 = reader_beats(samples1, erased1)
        tdata = [low | (high << READER_BITS) for low, high in zip(tdata, tdata1)]
        flags = [low | (high << READER1_FLAGS_LSB) for low, high in zip(flags, flags1)]
    return tdata, flags


@dataclass
class Job:
    tag: int
    in_order: bool
    hold: bool
    cycle: int
    member: Optional[tuple] = None
    code: int = CODE_A


@dataclass
class Sector:
    tag: int
    seq: Optional[int]
    job: Optional[Job]
    params: Optional[ParamSet]
    start_cycle: int
    data: list = field(default_factory=list)
    user: list = field(default_factory=list)
    state: str = "arriving"
    end_cycle: Optional[int] = None
    abort_cycle: Optional[int] = None
    race: bool = False
    slotless: bool = False
    first_cycle: Optional[int] = None
    left_cycle: Optional[int] = None
    result: object = None
    recovery: bool = False
    windows: tuple = ()
    completed: bool = False
    rebuild: object = None
    first_beat: Optional[int] = None
    versions: Optional[list] = None
    results: dict = field(default_factory=dict)
    seen_version: Optional[int] = None
    code: int = CODE_A
    queued_abort: bool = False

    @property
    def offset_b(self):
        return None if self.params is None else self.params.offset_b

    @property
    def out_beats(self):
        return OUT_BEATS_OF[self.code]

    @property
    def in_order(self):
        return self.job is not None and self.job.in_order

    @property
    def left(self):
        return self.left_cycle is not None


@dataclass
class Packet:
    data: list
    user: list
    keep: list
    cycles: list
    # cycle each beat was first offered, where the monitor gives it
    offers: Optional[list] = None

    @property
    def first_cycle(self):
        return self.cycles[0]

    @property
    def last_cycle(self):
        return self.cycles[-1]


@dataclass
class Codeword:
    data: list
    keep: list
    cycles: list
    user: Optional[list] = None


@dataclass
class Record:
    tag: int
    status: int
    passes: int
    iterations: int
    unsat: int
    held: bool
    sector: object = None
    trained: Optional[bool] = False
    update: object = None
    seen: bool = False
    code: int = CODE_A

    @property
    def version(self):
        """Low bits of the shadow's version, or None while more than one is possible."""
        if self.sector is None:
            return 0
        versions = self.sector.versions
        if self.sector.race and versions != [0]:
            return None
        if versions is None or len({v & REC1_VERSION_MASK for v in versions}) != 1:
            return None
        return versions[0] & REC1_VERSION_MASK


@dataclass
class Update:
    """One sector taken into training, in packet order."""
    sector: object
    last_cycle: int
    readers: int
    mu: int
    trained: Optional[bool]
    stats: dict = field(default_factory=dict)
    stale_cycle: Optional[int] = None
    outcome: Optional[str] = None
    version: Optional[int] = None
    published: dict = field(default_factory=dict)
    state_before: list = field(default_factory=list)
    seeded_before: int = 0
    landed_before: int = 0


class Trainer:
    """Statistics, update and publish of the adaptation, from the model."""

    @staticmethod
    def statistics(samples, erased, bits, taps):
        return lms_statistics(samples, erased, bits, taps)

    @staticmethod
    def update(state, stats, mu):
        return lms_update(state, stats, mu)

    @staticmethod
    def publish(state):
        return tuple((int(p1), int(p2)) for p1, p2 in lms_publish(state))

    @staticmethod
    def seed(predictors):
        return seed_state(predictors)


def predictor_regs(predictors):
    """The four predictor registers of eight (p1, p2) sets."""
    regs = []
    for n in range(len(NP_REGS)):
        value = 0
        for half in range(2):
            p1, p2 = predictors[2 * n + half]
            value |= (p1 & 0x1F) << (16 * half) | (p2 & 0x1F) << (16 * half + 8)
        regs.append(value)
    return regs


def predictors_of(params, reader):
    return tuple(tuple(pair) for pair in (params.np1 if reader else params.np))


class TopModel:
    """Transaction model of mt_top: registers, jobs and tags, framing, abort and delivery."""

    def __init__(self, code=None, cover=None, trainer=None, code_b=None):
        self.code = code
        self.code_b = code_b
        self.cover = cover or (lambda kind, value: None)
        self.trainer = trainer
        self.errors = []
        self.enc_checked = 0
        self.enc_errors = 0
        self.untimed_records = None
        self.reset(0)

    # state

    def reset(self, cycle):
        self.staging = [list(TOP_RESET_REGS), list(TOP_RESET_REGS)]
        self.active = [list(TOP_RESET_REGS), list(TOP_RESET_REGS)]
        self.staging1 = [list(RESET_READER1_REGS), list(RESET_READER1_REGS)]
        self.active1 = [list(RESET_READER1_REGS), list(RESET_READER1_REGS)]
        self.active_history = [(-1, ParamSet.from_regs(RESET_REGS, RESET_READER1_REGS))]
        self.irq_status = 0
        self.irq_maybe = 0
        self.irq_enable = 0
        self.ew = [0, 0, 0]
        self.ew_readers = 0
        self.clock_ctrl = 0
        self.clock_ctrl_cycle = cycle
        self.counters = {name: [0, 0] for name in COUNTER_NAMES}
        self.records = []
        self.queue = {}
        self.reserved = {}
        self.released = {}
        self.release_meet = {}
        self.held = {}
        self.held_sectors = {}
        self.expected = {}
        self.sectors = []
        self.open = None
        self.discarding = False
        self.beat_count = 0
        self.next_seq = 0
        self.bindings = []
        self.decision = cycle
        self.reset_cycle = cycle
        self.leave_cycle = None
        self.quiescent = False
        self.delivered = []
        self.enc_beats = []
        self.outer = OuterModel(self.error, self.member_waiting)
        self.outer.reset(cycle)
        self.groups = CodedWriteGroups(self.encode_codeword, self.error)
        self.last_codeword_code = None
        if self.untimed_records is not None:
            self.time_records()
        self.lms_reset()

    def member_waiting(self, group):
        """A queued or bound member job of the group whose packet has not started."""
        if any(job.member is not None and job.member[0] == group for job in self.queue.values()):
            return True
        return any(sector.job is not None and sector.job.member is not None and sector.job.member[0] == group
                   and sector.first_beat is None for sector in self.expected.values())

    def code_of(self, select):
        """The code object of a code field's value."""
        if select == CODE_A:
            return self.code
        if self.code_b is None:
            self.code_b = load_code_b()
        return self.code_b

    def encode_codeword(self, payload):
        bits, _ = self.code_of(payload_code(payload)).encode_payload(payload)
        return bytes_from_bits(bits)

    def decoding_params(self, sector, params=None):
        """The set a sector decodes with, its OFFSET taken from the field of the sector's code."""
        params = sector.params if params is None else params
        return params.for_code(sector.code)

    @property
    def enc_expected(self):
        return self.groups.expected()

    @property
    def enc_groups(self):
        return self.groups.groups

    def enc_pending(self):
        return list(self.groups.expected())

    def error(self, text):
        self.errors.append(text)
        return text

    def count(self, name, low, high=None):
        self.counters[name][0] += low
        self.counters[name][1] += low if high is None else high

    def set_irq(self, bits):
        self.irq_status |= bits

    def active_params(self, cycle):
        """Active normal set as it stands before the edge at cycle."""
        params = self.active_history[0][1]
        for change, value in self.active_history:
            if change < cycle:
                params = value
        return params


    def tag_in_use(self, tag, cycle):
        """True, False, or None where the specification leaves the answer free."""
        if tag in self.queue or tag in self.held:
            return True
        if tag in self.reserved:
            return True
        if tag in self.released and cycle - self.released[tag] <= self.release_meet.get(tag, 0):
            return None
        expect = self.expected.get(tag)
        if expect is not None:
            return True
        last = [s.left_cycle for s in self.sectors if s.tag == tag and s.left]
        if last and cycle - max(last) <= TAG_FREE_DELAY:
            return None
        return False

    def left_reset(self, cycle):
        """The block left reset on the edge at cycle."""
        self.leave_cycle = cycle

    def outstanding(self):
        return len(self.expected)

    # adaptation

    def lms_reset(self):
        self.lms_ctrl = LMS_MU_RESET << LMS_MU_LSB
        self.lms_writes = []
        self.lms_applies = []
        self.lms_updates = []
        self.lms_landings = []
        self.lms_next = 0
        self.lms_seeded = 0
        self.lms_state = [None, None]
        self.lms_seen = []
        self.lms_shadows_seen = []
        self.lms_places_seen = []
        self.lms_waiting = []
        self.lms_found = []
        self.lms_rec0 = None
        self.lms_now = 0

    def lms_error(self, text):
        self.lms_found.append(self.error(text))

    def take_found(self, found):
        found[:0] = self.lms_found
        self.lms_found = []
        return found

    def get_trainer(self):
        if self.trainer is None:
            self.trainer = Trainer()
        return self.trainer

    def lms_ctrl_at(self, cycle):
        """LMS_CTRL as it stands before the edge at cycle."""
        value = LMS_MU_RESET << LMS_MU_LSB
        for write, _, new in self.lms_writes:
            if write < cycle:
                value = new
        return value

    @property
    def lms_epoch(self):
        return len(self.lms_writes) & LMS_EPOCH_MASK

    @property
    def lms_version(self):
        """Landed updates that the model has placed, all of them known."""
        return len(self.lms_landings)

    def lms_predictors(self, cycle, version):
        """Both readers' active predictor fields before the edge at cycle, with version updates landed.

        Within an epoch, APPLY writes only disabled readers and a landing only enabled ones, so the two
        commute and a landing is placed at the end of its epoch.
        """
        reset = (ParamSet.from_regs(RESET_REGS, RESET_READER1_REGS))
        current = [predictors_of(reset, 0), predictors_of(reset, 1)]
        events = [(apply, 0, index) for index, (apply, _, _) in enumerate(self.lms_applies) if apply < cycle]
        for number, update in enumerate(self.lms_landings[:version]):
            ends = [write for write, _, _ in self.lms_writes if update.last_cycle <= write < cycle]
            events.append(((ends[0] if ends else cycle) - 0.5, 1, number))
        for _, kind, index in sorted(events):
            if kind == 0:
                _, staged, enables = self.lms_applies[index]
                for reader in range(2):
                    if not enables >> reader & 1:
                        current[reader] = staged[reader]
            else:
                update = self.lms_landings[index]
                for reader, sets in update.published.items():
                    current[reader] = sets
        return tuple(current)

    def lms_known(self, cycle):
        """Landed updates that a register read or a record has shown before the edge at cycle."""
        reads = [count for first, _, count in self.lms_seen if first <= cycle]
        shadows = [count for seen, count in self.lms_shadows_seen if seen <= cycle]
        return max(reads + shadows, default=0)

    def lms_possible(self, cycle):
        """Landed updates possible before the edge at cycle, or None where the model cannot tell yet."""
        count = 0
        for index, update in enumerate(self.lms_updates):
            if update.last_cycle >= cycle or update.trained is False:
                continue
            if index >= self.lms_next:
                return None
            if update.outcome == "landed":
                count += 1
        return count

    def lms_candidates(self, cycle):
        """Versions that a shadow taken at the edge at cycle can hold, or None while undecided."""
        high = self.lms_possible(cycle)
        if high is None:
            return None
        low = min(self.lms_known(cycle), high)
        return list(range(low, high + 1))

    def lms_taken(self, cycle):
        """Upper bound of the places taken before the edge at cycle."""
        trained = [update for update in self.lms_updates if update.trained is not False and update.last_cycle < cycle]
        known = self.lms_known(cycle - LMS_SLACK)
        finished = {id(update) for update in trained if update.outcome == "landed" and update.version <= known}
        for seen, places in self.lms_places_seen:
            if seen > cycle - LMS_SLACK:
                continue
            covered = [update for update in trained if update.last_cycle < seen - LMS_SLACK]
            finished |= {id(update) for update in covered[:max(len(covered) - places, 0)]}
        return len(trained) - len(finished)

    def lms_full(self, cycle):
        """True where reads after the edge at cycle show three earlier updates not yet landed at it."""
        # read data reflects the state before the setup edge, so only a read ending after the last beat
        # bounds the landings before it
        reads = [count for _, last, count in self.lms_seen if last > cycle]
        if not reads:
            return False
        landed = min(reads)
        taken = [update for update in self.lms_updates if update.trained is True and update.last_cycle < cycle
                 and update.stale_cycle is None and update.version is not None and update.version > landed]
        return len(taken) >= LMS_PLACES

    def lms_write(self, cycle, value):
        """Every write starts an epoch, and an update not yet seen landed may now be dropped."""
        old, new = self.lms_ctrl, value & LMS_CTRL_MASK
        self.lms_writes.append((cycle, old, new))
        self.lms_ctrl = new
        known = self.lms_known(cycle)
        first = None
        for index, update in enumerate(self.lms_updates):
            if update.trained is False or update.stale_cycle is not None or update.last_cycle > cycle:
                continue
            if update.version is not None and update.version <= known:
                continue
            update.stale_cycle = cycle
            first = index if first is None else first
        self.cover("lms_ctrl", "idle" if first is None else "training")
        if first is not None:
            self.lms_rollback(first)

    def lms_rollback(self, index):
        """Takes back the updates from index on, computed when their outcome still looked certain."""
        if index >= self.lms_next:
            return
        first = self.lms_updates[index]
        self.lms_state = list(first.state_before)
        self.lms_seeded = first.seeded_before
        del self.lms_landings[first.landed_before:]
        for update in self.lms_updates[index:self.lms_next]:
            update.published = {}
            update.version = None
            if update.stale_cycle is not None:
                update.outcome = None
        self.lms_next = index

    def lms_apply(self, cycle):
        staged = ParamSet.from_regs(self.staging[0], self.staging1[0])
        enables = self.lms_ctrl & 3
        self.lms_applies.append((cycle, (predictors_of(staged, 0), predictors_of(staged, 1)), enables))
        if enables:
            self.cover("lms_apply", "enabled")

    def lms_params(self, sector, version):
        base = self.decoding_params(sector)
        predictors = self.lms_predictors(sector.start_cycle, version)
        return dataclasses.replace(base, np=[list(pair) for pair in predictors[0]],
                                   np1=[list(pair) for pair in predictors[1]])

    def lms_result(self, sector, version):
        predictors = self.lms_predictors(sector.start_cycle, version)
        if predictors not in sector.results:
            samples, erased = unpack_beats(sector.data, sector.user)
            samples1, erased1 = unpack_beats(sector.data, sector.user, reader=1)
            sector.results[predictors] = run_sector(
                samples, erased, self.lms_params(sector, version), erasure_windows=sector.windows,
                code=self.code_of(sector.code),
                keep_debug=False, samples1=samples1, erased1=erased1)
        return sector.results[predictors]

    def adapted(self, sector):
        """A sector bound at a start beat, whose predictors can come from the adaptation."""
        return sector.params is not None and not sector.recovery and sector.rebuild is None

    def check_adapted(self, sector, packet, fail):
        """The packet against the result of every version the shadow can hold, keeping those it matches."""
        versions = sector.versions
        groups = {}
        for version in versions:
            groups.setdefault(self.lms_predictors(sector.start_cycle, version), []).append(version)
        kept = []
        outcome = None
        for predictors, group in groups.items():
            failures = []
            sector.result = self.lms_result(sector, group[0])
            outcome = self.check_outcome(sector, packet, failures.append)
            if not failures:
                kept += group
        if kept:
            sector.versions = kept
            sector.result = self.lms_result(sector, kept[0])
            if len(groups) > 1:
                self.cover("lms_versions", "several")
            return self.check_outcome(sector, packet, fail)
        sector.result = self.lms_result(sector, versions[0])
        outcome = self.check_outcome(sector, packet, fail)
        return outcome

    def lms_train(self, sector, packet, last):
        """The training decision at the last beat of a packet; returns the record's TRAINED, None if free."""
        cycle = packet.last_cycle
        if last["status"] != GOOD or last["status_only"] or not self.adapted(sector) or sector.slotless:
            return False, None
        ctrl = self.lms_ctrl_at(cycle)
        readers = SELECTED_READERS[sector.params.mode] & ctrl & 3
        if not readers:
            self.cover("lms_train", "not_enabled" if ctrl & 3 else "off")
            return False, None
        trained = True if self.lms_taken(cycle) < LMS_PLACES else None
        update = Update(sector, cycle, readers, ctrl >> LMS_MU_LSB & 7, trained)
        stale = [write for write, _, _ in self.lms_writes if write >= cycle]
        update.stale_cycle = stale[0] if stale else None
        result = sector.result if sector.result is not None else self.result(sector)
        length = TRAIN_BITS_OF[sector.code]
        bits = np.zeros(TRAIN_BITS, dtype=np.int64)
        bits[:length] = np.unpackbits(np.frombuffer(result.dataword, dtype=np.uint8), bitorder="little")[:length]
        for reader in range(2):
            if readers >> reader & 1:
                samples, erased = unpack_beats(sector.data, sector.user, reader)
                erased = erased[:TRAIN_BITS].copy()
                # The statistics take code A's length. Flags set after a code-B sector's 129 blocks keep every
                # later bit out of the sums and leave the earlier ones as they are.
                erased[length:] = True
                taps = sector.params.taps1 if reader else sector.params.taps
                update.stats[reader] = self.get_trainer().statistics(samples[:TRAIN_BITS], erased, bits, taps)
        self.lms_updates.append(update)
        self.cover("lms_train", "trained" if trained else "queue_full")
        self.cover("code_train", CODE_NAMES[sector.code])
        return trained, update

    def lms_seed(self, limit):
        """Seeds of the LMS_CTRL writes before the edge at limit, in order."""
        while self.lms_seeded < len(self.lms_writes) and self.lms_writes[self.lms_seeded][0] < limit:
            write, old, new = self.lms_writes[self.lms_seeded]
            predictors = None
            for reader in range(2):
                if new >> reader & 1 and not old >> reader & 1:
                    predictors = predictors or self.lms_predictors(write + 1, self.lms_version)
                    self.lms_state[reader] = self.get_trainer().seed(predictors[reader])
            self.lms_seeded += 1

    def lms_process(self):
        """Computes the updates in training order as far as every earlier outcome is known."""
        progress = False
        trainer = self.get_trainer() if self.lms_updates[self.lms_next:] else None
        while self.lms_next < len(self.lms_updates):
            update = self.lms_updates[self.lms_next]
            if update.trained is None:
                break
            if update.trained is False:
                self.lms_next += 1
                continue
            if update.stale_cycle is not None and update.outcome is None:
                break
            update.state_before = list(self.lms_state)
            update.seeded_before = self.lms_seeded
            update.landed_before = len(self.lms_landings)
            self.lms_seed(update.last_cycle)
            if update.stale_cycle is None:
                update.outcome = "landed"
            if update.outcome == "landed":
                states = {reader: trainer.update(self.lms_state[reader], stats, update.mu)
                          for reader, stats in update.stats.items()}
                for reader, state in states.items():
                    self.lms_state[reader] = state
                update.published = {reader: trainer.publish(state) for reader, state in states.items()}
                self.lms_landings.append(update)
                update.version = len(self.lms_landings)
            self.lms_next += 1
            progress = True
        if progress:
            self.lms_retry()

    def lms_resolve(self, cycle, count):
        """A VERSION read after an LMS_CTRL write, or a shadow taken after it, tells how many updates of the
        stale epoch landed before the write."""
        if self.lms_next >= len(self.lms_updates):
            return
        first = self.lms_updates[self.lms_next]
        if first.trained is not True or first.outcome is not None or first.stale_cycle is None \
                or first.stale_cycle >= cycle:
            return
        group = []
        for update in self.lms_updates[self.lms_next:]:
            if update.trained is False:
                continue
            if update.trained is True and update.stale_cycle == first.stale_cycle and update.outcome is None:
                group.append(update)
            elif update.last_cycle < cycle:
                return
        landed = count - self.lms_version
        if not 0 <= landed <= len(group):
            self.lms_error(f"cycle {cycle}: LMS_STATUS VERSION {count & LMS_VERSION_MASK} after the LMS_CTRL write "
                           f"at cycle {first.stale_cycle}, the model has {self.lms_version} landed and "
                           f"{len(group)} that may have landed")
            landed = min(max(landed, 0), len(group))
        for index, update in enumerate(group):
            update.outcome = "landed" if index < landed else "dropped"
            self.cover("lms_stale", update.outcome)
        self.lms_process()

    def lms_retry(self):
        waiting, self.lms_waiting = self.lms_waiting, []
        for sector, packet in waiting:
            self.lms_check_packet(sector, packet, lambda text: self.lms_error(
                f"packet tag {sector.tag} cycles {packet.first_cycle} to {packet.last_cycle}: {text}"))

    def lms_check(self, sector, packet, fail):
        if not self.adapted(sector):
            return self.check_outcome(sector, packet, fail)
        if not self.lms_writes:
            sector.versions = [0]
            return self.check_outcome(sector, packet, fail)
        if sector.state != "filled":
            sector.versions = self.lms_candidates(sector.start_cycle)
            return self.check_outcome(sector, packet, fail)
        return self.lms_check_packet(sector, packet, fail)

    def lms_check_packet(self, sector, packet, fail):
        versions = self.lms_candidates(sector.start_cycle)
        if versions is None:
            self.lms_waiting.append((sector, packet))
            return None
        sector.versions = versions
        outcome = self.check_adapted(sector, packet, fail)
        if sector.seen_version is not None:
            self.lms_version_seen(sector, sector.seen_version, f"tag {sector.tag} record", self.lms_found)
        return outcome

    def lms_status_read(self, cycle, rdata, found):
        version = rdata & LMS_VERSION_MASK
        training = rdata >> LMS_TRAINING_BIT & 1
        places = rdata >> LMS_PLACES_LSB & 3
        low = self.lms_known(cycle)
        count = low + ((version - low) & LMS_VERSION_MASK)
        high = self.lms_possible(cycle)
        if high is not None and count > high:
            found.append(self.error(f"cycle {cycle}: LMS_STATUS 0x{rdata:08X} VERSION {version}, the model has "
                                    f"{low} to {high} updates landed"))
            return
        # reads repeat the same values for long stretches, so only the first and last of a run are kept
        if self.lms_seen and self.lms_seen[-1][2] == count:
            self.lms_seen[-1][1] = cycle
        else:
            self.lms_seen.append([cycle, cycle, count])
        if self.lms_places_seen and self.lms_places_seen[-1][1] == places:
            self.lms_places_seen[-1] = (cycle, places)
        else:
            self.lms_places_seen.append((cycle, places))
        self.lms_resolve(cycle, count)
        taken = self.lms_taken(cycle)
        if places > min(taken, LMS_PLACES):
            found.append(self.error(f"cycle {cycle}: LMS_STATUS 0x{rdata:08X} shows {places} places taken, the "
                                    f"model has at most {taken}"))
        late = [update for update in self.lms_updates[:self.lms_next] if update.outcome == "landed"
                and update.version > count and cycle - update.last_cycle > LMS_PLACES * LMS_ANSWER_CYCLES + LMS_SLACK]
        if late:
            found.append(self.error(f"cycle {cycle}: LMS_STATUS 0x{rdata:08X}, the update of tag {late[0].sector.tag} "
                                    f"is not answered {cycle - late[0].last_cycle} cycles after its last beat"))
        if places == 0 and not training:
            self.cover("lms_status", "idle")
            certain = [update for update in self.lms_updates[:self.lms_next]
                       if update.outcome == "landed" and update.last_cycle < cycle - LMS_SLACK]
            if certain and certain[-1].version > count:
                found.append(self.error(f"cycle {cycle}: LMS_STATUS 0x{rdata:08X} idle with VERSION {version}, the "
                                        f"update of tag {certain[-1].sector.tag} is version "
                                        f"{certain[-1].version & LMS_VERSION_MASK}"))
        elif places:
            self.cover("lms_places", places)

    def lms_idle(self):
        """Every update placed, and the last read showed no place taken."""
        return (self.lms_next == len(self.lms_updates) and not self.lms_waiting
                and (not self.lms_places_seen or self.lms_places_seen[-1][1] == 0))

    def lms_record(self, cycle, rdata, found):
        """REC1 of the oldest record, read after a REC0 that showed it."""
        if self.lms_rec0 is None or not self.records:
            return
        rec0_cycle, rec0 = self.lms_rec0
        self.lms_rec0 = None
        record = self.records[0]
        if not rec0 >> 31 or record.seen:
            return
        if rec0 & 0xFF != record.tag:
            found.append(self.error(f"cycle {rec0_cycle}: REC0 0x{rec0:08X} shows tag {rec0 & 0xFF}, the oldest "
                                    f"record of the model is tag {record.tag}"))
            return
        record.seen = True
        trained = bool(rdata >> REC1_TRAINED_BIT & 1)
        version = rdata >> REC1_VERSION_LSB & REC1_VERSION_MASK
        where = f"cycle {cycle}: REC1 0x{rdata:08X} of tag {record.tag}"
        if (rdata & REC1_UNSAT_MASK) != record.unsat:
            found.append(self.error(f"{where}: unsatisfied {rdata & REC1_UNSAT_MASK}, expected {record.unsat}"))
        if record.trained is None:
            if trained and self.lms_full(record.update.last_cycle):
                found.append(self.error(f"{where}: TRAINED 1, but a later VERSION read shows three sectors "
                                        f"still in training at its last beat"))
            record.update.trained = trained
            record.trained = trained
            self.cover("lms_queue_full", "trained" if trained else "not_trained")
            self.lms_process()
        elif trained != record.trained:
            found.append(self.error(f"{where}: TRAINED {int(trained)}, expected {int(record.trained)}"))
        sector = record.sector
        if sector is None:
            if version:
                found.append(self.error(f"{where}: VERSION {version} for a packet with no shadow, expected 0"))
            return
        if sector.versions is None:
            # the shadow's version also tells how many updates of a stale epoch landed before it
            sector.seen_version = version
            self.lms_resolve(sector.start_cycle, self.lms_version + ((version - self.lms_version) & REC1_VERSION_MASK))
            return
        self.lms_version_seen(sector, version, where, found)

    def lms_version_seen(self, sector, version, where, found):
        # an abort that met the binding may have ended the job in the queue, with no shadow
        if sector.race and version == 0:
            return
        matching = [v for v in sector.versions if v & REC1_VERSION_MASK == version]
        if not matching:
            found.append(self.error(f"{where}: VERSION {version}, the shadow taken at cycle {sector.start_cycle} "
                                    f"holds {' or '.join(str(v & REC1_VERSION_MASK) for v in sector.versions)}"))
            return
        sector.versions = matching
        self.lms_shadows_seen.append((sector.start_cycle, matching[-1]))

    # APB

    def apb(self, cycle, addr, write, wdata, rdata, slverr, setup=None):
        """Check one completed access and apply its effects; returns the errors found.

        setup is the edge that ended the access's setup phase. Without it, an access that completes on the
        edge after the block left reset is taken to have been set up before that edge."""
        found = self.take_found(self.outer.advance(cycle))
        access = register_access(addr)
        name = f"{'write' if write else 'read'} 0x{addr:03X}"

        # an access set up on or before the edge that left reset ends with PSLVERR and has no effect
        if self.leave_cycle is not None and (cycle == self.leave_cycle + 1 if setup is None
                                             else setup <= self.leave_cycle < cycle):
            self.cover("after_reset", "setup_in_reset")
            if not slverr:
                found.append(self.error(f"cycle {cycle}: {name} set up before the block left reset at cycle "
                                        f"{self.leave_cycle} ended without PSLVERR"))
            return found

        def expect_error(expected):
            if expected is not None and bool(slverr) != expected:
                found.append(self.error(f"cycle {cycle}: {name} PSLVERR {int(slverr)}, expected {int(expected)}"))

        if access is None or (write and access == RO) or (not write and access == WO):
            self.cover("register_error", "unmapped" if access is None else f"{access}_{'write' if write else 'read'}")
            expect_error(True)
            if not write and rdata != 0:
                found.append(self.error(f"cycle {cycle}: {name} failed read returned 0x{rdata:08X}, expected 0"))
            return found

        self.lms_now = cycle
        self.decision = cycle - 1 if setup is None else setup
        if not write:
            expected = None if self.active_predictor_reg(addr) is not None else self.read_value(addr)
            expect_error(False)
            if rdata & ~READ_MASKS.get(addr, MASK32):
                found.append(self.error(f"cycle {cycle}: {name} returned 0x{rdata:08X}, with bits set outside "
                                        f"0x{READ_MASKS[addr]:08X}"))
            if expected is not None and rdata != expected:
                found.append(self.error(f"cycle {cycle}: {name} returned 0x{rdata:08X}, expected 0x{expected:08X}"))
            if addr in (REC0, REC1, STATUS, IRQ_STATUS) or addr >= COUNTERS and addr < COUNT_CLEAR:
                self.check_range_read(cycle, addr, rdata, found)
            if addr == OEC_STATUS or CTX_BASE <= addr < CTX_END:
                self.check_outer_read(cycle, addr, rdata, found)
            if addr == LMS_STATUS:
                self.lms_status_read(cycle, rdata, found)
            elif addr == REC0:
                self.lms_rec0 = (cycle, rdata)
            elif addr == REC1:
                self.lms_record(cycle, rdata, found)
            elif self.active_predictor_reg(addr) is not None:
                self.check_predictor_read(cycle, addr, rdata, found)
            return found

        wdata &= MASK32
        self.quiescent = False if addr in (JOB_PUSH, JOB_PUSH_B, ABORT, RECOVER, RELEASE, COUNT_CLEAR, APPLY,
                                           OEC_REBUILD) \
            else self.quiescent
        if addr == IRQ_STATUS:
            self.irq_status &= ~wdata & MASK32
            self.irq_maybe &= ~wdata & MASK32
            self.outer.irq_clear(wdata & IRQ_OUTER)
        elif addr == IRQ_ENABLE:
            self.irq_enable = wdata & IRQ_MASK
        elif STAGING_NORMAL <= addr < ACTIVE_NORMAL:
            bank = (addr - STAGING_NORMAL) // 0x20
            index = (addr & 0x1F) // 4
            self.staging[bank][index] = wdata & PARAM_MASKS[index]
        elif READER1_STAGING_NORMAL <= addr < READER1_ACTIVE_NORMAL:
            bank = (addr - READER1_STAGING_NORMAL) // 0x20
            index = (addr & 0x1F) // 4
            self.staging1[bank][index] = wdata & READER1_MASKS[index]
        elif addr in (EW0, EW1):
            self.ew[(addr - EW0) // 4] = wdata
        elif addr == EW_CTRL:
            self.ew[2] = wdata & 3
        elif addr == EW_READERS:
            self.ew_readers = wdata & 0xF
        elif addr == LMS_CTRL:
            self.lms_write(cycle, wdata)
        elif addr == CLOCK_CTRL:
            # ENGINE_CLOCKS_ON only; no result depends on it
            self.clock_ctrl = wdata & CLOCK_CTRL_MASK
            self.clock_ctrl_cycle = cycle
        elif addr == APPLY:
            if wdata & 1:
                self.lms_apply(cycle)
                self.active[0] = list(self.staging[0])
                self.active1[0] = list(self.staging1[0])
                params = ParamSet.from_regs(self.active[0], self.active1[0])
                self.active_history.append((cycle, params))
                self.cover("apply", "normal")
                self.cover("apply_mode", params.mode)
            if wdata & 2:
                self.active[1] = list(self.staging[1])
                self.active1[1] = list(self.staging1[1])
                self.cover("apply", "recovery")
        elif addr in (JOB_PUSH, JOB_PUSH_B):
            self.push(cycle, wdata, slverr, found, CODE_B if addr == JOB_PUSH_B else CODE_A)
            return found
        elif addr == ABORT:
            self.abort(cycle, wdata & 0xFF)
        elif addr == RECOVER:
            self.recover(cycle, wdata & 0xFF, (wdata >> 8) & 0xFF, slverr, found)
            return found
        elif addr == RELEASE:
            tag = wdata & 0xFF
            if tag in self.held:
                self.free_held(tag, cycle)
                self.cover("release", "held")
                expect_error(False)
            else:
                expect_error(True)
            return found
        elif addr == TAG_UNRESERVE:
            tag = wdata & 0xFF
            if tag in self.reserved:
                del self.reserved[tag]
                self.release(tag, cycle, 0)
                self.cover("unreserve", "reserved")
            else:
                self.cover("unreserve", "not_reserved")
        elif addr == REC_POP:
            popped = self.records.pop(0) if self.records else None
            if self.untimed_records is not None:
                self.pop_log.append((cycle, popped))
        elif addr == COUNT_CLEAR:
            self.counters = {n: [0, 0] for n in COUNTER_NAMES}
        elif addr == ENC_GROUP:
            found += self.groups.write(cycle, wdata, slverr)
            return found
        elif addr == OEC_OPEN:
            found += self.outer.open(cycle, wdata, slverr)
            return found
        elif addr == OEC_REBUILD:
            self.command_rebuild(cycle, wdata, slverr, found)
            return found
        expect_error(False)
        return found

    def read_value(self, addr):
        if addr == ID:
            return ID_VALUE
        if addr == LMS_CTRL:
            return self.lms_ctrl
        predictor = self.active_predictor_reg(addr)
        if predictor is not None:
            values = self.predictor_values(predictor, None)
            return values.pop() if len(values) == 1 else None
        if addr == CAPS:
            return CAPS_VALUE
        if addr == CLOCK_CTRL:
            return self.clock_ctrl
        if addr == EW_READERS:
            return self.ew_readers
        if READER1_STAGING_NORMAL <= addr < READER1_ACTIVE_NORMAL:
            return self.staging1[(addr - READER1_STAGING_NORMAL) // 0x20][(addr & 0x1F) // 4]
        if READER1_ACTIVE_NORMAL <= addr < READER1_END:
            return self.active1[(addr - READER1_ACTIVE_NORMAL) // 0x20][(addr & 0x1F) // 4]
        if addr == IRQ_ENABLE:
            return self.irq_enable
        if STAGING_NORMAL <= addr < ACTIVE_NORMAL:
            return self.staging[(addr - STAGING_NORMAL) // 0x20][(addr & 0x1F) // 4]
        if ACTIVE_NORMAL <= addr < APPLY:
            return self.active[(addr - ACTIVE_NORMAL) // 0x20][(addr & 0x1F) // 4]
        if addr in (EW0, EW1, EW_CTRL):
            return self.ew[(addr - EW0) // 4]
        if addr == ENC_GROUP:
            return self.groups.register
        return None

    @staticmethod
    def active_predictor_reg(addr):
        """(reader, register) of an active normal predictor register, else None."""
        for reader, base in ((0, ACTIVE_NORMAL), (1, READER1_ACTIVE_NORMAL)):
            index = (addr - base) // 4
            if base <= addr < base + 0x20 and index in NP_REGS:
                return reader, index - NP_REGS[0]
        return None

    def predictor_values(self, predictor, cycle):
        """Values the register can hold at the edge at cycle, None for now, over the versions possible."""
        reader, register = predictor
        if cycle is None:
            cycle = self.lms_now + 1
        versions = self.lms_candidates(cycle)
        if versions is None:
            return set()
        return {predictor_regs(self.lms_predictors(cycle, version)[reader])[register] for version in versions}

    def check_predictor_read(self, cycle, addr, rdata, found):
        allowed = self.predictor_values(self.active_predictor_reg(addr), cycle)
        if allowed and rdata not in allowed:
            found.append(self.error(f"cycle {cycle}: read 0x{addr:03X} returned 0x{rdata:08X}, expected "
                                    f"{' or '.join(f'0x{value:08X}' for value in sorted(allowed))}"))

    def check_range_read(self, cycle, addr, rdata, found):
        """STATUS 4:0 is compared with its bounds, the other fields and registers only when the block is quiescent."""
        if addr == STATUS:
            least, most = self.queue_places(self.decision)
            if not least <= rdata & STATUS_QUEUED_MASK <= most:
                found.append(self.error(f"cycle {cycle}: STATUS 0x{rdata:08X}, expected queued "
                                        f"{least}" + (f" to {most}" if most != least else "")
                                        + f" ({len(self.queue)} jobs and the places kept by jobs aborted in the "
                                          f"queue)"))
        if not self.quiescent:
            return
        if addr == STATUS:
            record = int(bool(self.records))
            if (rdata >> STATUS_RECORD_BIT & 1) != record:
                found.append(self.error(f"cycle {cycle}: STATUS 0x{rdata:08X}, expected record available {record}"))
            # the slot granted ahead of the next start beat may count as busy
            busy = (rdata >> 8) & 0xFF
            held = (rdata >> 16) & 0xFF
            training = min(self.lms_taken(cycle), LMS_PLACES)
            if held & ~busy or bin(busy & ~held).count("1") > 1 + training or bin(held).count("1") != len(self.held):
                found.append(self.error(f"cycle {cycle}: STATUS busy 0x{busy:02X} held 0x{held:02X} with "
                                        f"{len(self.held)} held tags and nothing in flight"))
        elif addr == IRQ_STATUS:
            allowed = {self.irq_status & ~IRQ_OUTER | bits | maybe for bits in self.outer.irq_allowed()
                       for maybe in {0, self.irq_maybe}}
            if rdata not in allowed:
                found.append(self.error(f"cycle {cycle}: IRQ_STATUS 0x{rdata:02X}, expected "
                                        f"{' or '.join(f'0x{value:02X}' for value in sorted(allowed))}"))
            else:
                self.outer.irq_seen(rdata & IRQ_OUTER)
                # once the block is quiescent, a flag left free is either set or never will be
                self.irq_status |= rdata & self.irq_maybe
                self.irq_maybe = 0
        elif addr in (REC0, REC1):
            if self.records:
                record = self.records[0]
                if addr == REC0:
                    expected = ((1 << 31) | record.tag | (record.status << 8) | (record.passes << 12)
                                | (record.iterations << 16) | (int(record.held) << 24)
                                | (record.code << REC0_CODE_BIT))
                else:
                    expected = record.unsat
                    version = record.version
                    if record.trained is None or version is None:
                        rdata &= REC1_UNSAT_MASK
                    else:
                        expected |= int(record.trained) << REC1_TRAINED_BIT | version << REC1_VERSION_LSB
            else:
                expected = 0 if addr == REC1 else None
                if addr == REC0 and rdata >> 31:
                    found.append(self.error(f"cycle {cycle}: REC0 0x{rdata:08X} valid with no record expected"))
            if expected is not None and rdata != expected:
                found.append(self.error(f"cycle {cycle}: {'REC0' if addr == REC0 else 'REC1'} 0x{rdata:08X}, "
                                        f"expected 0x{expected:08X}"))
        else:
            name = COUNTER_NAMES[(addr - COUNTERS) // 4]
            low, high = self.counters[name]
            if not low & MASK32 <= rdata <= high & MASK32:
                found.append(self.error(f"cycle {cycle}: counter {name} is {rdata}, expected "
                                        f"{low}" + (f" to {high}" if high != low else "")))

    def irq_allowed(self):
        """Levels of the irq pin that the model allows now."""
        return {bool((self.irq_status & ~IRQ_OUTER | bits | maybe) & self.irq_enable)
                for bits in self.outer.irq_allowed() for maybe in {0, self.irq_maybe}}

    def irq_expected(self):
        bits = self.outer.worlds[0].irq
        return bool((self.irq_status & ~IRQ_OUTER | bits) & self.irq_enable)

    def check_outer_read(self, cycle, addr, rdata, found):
        """OEC_STATUS and the context registers, against every value the read-path states allow."""
        decision = cycle - 1
        if addr == OEC_STATUS:
            allowed = self.outer.register_allowed(None, decision)
            if rdata not in allowed:
                found.append(self.error(f"cycle {cycle}: OEC_STATUS 0x{rdata:08X}, expected "
                                        f"{' or '.join(f'0x{value:08X}' for value in sorted(allowed))}"))
            return
        number, register = (addr - CTX_BASE) // 0x10, (addr & 0xF) // 4
        allowed = self.outer.register_allowed((number, register), decision)
        worlds = self.outer.context_read(number, register, decision, rdata)
        names = ("CTX_STATUS", "CTX_FLAGS", "CTX_BITMAP_LO", "CTX_BITMAP_HI")
        if worlds:
            self.outer.worlds = worlds
        else:
            found.append(self.error(f"cycle {cycle}: {names[register]} of context {number} 0x{rdata:08X}, expected "
                                    f"{' or '.join(f'0x{value:08X}' for value in sorted(allowed))}"))

    def command_rebuild(self, cycle, wdata, slverr, found):
        fields = decode_rebuild(wdata)
        errors, accepted = self.outer.command_rebuild(cycle, wdata, slverr, self.tag_in_use(fields["tag"], cycle))
        found += errors
        self.cover("rebuild", "accepted" if accepted else f"rejected {self.outer.last_rejection}")
        if accepted is None:
            return
        tag = fields["tag"]
        result = self.outer.rebuild_results()[0]
        code = self.context_code(fields["context"])
        sector = Sector(tag, None, None, None, cycle, state="filled", end_cycle=cycle, slotless=True,
                        completed=True, rebuild=self.outer.last_rebuild, code=code)
        sector.result = self.rebuild_result(result)
        self.cover("rebuild_code", CODE_NAMES[code])
        self.sectors.append(sector)
        self.expected[tag] = sector

    @staticmethod
    def rebuild_result(rebuild):
        return SectorResult(status=rebuild.status, passes=0, iterations=0, unsat=0, dataword=rebuild.dataword,
                            crc_ok=True)

    def predict_rebuild(self, context, a, b=None):
        return self.outer.predict_rebuild(context, a, b)

    def context_code(self, number):
        return self.outer.worlds[0].contexts[number].code

    def open_outcomes(self, word, cycle=None):
        return self.outer.open_outcomes(word, cycle)

    def rebuild_outcomes(self, word, cycle=None):
        fields = decode_rebuild(word)
        cycle = self.outer.cycle + 1 if cycle is None else cycle
        return self.outer.rebuild_outcomes(word, cycle, self.tag_in_use(fields["tag"], cycle))

    def enc_group_outcomes(self, word):
        return self.groups.write_outcomes(word)

    @property
    def last_rejection(self):
        return self.outer.last_rejection

    @property
    def rebuild(self):
        return self.outer.rebuild

    def member_outcome(self, tag):
        return self.outer.member_outcome(tag)

    def context(self, number):
        return self.outer.context(number)

    def register_allowed(self, addr, cycle=None):
        decision = self.outer.cycle if cycle is None else cycle - 1
        if addr == OEC_STATUS:
            return self.outer.register_allowed(None, decision)
        if CTX_BASE <= addr < CTX_END:
            return self.outer.register_allowed(((addr - CTX_BASE) // 0x10, (addr & 0xF) // 4), decision)
        return None

    # jobs

    def queue_places(self, cycle):
        """Least and most queue places taken before the edge at cycle, as STATUS 4:0 shows them."""
        least, most = self.kept_places(cycle)
        binding = sum(1 for bound in self.bindings if bound >= cycle - MEET_WINDOW)
        return len(self.queue) + least, len(self.queue) + binding + most

    @staticmethod
    def may_keep(sector):
        """A job aborted in the queue, or one whose abort met its binding, which the block may have taken first."""
        if sector.queued_abort:
            return True
        return sector.race and sector.seq is not None and sector.abort_cycle is not None

    def kept_places(self, cycle):
        """Least and most places kept by jobs aborted in the queue before the edge at cycle."""
        keeping = [sector for sector in self.sectors if self.may_keep(sector) and sector.abort_cycle < cycle]
        waiting = [sector for sector in keeping if not (sector.left and sector.left_cycle < cycle)]
        if not waiting:
            return 0, 0
        kept = set(map(id, keeping))
        others = [sector for sector in self.sectors if id(sector) not in kept]

        # least: the output takes a packet the moment it has room
        certain = sum(1 for sector in waiting if sector.queued_abort and not sector.race
                      and not (sector.left and sector.left_cycle <= cycle))
        offered = any(sector.first_cycle is not None and sector.first_cycle < cycle
                      and not (sector.left and sector.left_cycle <= cycle) for sector in others)
        least = max(0, certain - ABORT_STORE + int(offered))

        # most: each take comes TAKE_DELAY cycles after the output could have made it
        def room(edge):
            offer = any(sector.first_cycle is not None and sector.first_cycle - 1 <= edge
                        and not (sector.left and sector.left_cycle + 1 < edge) for sector in others)
            rebuilt = sum(1 for sector in others if sector.rebuild is not None and sector.start_cycle <= edge
                          and (sector.first_cycle is None or edge < sector.first_cycle))
            return ABORT_STORE - int(offer) - rebuilt

        start = min(sector.abort_cycle for sector in waiting)
        events = []
        untaken = 0
        for sector in keeping:
            if sector.left and sector.left_cycle < start:
                continue
            if sector.abort_cycle <= start:
                untaken += 1
            else:
                events.append((sector.abort_cycle, 1))
            if sector.left and sector.left_cycle < cycle:
                events.append((sector.left_cycle, -1))
        for sector in others:
            edges = (sector.first_cycle and sector.first_cycle - 1, sector.left_cycle and sector.left_cycle + 2,
                     sector.rebuild is not None and sector.start_cycle)
            events += [(edge, 0) for edge in edges if edge and start < edge < cycle]
        # a packet that joins on the edge that another leaves on is counted first
        events.sort(key=lambda event: (event[0], -event[1]))

        held = 0
        due = start + TAKE_DELAY if room(start) > 0 else None
        for edge, change in events + [(cycle - 1, 0)]:
            while due is not None and due <= edge:
                if untaken and held < room(due):
                    untaken -= 1
                    held += 1
                due = due + TAKE_DELAY if untaken and held < room(due) else None
            if change > 0:
                untaken += 1
            elif change < 0 and held:
                held -= 1
            elif change < 0:
                untaken = max(0, untaken - 1)
            if due is None and untaken and held < room(edge):
                due = edge + TAKE_DELAY
        return least, max(least, untaken)

    def push(self, cycle, wdata, slverr, found, code=CODE_A):
        tag = wdata & 0xFF
        in_order = bool(wdata >> 8 & 1)
        hold = bool(wdata >> 9 & 1)
        in_use = self.tag_in_use(tag, cycle)
        least, most = self.queue_places(self.decision)
        full = True if least >= QUEUE_DEPTH else (False if most < QUEUE_DEPTH else None)
        if in_use is True or full is True:
            expected = True
        elif in_use is None or full is None:
            expected = None
        else:
            expected = False
        self.cover("push", "rejected" if slverr else "accepted")
        self.cover("push_code", f"{CODE_NAMES[code]}_{'rejected' if slverr else 'accepted'}")
        if expected is not None and bool(slverr) != expected:
            reason = "in use" if in_use else ("queue full" if full else "free")
            found.append(self.error(f"cycle {cycle}: push{'' if code == CODE_A else ' B'} of tag {tag} ({reason}) "
                                    f"PSLVERR {int(slverr)}, expected {int(expected)}"))
        if expected is None:
            self.cover("push_meet", "rejected" if slverr else "accepted")
        if slverr:
            self.set_irq(IRQ_JOB_REJECT)
            return
        member = None
        if wdata >> MEMBER_BIT & 1:
            member = (wdata >> GROUP_LSB & 0x7FFF, wdata >> INDEX_LSB & 0x3F)
        self.queue[tag] = Job(tag, in_order, hold, cycle, member, code)
        self.reserved.pop(tag, None)

    def abort(self, cycle, tag):
        if tag in self.queue:
            job = self.queue.pop(tag)
            sector = Sector(tag, None, job, None, cycle, state="aborted", abort_cycle=cycle, slotless=True,
                            queued_abort=True)
            sector.end_cycle = cycle
            self.sectors.append(sector)
            self.expected[tag] = sector
            self.reserved[tag] = cycle
            self.cover("abort", "queued")
            return
        if tag in self.held:
            self.free_held(tag, cycle)
            self.cover("abort", "held")
            return
        sector = self.expected.get(tag)
        left = [other for other in self.sectors if other.tag == tag and other.left]
        last = max(left, key=lambda other: other.left_cycle) if left else None
        if sector is None and last is not None and cycle - last.left_cycle <= TAG_FREE_DELAY \
                and last.abort_cycle is None and last.rebuild is None \
                and self.released.get(tag, last.left_cycle - 1) < last.left_cycle:
            # the packet has left but the tag is not free yet, so the flag may or may not be set
            self.irq_maybe |= IRQ_ABORT_UNKNOWN
            self.cover("abort", "left")
            return
        if sector is None or sector.abort_cycle is not None:
            self.set_irq(IRQ_ABORT_UNKNOWN)
            self.cover("abort", "not_in_use")
            return
        sector.abort_cycle = cycle
        if sector.rebuild is not None:
            self.outer.kill(cycle)
            self.cover("abort", "rebuild")
            return
        if sector.state == "arriving":
            sector.state = "aborted"
            sector.end_cycle = cycle
            if cycle - sector.start_cycle <= ABORT_MEET:
                sector.race = True
                self.count("SECTORS", -1, 0)
                self.cover("abort", "binding")
            else:
                self.cover("abort", "arriving")
            self.open = None
            self.discarding = True
        elif sector.first_cycle is not None:
            self.cover("abort", "packet")
        elif sector.state == "format" or sector.completed:
            self.cover("abort", "completed")
        else:
            self.cover("abort", "processing")

    def preset_counter(self, name, value):
        """The testbench wrote value into the counter's register in the simulator."""
        self.counters[name] = [value, value]

    def mark_completed(self, tag):
        """The testbench has seen, at the ports, that the sector bound to tag has finished decoding."""
        sector = self.expected.get(tag)
        if sector is None or sector.state != "filled" or sector.first_cycle is not None:
            return False
        sector.completed = True
        return True

    def free_held(self, tag, cycle):
        del self.held[tag]
        self.held_sectors.pop(tag, None)
        self.release(tag, cycle, 0)

    def release(self, tag, cycle, meet):
        """The tag became free on the edge at cycle, and a push within meet cycles of it may find it in use."""
        self.released[tag] = cycle
        self.release_meet[tag] = meet

    def windows(self):
        """Enabled erasure windows as (first, last, reader mask)."""
        return enabled_windows(self.ew[:2], self.ew[2], self.ew_readers)

    def recover(self, cycle, held_tag, new_tag, slverr, found):
        held = held_tag in self.held
        in_use = self.tag_in_use(new_tag, cycle)
        if not held or in_use is True:
            expected = True
        elif in_use is None:
            expected = None
        else:
            expected = False
        if expected is not None and bool(slverr) != expected:
            reason = "not held" if not held else ("new tag in use" if in_use else "held, new tag free")
            found.append(self.error(f"cycle {cycle}: RECOVER of tag {held_tag} as {new_tag} ({reason}) "
                                    f"PSLVERR {int(slverr)}, expected {int(expected)}"))
        self.cover("recover", "rejected" if slverr else "accepted")
        if slverr or not held:
            return
        source = self.held_sectors[held_tag]
        self.free_held(held_tag, cycle)
        job = Job(new_tag, False, True, cycle, source.job.member if source.job is not None else None, source.code)
        params = ParamSet.from_regs(self.active[1], self.active1[1])
        sector = Sector(new_tag, None, job, params, cycle, data=source.data, user=source.user, state="filled",
                        end_cycle=cycle, recovery=True, windows=self.windows(), code=source.code)
        self.cover("recover_code", CODE_NAMES[source.code])
        self.sectors.append(sector)
        self.expected[new_tag] = sector
        self.cover("recover_windows", len(sector.windows))
        self.cover("recover_mode", params.mode)
        for window in sector.windows:
            self.cover("recover_window_readers", window[2])

    # sample input

    def beat(self, cycle, tdata, tuser, tid, tlast):
        self.quiescent = False
        start = bool(tuser >> 8 & 1)
        if start:
            self.close_open(cycle, "extra_start")
            self.start_sector(cycle, tid & 0xFF)
        elif self.open is None and not self.discarding:
            self.cover("framing", "no_start")
            return
        if self.discarding:
            self.beat_count += 1
            if tlast or self.beat_count >= SECTOR_BEATS:
                self.discarding = False
            return

        sector = self.open
        sector.data.append(tdata)
        sector.user.append(tuser & ~(1 << START_BIT))
        self.beat_count += 1
        if tlast and self.beat_count != SECTOR_BEATS:
            self.end_format(sector, cycle, "short")
        elif self.beat_count == SECTOR_BEATS and not tlast:
            self.end_format(sector, cycle, "long")
        elif tlast:
            sector.state = "filled"
            sector.end_cycle = cycle
            self.open = None
            self.cover("framing", "good")

    def start_sector(self, cycle, tag):
        self.beat_count = 0
        self.open = None
        self.discarding = False
        job = self.queue.get(tag)
        if job is not None and cycle - job.cycle <= PUSH_SETUP:
            raise ValueError(f"stimulus: start beat of tag {tag} at cycle {cycle} follows its push at "
                             f"cycle {job.cycle} too closely")
        if job is not None:
            del self.queue[tag]
            self.bindings = [bound for bound in self.bindings if cycle - bound <= MEET_WINDOW] + [cycle]
            params = self.active_params(cycle)
            sector = Sector(tag, self.next_seq, job, params, cycle, code=job.code)
            self.next_seq += 1
            self.sectors.append(sector)
            self.expected[tag] = sector
            self.open = sector
            self.count("SECTORS", 1)
            self.cover("bind", "in_order" if job.in_order else "completion")
            self.cover("bind_code", f"{CODE_NAMES[job.code]}_{'in_order' if job.in_order else 'completion'}")
            return
        if tag in self.reserved:
            race = cycle - self.reserved[tag] <= ABORT_MEET
            del self.reserved[tag]
            self.release(tag, cycle, PUSH_SETUP)
            self.cover("framing", "reserved_tag")
            if race:
                # the block may have bound the sector first, and then its packet has the job's code
                self.count("SECTORS", 0, 1)
                aborted = self.expected.get(tag)
                if aborted is not None and aborted.slotless and aborted.job is not None:
                    aborted.race = True
                    aborted.code = aborted.job.code
        else:
            self.count("UNKNOWN", 1)
            self.set_irq(IRQ_UNKNOWN_TAG)
            self.cover("framing", "unknown_tag")
        self.discarding = True

    def close_open(self, cycle, reason):
        if self.open is not None:
            self.end_format(self.open, cycle, reason)
        elif self.discarding:
            self.discarding = False

    def end_format(self, sector, cycle, reason):
        sector.state = "format"
        sector.end_cycle = cycle
        self.open = None
        self.discarding = reason == "long"
        self.cover("framing", reason)

    def end_by_reset(self):
        if self.open is not None:
            self.cover("framing", "reset")

    # results

    def result(self, sector):
        if sector.result is None and self.lms_writes and self.adapted(sector) and sector.versions:
            sector.result = self.lms_result(sector, sector.versions[0])
        if sector.result is None:
            samples, erased = unpack_beats(sector.data, sector.user)
            samples1, erased1 = unpack_beats(sector.data, sector.user, reader=1)
            sector.result = run_sector(samples, erased, self.decoding_params(sector), erasure_windows=sector.windows,
                                       code=self.code_of(sector.code), keep_debug=False, samples1=samples1,
                                       erased1=erased1)
        return sector.result

    def expected_tuser(self, sector):
        if sector.state == "format":
            return make_tuser(sector.tag, FORMAT_ERROR, 1, 0, 0, 0, sector.code)
        result = self.result(sector)
        return make_tuser(sector.tag, result.status, 0, result.passes, result.iterations, result.unsat, sector.code)

    # output

    def packet_started(self, cycle, tag):
        """First beat of a packet, so that an abort can tell a packet in progress."""
        sector = self.expected.get(tag)
        if sector is not None and sector.first_cycle is None:
            sector.first_cycle = cycle
            if sector.rebuild is not None:
                self.outer.rebuild_offered(cycle)

    def packet_first_beat(self, cycle, tag, tuser):
        """The first beat of a packet transferred; a GOOD member packet may be collected from here."""
        found = self.outer.advance(cycle)
        sector = self.expected.get(tag)
        if sector is None or sector.job is None or sector.job.member is None or sector.first_beat is not None:
            return found
        sector.first_beat = cycle
        fields = tuser_fields(tuser)
        good = fields["status"] == GOOD and not fields["status_only"]
        self.outer.first_beat(cycle, tag, sector.job.member, good, sector.code)
        if not good:
            self.cover("member_outcome", "ignored")
        return found

    def packet(self, packet: Packet):
        """Check one packet that left m_axis; returns the errors found."""
        found = self.outer.advance(packet.last_cycle)
        member_sector = self.expected.get(tuser_fields(packet.user[0])["tag"])
        if member_sector is not None and member_sector.job is not None and member_sector.job.member is not None \
                and member_sector.first_beat is None:
            self.packet_first_beat(packet.first_cycle, member_sector.tag, packet.user[0])
        first = tuser_fields(packet.user[0])
        last = tuser_fields(packet.user[-1])
        tag = first["tag"]
        where = f"packet tag {tag} cycles {packet.first_cycle} to {packet.last_cycle}"

        def fail(text):
            found.append(self.error(f"{where}: {text}"))

        for index, (keep, user) in enumerate(zip(packet.keep, packet.user)):
            if keep != KEEP_ALL:
                fail(f"beat {index} TKEEP 0x{keep:04X}")
                break
            if tuser_fields(user)["reserved"]:
                fail(f"beat {index} TUSER 0x{user:09X} has reserved bits set")
                break
        for index, user in enumerate(packet.user[:-1]):
            if user != packet.user[0]:
                fail(f"beat {index} TUSER 0x{user:09X} differs from beat 0 0x{packet.user[0]:09X}")
                break
        if (packet.user[-1] & ~0x700) != (packet.user[0] & ~0x700):
            fail(f"last beat TUSER 0x{packet.user[-1]:09X} differs from beat 0 beyond the status")

        sector = self.expected.pop(tag, None)
        if sector is None:
            fail("no job with this tag is expecting a packet")
            return found
        # an abort that met the binding may have ended the job in the queue, whose packet has code A
        codes = {sector.code, CODE_A} if sector.race else {sector.code}
        if first["code"] not in codes:
            fail(f"TUSER 0x{packet.user[0]:09X} code {CODE_NAMES[first['code']]}, expected "
                 f"{CODE_NAMES[sector.code]}")
        self.cover("packet_code", f"{CODE_NAMES[first['code']]}_{len(packet.data)}"
                   if len(packet.data) in (1, *OUT_BEATS_OF) else f"{CODE_NAMES[first['code']]}_cut")
        if sector.first_cycle is None:
            sector.first_cycle = packet.first_cycle
        sector.left_cycle = packet.last_cycle

        if not sector.slotless and sector.in_order:
            for other in self.sectors:
                if (other.seq is not None and other.seq < sector.seq and not other.left
                        and not other.race and other.tag in self.expected
                        and self.expected[other.tag] is other):
                    fail(f"in-order sector seq {sector.seq} left before tag {other.tag} seq {other.seq}")
                    break

        if sector.rebuild is not None:
            outcome = self.check_rebuild(sector, packet, fail)
        else:
            outcome = self.lms_check(sector, packet, fail)
            if sector.job is not None and sector.job.member is not None:
                self.end_member(sector, packet)
        self.cover("status", STATUS_NAMES.get(last["status"], "illegal"))
        if sector.recovery:
            self.cover("delivery", "recovery")
        else:
            self.cover("delivery", "slotless" if sector.slotless else ("in_order" if sector.in_order else "completion"))
        if outcome:
            self.cover("abort_outcome", outcome)
        # an ABORT that met the last beat of a whole packet may find the tag already left
        if outcome == "original" and packet.last_cycle - sector.abort_cycle <= ABORT_MEET:
            self.irq_maybe |= IRQ_ABORT_UNKNOWN

        status = last["status"]
        if status in STATUS_COUNTERS:
            self.count(STATUS_COUNTERS[status], 1)
        self.count("ITERATIONS", last["iterations"])
        self.count("PASSES", last["passes"])
        held = (sector.job is not None and sector.job.hold and status in (FAILED, MISCORRECTED)
                and not sector.slotless)
        # an abort that met the last beat takes the held row, so the slot is released at once
        if held and sector.abort_cycle is not None:
            held = False
            self.release(tag, packet.last_cycle, TAG_FREE_DELAY)
        if held:
            self.held[tag] = packet.last_cycle
            self.held_sectors[tag] = sector
            self.cover("hold", "recovery" if sector.recovery else "held")
        trained, update = self.lms_train(sector, packet, last)
        shadow = sector if self.adapted(sector) and not sector.slotless else None
        record = Record(tag, status, last["passes"], last["iterations"], last["unsat"], held, shadow, trained, update,
                        code=first["code"] if first["code"] in codes else sector.code)
        if self.untimed_records is not None:
            self.untimed_records.append((record, packet.last_cycle))
        else:
            self.push_record(record)
        self.delivered.append((tag, status, packet.last_cycle))
        if update is not None:
            self.lms_process()
        return self.take_found(found)

    def check_rebuild(self, sector, packet, fail):
        """A rebuilt packet against every result the read-path states give, keeping those it matches."""
        results = self.outer.rebuild_results()
        outcome = None
        for result in results:
            failures = []
            sector.result = self.rebuild_result(result)
            outcome = self.check_outcome(sector, packet, failures.append)
            if not failures:
                self.outer.keep_rebuild(result)
                break
        else:
            sector.result = self.rebuild_result(results[0])
            outcome = self.check_outcome(sector, packet, fail)
        self.outer.rebuild_left(packet.last_cycle)
        if sector.abort_cycle is None:
            self.cover("rebuild_status", STATUS_NAMES.get(sector.result.status))
        return outcome

    def end_member(self, sector, packet):
        first = tuser_fields(packet.user[0])
        last = tuser_fields(packet.user[-1])
        if first["status"] != GOOD or first["status_only"]:
            return
        cut = last["status"] == ABORTED
        payload = self.result(sector).dataword[:PAYLOAD_OF[sector.code]]
        self.outer.packet_end(packet.last_cycle, sector.tag, payload, cut)
        outcomes = self.outer.member_outcome(sector.tag)
        for outcome in outcomes:
            self.cover("member_outcome", outcome)

    def push_record(self, record):
        if len(self.records) >= RECORD_DEPTH:
            self.count("RECORD_DROPS", 1)
            self.set_irq(IRQ_RECORD_OVERFLOW)
            self.cover("record", "dropped")
        else:
            self.records.append(record)
        self.set_irq(IRQ_RECORD)

    # record pushes timed by the testbench

    def time_records(self):
        """Records wait for record_pushed, for a test that sees the edge of every push on the irq pin."""
        self.untimed_records = []
        self.pop_log = []

    def record_pushed(self, cycle):
        """The oldest waiting record was pushed on the edge at cycle; returns the errors found.

        A REC_POP on that edge or before it makes room. Pops after the edge may already have been
        applied, so they are undone and applied again after the push.
        """
        found = []
        if not self.untimed_records:
            found.append(self.error(f"cycle {cycle}: a record was pushed with no packet waiting for one"))
            return found
        record, last_cycle = self.untimed_records.pop(0)
        if not last_cycle <= cycle <= last_cycle + RECORD_DELAY:
            found.append(self.error(f"cycle {cycle}: record of tag {record.tag} pushed, the last beat of its "
                                    f"packet was at cycle {last_cycle}"))
        later = [(pop, popped) for pop, popped in self.pop_log if pop > cycle]
        for _, popped in reversed(later):
            if popped is not None:
                self.records.insert(0, popped)
        self.push_record(record)
        self.pop_log = [(pop, self.records.pop(0) if self.records else None) for pop, _ in later]
        return found

    def check_outcome(self, sector, packet, fail):
        first = tuser_fields(packet.user[0])
        last = tuser_fields(packet.user[-1])
        beats = len(packet.data)
        abort = sector.abort_cycle
        late = abort is not None and sector.first_cycle <= abort + ABORT_MEET

        # aborted before its packet could start, one status-only beat
        if abort is not None and beats == 1 and last["status"] == ABORTED and last["status_only"]:
            if packet.data[0] != 0:
                fail("status-only beat has nonzero TDATA")
            if last["unsat"]:
                fail(f"ABORTED packet reports {last['unsat']} unsatisfied checks")
            if sector.state in ("aborted", "format") or sector.slotless:
                if last["passes"] or last["iterations"]:
                    fail(f"ABORTED packet reports {last['passes']} passes and {last['iterations']} "
                         f"iterations for a sector that never finished arriving")
            elif sector.completed:
                # every pass has run, so the counts are the finished ones or zero
                result = self.result(sector)
                if (last["passes"], last["iterations"]) not in ((0, 0), (result.passes, result.iterations)):
                    fail(f"ABORTED packet of a completed sector reports {last['passes']} passes and "
                         f"{last['iterations']} iterations, the sector ran {result.passes} and {result.iterations}")
            else:
                result = self.result(sector)
                if last["passes"] > result.passes or last["iterations"] > result.iterations:
                    fail(f"ABORTED packet reports {last['passes']} passes and {last['iterations']} "
                         f"iterations, the sector needs {result.passes} and {result.iterations}")
            return "status_only"

        if abort is not None and not late:
            fail(f"abort at cycle {abort} but the packet is {beats} beats with status {last['status']}")
            return None
        if abort is None and sector.state == "aborted":
            fail("sector ended without an abort")
            return None
        if sector.state == "arriving":
            fail(f"packet left before the last beat of its sector, after {len(sector.data)} beats")
            return None

        expected = self.expected_tuser(sector)
        if sector.state == "format":
            if packet.user[-1] != expected or beats != 1 or packet.data[0] != 0:
                fail(f"{beats} beats TUSER 0x{packet.user[-1]:09X}, expected one status-only beat "
                     f"0x{expected:09X}")
            return "original" if abort is not None else None

        # data packet, possibly cut short by an abort
        result = self.result(sector)
        if first["status_only"] or packet.user[0] != expected:
            fail(f"TUSER 0x{packet.user[0]:09X}, expected 0x{expected:09X} "
                 f"({result.status_name}, {result.passes} passes, {result.iterations} iterations, "
                 f"{result.unsat} unsatisfied)")
        out_beats = sector.out_beats
        cut = beats < out_beats or last["status"] == ABORTED
        # The beat on offer in the cycle that ends at the abort's edge leaves unchanged and the next beat is the
        # ABORTED one, cut or whole. A beat that transfers on that edge is the one on offer.
        in_progress = abort is not None and sector.first_cycle <= abort
        if in_progress:
            data_cycles = packet.cycles[:-1] if cut else packet.cycles
            before = sum(1 for c in data_cycles if c < abort)
            if packet.offers is None:
                on_offer = any(c >= abort for c in data_cycles)
            else:
                on_offer = any(offer <= abort <= c for offer, c in zip(packet.offers, data_cycles))
            allowed = before + int(on_offer)
        if cut:
            if abort is None:
                fail(f"{beats} beats, expected {out_beats}, and no abort was written")
            elif last["status"] != ABORTED:
                fail(f"packet cut at {beats} beats with status {last['status']}, expected ABORTED")
            if in_progress:
                if beats - 1 > allowed:
                    fail(f"{beats - 1} data beats, {before} before the abort at cycle {abort} and "
                         f"{'a' if on_offer else 'no'} beat on offer in the cycle ending there, expected at most "
                         f"{allowed}")
            elif abort is not None:
                # the abort met the completion, and the packet started after it
                after = sum(1 for c in packet.cycles if c > abort + ABORT_MEET)
                if after > 2:
                    fail(f"{after} beats left after the abort at cycle {abort}")
        elif beats != out_beats:
            fail(f"{beats} beats, expected {out_beats}")
        elif in_progress and beats > allowed:
            fail(f"whole packet delivered, {before} beats before the abort at cycle {abort} and "
                 f"{'a' if on_offer else 'no'} beat on offer in the cycle ending there, expected the packet to end "
                 f"after {allowed} data beats")
        elif abort is not None and not in_progress and packet.last_cycle > abort + ABORT_MEET:
            fail(f"whole packet delivered, ending at cycle {packet.last_cycle}, after the abort at cycle {abort}")
        checked = beats - 1 if cut else beats
        dataword = result.dataword
        for index in range(min(checked, out_beats)):
            expected_data = int.from_bytes(dataword[BYTES_PER_BEAT * index:BYTES_PER_BEAT * (index + 1)], "little")
            if packet.data[index] != expected_data:
                fail(f"beat {index} TDATA 0x{packet.data[index]:032X}, expected 0x{expected_data:032X}")
                break
        if abort is None:
            return None
        return "cut" if cut else "original"

    # encoder

    def enc_beat(self, cycle, tdata, tkeep, tlast):
        """One accepted encoder input beat; a payload is judged at its TLAST by the code of the group register."""
        self.quiescent = False
        found = self.groups.input_beat(cycle)
        if not self.enc_beats:
            self.groups.first_beat(cycle)
        self.enc_beats.append((tdata, tkeep))
        if not tlast:
            return found
        beats, self.enc_beats = self.enc_beats, []
        kinds = self.groups.payload_end_beats(cycle, beats)
        errors = [kind for _, kind in kinds if kind != "good"]
        if errors:
            if len(errors) == len(kinds):
                self.enc_errors += 1
                self.set_irq(IRQ_ENC_ERROR)
            else:
                # a write that met the payload's first beat leaves its code, so its length, free
                self.irq_maybe |= IRQ_ENC_ERROR
        for code, kind in kinds:
            self.cover("encoder", kind)
            self.cover("encoder_code", f"{CODE_NAMES[code]}_{kind}")
        return found

    def enc_codeword(self, codeword: Codeword):
        """Check one codeword that left m_axis_enc against the next one of the model, with its sideband."""
        found = []
        self.last_codeword_code = None
        where = f"codeword cycles {codeword.cycles[0]} to {codeword.cycles[-1]}"
        if not self.groups.expected():
            found.append(self.error(f"{where}: no good payload is waiting for a codeword"))
            return found
        data = b"".join(word.to_bytes(ENC_BYTES_PER_BEAT, "little") for word in codeword.data)
        users = codeword.user
        user = users[0] if users else None
        (expected, expected_user), _ = self.groups.codeword_left(data, user)
        self.last_codeword_code = self.groups.codes.get(expected, CODE_A)
        if len(codeword.data) != ENC_CODEWORD_BEATS:
            found.append(self.error(f"{where}: {len(codeword.data)} beats, expected {ENC_CODEWORD_BEATS}"))
        bad_keep = [index for index, keep in enumerate(codeword.keep) if keep != ENC_KEEP_ALL]
        if bad_keep:
            found.append(self.error(f"{where}: beat {bad_keep[0]} TKEEP 0x{codeword.keep[bad_keep[0]]:02X}"))
        for index, word in enumerate(codeword.data[:ENC_CODEWORD_BEATS]):
            want = int.from_bytes(expected[ENC_BYTES_PER_BEAT * index:ENC_BYTES_PER_BEAT * (index + 1)], "little")
            if word != want:
                found.append(self.error(f"{where}: beat {index} TDATA 0x{word:016X}, expected 0x{want:016X}"))
                break
        if users is None:
            found.append(self.error(f"{where}: m_axis_enc_tuser was not seen"))
        else:
            wrong = [index for index, value in enumerate(users) if value != expected_user]
            if wrong:
                found.append(self.error(f"{where}: beat {wrong[0]} m_axis_enc_tuser {users[wrong[0]]}, expected "
                                        f"{expected_user} on every beat"))
        self.cover("enc_sideband", expected_user)
        self.enc_checked += 1
        return found

    def enc_idle(self):
        return self.groups.idle() and not self.enc_beats

    def finish(self):
        """Tags that never left; called when a test ends with the block idle."""
        found = self.outer.finish()
        if self.enc_expected:
            found.append(self.error(f"{len(self.enc_expected)} codewords never left m_axis_enc"))
        if self.enc_beats:
            found.append(self.error(f"{len(self.enc_beats)} encoder beats accepted after the last TLAST"))
        if self.untimed_records:
            found.append(self.error(f"{len(self.untimed_records)} records never pushed"))
        for sector, packet in self.lms_waiting:
            found.append(self.error(f"packet tag {sector.tag} ending at cycle {packet.last_cycle} never checked, the "
                                    f"versions its shadow can hold were never known"))
        blocked = self.lms_updates[self.lms_next:]
        if blocked:
            found.append(self.error(f"{len(blocked)} trained sectors never placed, from tag {blocked[0].sector.tag} "
                                    f"ending at cycle {blocked[0].last_cycle}: TRAINED or the landing was never seen"))
        found = self.take_found(found)
        for tag, sector in sorted(self.expected.items()):
            if sector.state == "arriving":
                continue
            found.append(self.error(f"tag {tag} ({sector.state}) never left m_axis"))
        return found


def payload_code(payload):
    """The code of a payload, which its length tells."""
    return CODE_B if len(payload) == PAYLOAD_OF[CODE_B] else CODE_A


def load_code_b():
    return code_module.code_b()


def judge_payload(beats, code):
    """"good" or the length error of a payload's (data, keep) beats in a code."""
    keeps = [keep for _, keep in beats]
    length = ENC_PAYLOAD_BEATS_OF[code]
    if len(beats) < length:
        return "short"
    if len(beats) > length:
        return "long"
    if keeps[-1] != ENC_LAST_KEEP or any(keep != ENC_KEEP_ALL for keep in keeps[:-1]):
        return "keep"
    return "good"


class CodedWriteGroups(WriteGroups):
    """Group mode whose payloads are judged by the length of the code each encoder state holds."""

    def reset(self, cycle):
        super().reset(cycle)
        self.codes = {}

    def codeword(self, payload):
        data = super().codeword(payload)
        if len(self.codes) > 1024:
            self.codes.clear()
        self.codes[data] = payload_code(payload)
        return data

    def payload_end_beats(self, cycle, beats):
        """TLAST of a payload, judged in each state by its code; returns the (code, kind) of every state."""
        self.first_cycle = None
        kinds = []
        for world in self.worlds:
            world.before_write = None
            kind = judge_payload(beats, world.code)
            kinds.append((world.code, kind))
            if kind == "good":
                payload = b"".join(data.to_bytes(ENC_BYTES_PER_BEAT, "little") for data, _ in beats)
                self.take(world, payload[:PAYLOAD_OF[world.code]])
            if world.pending is not None:
                self.apply(world, world.pending)
        return kinds
