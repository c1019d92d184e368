import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, Timer

# channel layouts of the parameter file
NUM_SLOTS = 6
PSET_W = 260
EWIN_W = 70
PS_TAPS_LSB = 0
PS_TAPS1_LSB = 126
PS_MODE_LSB = 124
PS_OFFSET_LSB = 239
PS_OFFSET_B_LSB = 257
TARGET_W = 30

SEV_START = 0
SEV_FILLED = 1
SEV_PSET_LSB = 14
SEV_VERSION_LSB = SEV_PSET_LSB + PSET_W

CMD_JOB = 0
CMD_UNKNOWN = 1
CMD_ABORT = 2
CMD_HOLD_LSB = 14
CMD_CODE_LSB = 15

RJ_TAG_LSB = 3
RJ_PSET_LSB = 11 + EWIN_W

CDONE_CONVERGED_LSB = 3
CDONE_ITERS_LSB = 4
CDONE_CRC_OK_LSB = 22

CGO_OFFSET_LSB = 13
CGO_CODE_LSB = 16
CPL_CODE_LSB = 57

ST_GOOD = 0
ST_MISCORRECTED = 2
ST_ABORTED = 3

REL_TRAIN_LSB = 3
REL_READERS_LSB = 4
REL_MU_LSB = 6
REL_EPOCH_LSB = 9

LGO_READERS_LSB = 3
LGO_MU_LSB = 5
LGO_EPOCH_LSB = 8
LGO_TAPS0_LSB = 24
LGO_TAPS1_LSB = 54
LGO_CODE_LSB = 84

CLOCK_NS = 2


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Job:
    def __init__(self, tag, pset, version, normal, slot, fail=False, code=0):
        self.tag = tag
        self.code = code
        self.pset = pset
        self.version = version
        self.normal = normal
        self.slot = slot
        self.fail = fail
        self.aborted = False
        self.completion = None
        self.cut = False
        self.sent = False


class Env:
    """The units around the scheduler: the sample buffer, the register block,
    the recovery unit, the detector, the decoder, the output unit and mt_lms.
    Expected fields come from what the test itself drove."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.in_reset = True
        self.reset_cycles = 0
        self.next_tag = 1
        self.jobs = {}
        self.completed = []
        self.abort_chance = 0.0
        self.train_chance = 0.8
        self.fail_chance = 0.15
        self.rjob_chance = 0.02
        self.go_stop_chance = 0.3
        self.code_b_chance = 0.0
        self.cpl_stop_chance = 0.2
        self.start_jobs = True
        # sectors without their FILLED event, lookups left to the test, a stopped sample buffer
        self.sector_filled = True
        self.answer_lookups = True
        self.kill_sbf_stop = 0
        self.counts = dict(trained=0, training_aborts=0, window_aborts=0, recoveries=0,
                           training_resets=0, gos=0, abandoned=0, code_b_gos=0, code_b_cpls=0,
                           code_b_trainings=0, code_b_recoveries=0)
        self.jobs = {}
        self.reset_state()

    def reset_state(self):
        self.granted = None
        self.sev = deque()
        self.sev_pending = None
        self.cmds = deque()
        self.timers = []
        self.slot_job = {}
        self.held = set()
        self.training = {}
        self.go_order = deque()
        self.places = 0
        self.releases = deque()
        self.dones = deque()
        self.rjob = None
        self.cpl_stop = 0
        self.go_stop = 0
        self.answers = []
        self.slot_job_training = {}
        self.lookups = []
        self.sbf_kills = []
        # jobs cut short by a reset never complete
        self.jobs = {tag: job for tag, job in self.jobs.items() if job.completion is not None}

    def later(self, delay, action):
        self.timers.append((self.cycle + delay, action))

    def new_tag(self):
        tag = self.next_tag
        self.next_tag = self.next_tag % 255 + 1
        assert tag not in self.jobs or self.jobs[tag].completion is not None
        return tag

    # sample buffer: one granted slot at a time, START then FILLED
    def start_sector(self, slot):
        tag = self.new_tag()
        pset = self.rng.getrandbits(PSET_W)
        version = self.rng.getrandbits(8)
        fail = self.rng.random() < self.fail_chance
        code = int(self.code_b_chance > 0 and self.rng.random() < self.code_b_chance)
        job = Job(tag, pset, version, True, slot, fail, code)
        self.jobs[tag] = job
        self.slot_job[slot] = job
        start = SEV_START | slot << 1 | tag << 4 | pset << SEV_PSET_LSB | version << SEV_VERSION_LSB
        filled = SEV_FILLED | slot << 1 | tag << 4 | 1 << 12
        self.sev.append(start)
        if self.sector_filled:
            self.sev.append(filled)

    def drive(self):
        dut = self.dut
        rng = self.rng
        for due, action in [t for t in self.timers if t[0] <= self.cycle]:
            self.timers.remove((due, action))
            action()

        if self.sev_pending is None and self.sev:
            self.sev_pending = self.sev.popleft()
        dut.sbf_sev_valid.value = int(self.sev_pending is not None)
        dut.sbf_sev_data.value = self.sev_pending or 0
        dut.sch_grant_stop.value = int(self.granted is not None or not self.start_jobs)

        # register block: answers and aborts, one a cycle
        if self.abort_chance and rng.random() < self.abort_chance:
            self.abort()
        command = self.cmds.popleft() if self.cmds else None
        dut.reg_cmd_valid.value = int(command is not None)
        dut.reg_cmd_data.value = command or 0
        self.command = command

        # recovery unit: a held slot restarts under a new tag
        if self.rjob is None and self.held and rng.random() < self.rjob_chance:
            slot = rng.choice(sorted(self.held))
            tag = self.new_tag()
            pset = rng.getrandbits(PSET_W)
            # a recovery job keeps the held job's code
            self.rjob = (slot, Job(tag, pset, 0, False, slot, code=self.slot_job[slot].code))
        if self.rjob is not None:
            slot, job = self.rjob
            dut.rec_rjob_valid.value = 1
            dut.rec_rjob_data.value = slot | job.tag << RJ_TAG_LSB | job.pset << RJ_PSET_LSB
        else:
            dut.rec_rjob_valid.value = 0

        dut.sch_dgo_stop.value = 0
        dut.sch_cgo_stop.value = 0
        for name in ("det", "dec", "out"):
            getattr(dut, f"sch_kill_{name}_stop").value = 0
        dut.sch_kill_sbf_stop.value = self.kill_sbf_stop
        dut.sch_lkp_stop.value = 0
        self.cpl_stop = int(rng.random() < self.cpl_stop_chance)
        dut.sch_cpl_stop.value = self.cpl_stop
        self.go_stop = int(rng.random() < self.go_stop_chance)
        dut.sch_lms_go_stop.value = self.go_stop

        release = self.releases.popleft() if self.releases else None
        dut.out_rel_valid.value = int(release is not None)
        dut.out_rel_data.value = release[0] if release else 0
        if release is not None:
            release[1]()
        done = self.dones.popleft() if self.dones else None
        dut.lms_done_valid.value = int(done is not None)
        dut.lms_done_data.value = done or 0
        self.done = done

        # answers of the detector and the decoder are pulses of one cycle
        dut.det_ddone_valid.value = 0
        dut.dec_cdone_valid.value = 0
        answered = set()
        for due, kind, value in list(self.answers):
            if due <= self.cycle and kind not in answered:
                self.answers.remove((due, kind, value))
                answered.add(kind)
                getattr(dut, f"{kind}_valid").value = 1
                getattr(dut, f"{kind}_data").value = value

    def abort(self):
        """An ABORT of a tag: often of a sector whose completion has left,
        either before its release or while its slot trains."""
        rng = self.rng
        window = [j for j in self.jobs.values() if j.completion is not None and not j.sent]
        training = [self.slot_job_training[s] for s in self.training if s in self.slot_job_training]
        busy = [j for j in self.slot_job.values() if j.completion is None and j.normal]
        choices = [c for c in (window, training, busy) if c]
        if not choices:
            return
        group = rng.choice(choices)
        job = rng.choice(group)
        if group is window:
            self.counts["window_aborts"] += 1
        elif group is training:
            self.counts["training_aborts"] += 1
        if job.completion is None:
            job.aborted = True
        self.cmds.append(CMD_ABORT | job.tag << 2)

    def sample(self):
        dut = self.dut
        rng = self.rng

        if int(dut.sch_grant_valid.value) and not int(dut.sch_grant_stop.value):
            slot = int(dut.sch_grant_data.value)
            assert slot not in self.training, f"slot {slot} granted while it trains"
            assert slot not in self.held, f"slot {slot} granted while held"
            self.granted = slot
            self.later(rng.randrange(1, 6), lambda slot=slot: self.start_sector(slot))

        if self.sev_pending is not None and not int(dut.sbf_sev_stop.value):
            if self.sev_pending & 1 == SEV_START:
                self.granted = None
            self.sev_pending = None

        if int(dut.sch_lkp_valid.value) and not int(dut.sch_lkp_stop.value):
            value = int(dut.sch_lkp_data.value)
            tag, slot = field(value, 0, 8), field(value, 8, 3)
            self.lookups.append((tag, slot))
            if self.answer_lookups:
                job = self.jobs[tag]
                hold = int(job.fail)
                answer = CMD_JOB | tag << 2 | slot << 10 | hold << CMD_HOLD_LSB | job.code << CMD_CODE_LSB
                self.later(rng.randrange(1, 4), lambda v=answer: self.cmds.append(v))

        if self.rjob is not None and not int(dut.rec_rjob_stop.value):
            slot, job = self.rjob
            self.held.discard(slot)
            self.jobs[job.tag] = job
            self.slot_job[slot] = job
            self.counts["recoveries"] += 1
            self.counts["code_b_recoveries"] += job.code
            self.rjob = None

        if int(dut.sch_dgo_valid.value) and not int(dut.sch_dgo_stop.value):
            slot = field(int(dut.sch_dgo_data.value), 0, 3)
            self.answers.append((self.cycle + rng.randrange(3, 20), "det_ddone", slot))

        if int(dut.sch_cgo_valid.value) and not int(dut.sch_cgo_stop.value):
            cgo = int(dut.sch_cgo_data.value)
            slot = field(cgo, 0, 3)
            job = self.slot_job[slot]
            offset = field(job.pset, PS_OFFSET_B_LSB if job.code else PS_OFFSET_LSB, 3)
            assert (field(cgo, CGO_CODE_LSB, 1), field(cgo, CGO_OFFSET_LSB, 3)) == (job.code, offset), (
                f"tag {job.tag}: decoder go {cgo:#x}, expected code {job.code} and offset {offset}")
            self.counts["code_b_gos"] += job.code
            value = slot | 1 << CDONE_CONVERGED_LSB | 1 << CDONE_ITERS_LSB
            if not job.fail or not job.normal:
                value |= 1 << CDONE_CRC_OK_LSB
            self.answers.append((self.cycle + rng.randrange(3, 20), "dec_cdone", value))

        if int(dut.sch_kill_sbf_valid.value) and not self.kill_sbf_stop:
            self.sbf_kills.append(int(dut.sch_kill_sbf_data.value))

        if int(dut.sch_kill_out_valid.value):
            slot = int(dut.sch_kill_out_data.value)
            job = self.slot_job.get(slot)
            # a kill cuts a packet still being sent, and is dropped after it
            if job is not None and job.completion is not None and not job.sent:
                job.cut = True

        if int(dut.sch_cpl_valid.value) and not self.cpl_stop:
            self.completion(int(dut.sch_cpl_data.value))

        if int(dut.sch_lms_go_valid.value) and not self.go_stop:
            self.go(int(dut.sch_lms_go_data.value))

        # a slot in training shows busy and not held once the maps catch up
        busy = int(dut.sch_busy_map.value)
        held = int(dut.sch_held_map.value)
        for slot, since in self.training.items():
            if self.cycle - since > 3:
                assert busy >> slot & 1 and not held >> slot & 1, (
                    f"slot {slot} trains, busy map {busy:06b}, held map {held:06b}")

    def completion(self, value):
        slot = field(value, 0, 3)
        tag = field(value, 3, 8)
        status = field(value, 19, 3)
        version = field(value, 46, 8)
        normal = field(value, 54, 1)
        mode = field(value, 55, 2)
        job = self.jobs.get(tag)
        assert job is not None and job.slot == slot, f"completion of tag {tag} in slot {slot}"
        assert job.completion is None, f"second completion of tag {tag} in slot {slot}"
        assert slot not in self.training, f"completion of slot {slot} while it trains"
        job.completion = status
        self.completed.append(tag)
        assert version == job.version and normal == int(job.normal), (
            f"tag {tag}: version {version}, normal {normal}; expected {job.version}, {int(job.normal)}")
        assert mode == field(job.pset, PS_MODE_LSB, 2), f"tag {tag}: mode {mode}"
        assert field(value, CPL_CODE_LSB, 1) == job.code, f"tag {tag}: completion {value:#x}, code {job.code}"
        self.counts["code_b_cpls"] += job.code
        if job.aborted:
            assert status in (ST_GOOD, ST_ABORTED, ST_MISCORRECTED)
        elif job.fail and job.normal:
            assert status == ST_MISCORRECTED, f"tag {tag}: status {status}"
        else:
            assert status == ST_GOOD, f"tag {tag}: status {status}"
        self.later(self.rng.randrange(2, 60), lambda job=job, status=status: self.sent(job, status))

    def sent(self, job, status):
        """The packet's last beat: train or release as mt_out decides."""
        rng = self.rng
        job.sent = True
        value = job.slot
        final_good = status == ST_GOOD and not job.cut
        if final_good and job.normal and self.places < 3 and rng.random() < self.train_chance:
            readers = rng.randrange(1, 4)
            mu = rng.randrange(8)
            epoch = rng.getrandbits(16)
            value |= 1 << REL_TRAIN_LSB | readers << REL_READERS_LSB | mu << REL_MU_LSB
            value |= epoch << REL_EPOCH_LSB
            self.places += 1
            self.counts["trained"] += 1
            taps0 = field(job.pset, PS_TAPS_LSB, TARGET_W)
            taps1 = field(job.pset, PS_TAPS1_LSB, TARGET_W)
            self.go_order.append((job.slot, readers, mu, epoch, taps0, taps1, job.code))

            def released(job=job):
                self.training[job.slot] = self.cycle
                self.slot_job_training[job.slot] = job
        elif status == ST_MISCORRECTED:
            # the slot is held once the release has reached the scheduler

            def released(slot=job.slot):
                self.later(6, lambda: self.held.add(slot))
        else:

            def released():
                pass

        self.releases.append((value, released))

    def go(self, value):
        assert self.go_order, f"go to mt_lms without a release that trains: {value:#x}"
        slot, readers, mu, epoch, taps0, taps1, code = self.go_order.popleft()
        seen = (field(value, 0, 3), field(value, LGO_READERS_LSB, 2), field(value, LGO_MU_LSB, 3),
                field(value, LGO_EPOCH_LSB, 16), field(value, LGO_TAPS0_LSB, TARGET_W),
                field(value, LGO_TAPS1_LSB, TARGET_W), field(value, LGO_CODE_LSB, 1))
        assert seen == (slot, readers, mu, epoch, taps0, taps1, code), (
            f"go {seen}, expected {(slot, readers, mu, epoch, taps0, taps1, code)}")
        self.counts["gos"] += 1
        self.counts["code_b_trainings"] += code
        self.later(self.rng.randrange(20, 400), lambda slot=slot: self.finish(slot))

    def finish(self, slot):
        if slot in self.training:
            del self.training[slot]
            self.places -= 1
            self.dones.append(slot)

    @property
    def settled(self):
        return (not self.timers and not self.cmds and not self.sev and self.sev_pending is None
                and not self.releases and not self.dones and not self.training
                and self.granted is None and not self.answers)


async def step(env):
    dut = env.dut
    await FallingEdge(dut.clk)
    env.cycle += 1
    if env.reset_cycles:
        env.reset_cycles -= 1
        dut.rst_n.value = 0
        if not env.in_reset:
            env.in_reset = True
            env.counts["abandoned"] += len(env.go_order)
            env.reset_state()
        for name in ("sbf_sev_valid", "reg_cmd_valid", "rec_rjob_valid", "det_ddone_valid",
                     "dec_cdone_valid", "out_rel_valid", "lms_done_valid"):
            getattr(dut, name).value = 0
        return
    dut.rst_n.value = 1
    env.in_reset = False
    env.drive()
    await ReadOnly()
    env.sample()


async def start(dut, seed):
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(1)
    env = Env(dut, seed)
    await Timer(CLOCK_NS // 2, unit="ns")
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    env.reset_cycles = 3
    for _ in range(4):
        await step(env)
    return env


async def drain(env, limit):
    env.start_jobs = False
    env.abort_chance = 0.0
    env.rjob_chance = 0.0
    for _ in range(limit):
        await step(env)
        if env.settled:
            break
    assert env.settled, "the scheduler did not settle"


@cocotb.test()
async def test_training_slots(dut):
    """Sectors released with and without training, with aborts of their tags
    before the release, during training and while they are decoded. Every
    job completes once with the version, normal flag and mode of its shadow,
    every go carries its release's fields and its shadow's targets in release
    order, and a slot in training never completes and is never granted."""
    env = await start(dut, cocotb.RANDOM_SEED * 1000 + 1)
    env.abort_chance = 0.01
    while len(env.completed) < 200:
        await step(env)
        assert env.cycle < 200000, "watchdog"
    await drain(env, 5000)
    dut._log.info("jobs %d, %s", len(env.completed), env.counts)
    assert all(job.completion is not None for job in env.jobs.values())
    assert env.counts["gos"] == env.counts["trained"] > 40
    assert env.counts["training_aborts"] > 5 and env.counts["window_aborts"] > 5
    assert env.counts["recoveries"] > 3


@cocotb.test()
async def test_reset_in_training(dut):
    """A reset abandons training: the slots come back free and are granted
    again, and no go or done of the old trainings is seen."""
    env = await start(dut, cocotb.RANDOM_SEED * 1000 + 2)
    env.train_chance = 1.0
    env.fail_chance = 0.0
    while len(env.training) < 3:
        await step(env)
        assert env.cycle < 50000, "watchdog"
    env.counts["training_resets"] = len(env.training)
    env.reset_cycles = 3
    for _ in range(4):
        await step(env)
    # every slot is granted again after the reset
    granted = set()
    while len(granted) < NUM_SLOTS:
        await step(env)
        if int(dut.sch_grant_valid.value) and not int(dut.sch_grant_stop.value):
            granted.add(int(dut.sch_grant_data.value))
        assert env.cycle < 100000, "watchdog"
    while len(env.completed) < 40:
        await step(env)
    await drain(env, 5000)
    dut._log.info("jobs %d, %s", len(env.completed), env.counts)
    assert env.counts["gos"] + env.counts["abandoned"] == env.counts["trained"]
    assert env.counts["gos"] > 10


@cocotb.test()
async def test_codes(dut):
    """Jobs of both codes at random, with recoveries, training and a reset among them. Every decoder go carries
    the job's code and the offset of that code from its shadow, every completion and training go the job's
    code, and a recovery job the code of the held job."""
    env = await start(dut, cocotb.RANDOM_SEED * 1000 + 3)
    env.code_b_chance = 0.5
    env.abort_chance = 0.005
    env.fail_chance = 0.3
    env.rjob_chance = 0.05
    while len(env.completed) < 150:
        await step(env)
        assert env.cycle < 200000, "watchdog"
    env.reset_cycles = 3
    for _ in range(4):
        await step(env)
    while len(env.completed) < 250:
        await step(env)
        assert env.cycle < 400000, "watchdog"
    await drain(env, 5000)
    dut._log.info("jobs %d, %s", len(env.completed), env.counts)
    codes = [job.code for job in env.jobs.values()]
    assert 0 < sum(codes) < len(codes)
    assert env.counts["code_b_gos"] > 40 and env.counts["code_b_cpls"] > 40
    assert env.counts["code_b_trainings"] > 10 and env.counts["code_b_recoveries"] > 2


def filled_event(slot, tag):
    return SEV_FILLED | slot << 1 | tag << 4 | 1 << 12


@cocotb.test()
async def test_kill_retry(dut):
    """Sectors found unknown while the sample buffer stops its kills: two kills wait in the channel, the kill of
    slot 5 is on offer, and then slot 3 is found unknown as well. The buffer checker on the kill channel sees the
    offered kill keep its slot until it is taken, and the sample buffer gets each of the four kills once."""
    env = await start(dut, cocotb.RANDOM_SEED * 1000 + 4)
    env.sector_filled = False
    env.answer_lookups = False
    env.kill_sbf_stop = 1
    while len(env.lookups) < NUM_SLOTS:
        await step(env)
        assert env.cycle < 5000, "watchdog"
    env.start_jobs = False
    tags = {slot: tag for tag, slot in env.lookups}
    assert sorted(tags) == list(range(NUM_SLOTS)), f"lookups {env.lookups}"

    # the lowest pending kill changes while the channel is stopped
    waiting = []
    for slot in (0, 1, 5, 3):
        env.cmds.append(CMD_UNKNOWN | tags[slot] << 2 | slot << 10)
        for _ in range(8):
            await step(env)
            waiting.append((int(dut.sch_kill_sbf_valid.value), int(dut.kill_any.value) & 1,
                            int(dut.kill_in_stop.value) & 1))
    assert (1, 1, 1) in waiting, "no kill waited behind a full kill channel"

    env.kill_sbf_stop = 0
    for _ in range(40):
        await step(env)
    assert sorted(env.sbf_kills) == [0, 1, 3, 5], f"kills to the sample buffer {env.sbf_kills}"

    # the other two are unknown as well, and every sector ends
    for slot in (2, 4):
        env.cmds.append(CMD_UNKNOWN | tags[slot] << 2 | slot << 10)
    for slot in range(NUM_SLOTS):
        env.sev.append(filled_event(slot, tags[slot]))
    for _ in range(200):
        await step(env)
    assert sorted(env.sbf_kills) == [0, 1, 2, 3, 4, 5], f"kills to the sample buffer {env.sbf_kills}"
    assert int(dut.sch_busy_map.value) == 0, f"busy map {int(dut.sch_busy_map.value):06b}"


@cocotb.test()
async def test_cpl_retry(dut):
    """The output stops completions for a long while as sectors finish and are aborted, so completions wait behind
    a full completion channel while lower slots finish and waiting ones turn ABORTED. The buffer checker on the
    channel sees an offered completion stay as it was until it is taken, and every job completes once."""
    env = await start(dut, cocotb.RANDOM_SEED * 1000 + 5)
    env.abort_chance = 0.02
    env.cpl_stop_chance = 1.0
    changed = 0
    last = None
    for _ in range(3000):
        await step(env)
        waiting = int(dut.cpl_any.value) and int(dut.cpl_in_stop.value)
        data = int(dut.cpl_data.value) if waiting else None
        changed += int(data is not None and last is not None and data != last)
        last = data
    assert changed > 0, "no waiting completion was replaced while the channel was full"
    env.cpl_stop_chance = 0.2
    target = len(env.completed) + 60
    while len(env.completed) < target:
        await step(env)
        assert env.cycle < 100000, "watchdog"
    await drain(env, 5000)
    dut._log.info("jobs %d, changes under stop %d, %s", len(env.completed), changed, env.counts)
    assert all(job.completion is not None for job in env.jobs.values())
