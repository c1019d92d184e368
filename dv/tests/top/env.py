import json
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_subscriber, uvm_test

from apb import ApbAgent
from encoder import EncoderAgent, ParityCheck
from grant import GrantCheck
from mtmodel import tlm
from mtmodel.code import default_code
from mtmodel.tlm import TopModel
from stimulus import READER1_FLAGS_LSB
from stream import OutputAgent, ResetMonitor, SampleAgent
from timing import CLOCK_PS, cycle_now

# cover points and their bins
COVER_BINS = {
    "status": ["GOOD", "FAILED", "MISCORRECTED", "ABORTED", "FORMAT_ERROR", "RECOVERED", "RECOVERY_MISMATCH"],
    "delivery": ["completion", "in_order", "slotless", "recovery"],
    "bind": ["completion", "in_order"],
    "framing": ["good", "short", "long", "extra_start", "no_start", "unknown_tag", "reserved_tag", "reset"],
    "abort": ["queued", "binding", "arriving", "processing", "completed", "packet", "held", "not_in_use", "rebuild",
              "left"],
    "abort_outcome": ["status_only", "cut", "original"],
    "abort_meet": ["binding_queued_outside", "binding_queued_inside", "binding_bound_inside", "binding_bound_outside",
                   "completion_status_only_outside", "completion_status_only_inside", "completion_cut_inside",
                   "completion_cut_outside", "last_beat_cut_outside", "last_beat_cut_inside", "last_beat_whole_inside",
                   "last_beat_whole_outside"],
    "push": ["accepted", "rejected"],
    "apply": ["normal", "recovery"],
    "apply_offset": [-2, -1, 0, 1, 2],
    "register_error": ["unmapped", "RO_write", "WO_read"],
    "unreserve": ["reserved", "not_reserved"],
    "release": ["held"],
    "hold": ["held", "recovery"],
    "recover": ["accepted", "rejected"],
    "recover_windows": [0, 1, 2],
    "encoder": ["good", "short", "long", "keep"],
    "reset": ["idle", "input", "output", "slots_full", "encoder"],
    "after_reset": ["apb", "stream", "encoder", "setup_in_reset"],
    "reader_mode": ["reader0", "reader1", "joint"],
    "enc_sideband": [0, 1, 3],
    "write_group": ["parity", "E1", "E2", "write_before_last", "write_after_last", "write_between_parity",
                    "write_mid_payload", "reset"],
    "member_outcome": ["collected", "not_open", "out_of_range", "duplicate", "frozen", "detached", "broken",
                       "ignored", "wrong_code"],
    "rebuild_status": ["RECOVERED", "RECOVERY_MISMATCH"],
    "reader_erasure": ["reader0", "reader1", "both"],
    "mode_change": ["to_reader0", "to_reader1", "to_joint"],
    "lms_train": ["trained", "queue_full", "off", "not_enabled"],
    "lms_queue_full": ["trained", "not_trained"],
    "lms_ctrl": ["idle", "training"],
    "lms_stale": ["landed", "dropped"],
    "lms_apply": ["enabled"],
    "lms_status": ["idle"],
    "lms_places": [1, 2, 3],
    "lms_meeting": ["start_0", "start_1", "apply_-1", "apply_0", "apply_1", "joint"],
    "lms_landing_write": [-2, -1, 0, 1, 2],
    "lms_reset": ["training", "start_beat"],
    "lms_versions": ["several"],
    "push_code": ["A_accepted", "A_rejected", "B_accepted", "B_rejected"],
    "bind_code": ["A_completion", "A_in_order", "B_completion", "B_in_order"],
    "packet_code": ["A_264", "A_1", "A_cut", "B_258", "B_1", "B_cut"],
    "recover_code": ["A", "B"],
    "rebuild_code": ["A", "B"],
    "code_train": ["A", "B"],
    "encoder_code": ["A_good", "B_good", "B_short", "B_long", "B_keep"],
}

# reader modes by READER_MODE value; the unused value 3 acts as reader 0 alone
MODE_NAMES = {0: "reader0", 1: "reader1", 2: "joint", 3: "reader0"}
MODE_JOINT = 2


def sector_mode(sector):
    """READER_MODE of the set that a sector or recovery job runs with."""
    return sector.params.mode


def sector_flags(sector, reader):
    """One reader's erasure flags of every beat that the sector received, a byte a beat."""
    shift = READER1_FLAGS_LSB if reader else 0
    return [user >> shift & 0xFF for user in sector.user]


def _make_sampler():
    def sample(kind, value):
        pass

    for kind, bins in COVER_BINS.items():
        sample = CoverPoint(f"top.{kind}", xf=lambda k, v, name=kind: v if k == name else None,
                            bins=bins)(sample)
    return sample


cover = _make_sampler()

MAX_ERRORS = 20

# layer sequencer counters of each code's invocations, and the layers of an iteration
PERF_COUNTERS = {tlm.CODE_A: ("perf_layer_cycles_q", "perf_layers_q"),
                 tlm.CODE_B: ("perf_layer_cycles_b_q", "perf_layers_b_q")}
CODE_LAYERS = {tlm.CODE_A: 12, tlm.CODE_B: 15}


class _Forward(uvm_subscriber):
    def write(self, item):
        self.target(item)


class Scoreboard(uvm_component):
    def build_phase(self):
        self.model = TopModel(code=default_code(), cover=cover)
        self.apb_in = _Forward("apb_in", self)
        self.sample_in = _Forward("sample_in", self)
        self.packet_in = _Forward("packet_in", self)
        self.start_in = _Forward("start_in", self)
        self.first_in = _Forward("first_in", self)
        self.reset_in = _Forward("reset_in", self)
        self.enc_in = _Forward("enc_in", self)
        self.codeword_in = _Forward("codeword_in", self)
        self.apb_in.target = self.on_apb
        self.sample_in.target = self.on_beat
        self.packet_in.target = self.on_packet
        self.start_in.target = self.on_packet_start
        self.first_in.target = self.on_first_beat
        self.reset_in.target = self.on_reset
        self.enc_in.target = self.on_enc_beat
        self.codeword_in.target = self.on_codeword
        self.parity = {}
        self.packets = []
        self.codewords = []
        self.codeword_items = []
        self.reported = 0
        self.last_mode = None
        self.leaving = []

    def report(self, found):
        for text in found:
            self.logger.error(text)
        self.reported += len(found)
        if len(self.model.errors) > MAX_ERRORS:
            save_coverage()
            raise AssertionError(f"scoreboard: {len(self.model.errors)} mismatches, stopping")

    def on_apb(self, item):
        self.report(self.model.apb(item.cycle, item.addr, item.write, item.data, item.rdata, item.slverr,
                                   item.setup_cycle))

    def on_beat(self, beat):
        opened = self.model.open
        self.model.beat(*beat)
        if self.model.open is not None and self.model.open is not opened:
            self.on_bind(self.model.open)

    def on_bind(self, sector):
        mode = MODE_NAMES[sector_mode(sector)]
        if self.last_mode is not None and mode != self.last_mode:
            cover("mode_change", f"to_{mode}")
        self.last_mode = mode

    def on_packet(self, packet):
        self.packets.append((packet.first_cycle, packet.last_cycle, packet.user[-1], len(packet.data)))
        sector = self.model.expected.get(packet.user[0] & 0xFF)
        # watchers see the model as it stood before the last beat
        for watch in self.leaving:
            watch(packet, sector)
        self.report(self.model.packet(packet))
        if sector is not None and sector.state == "filled" and not tlm.tuser_fields(packet.user[-1])["status_only"]:
            self.cover_readers(sector)

    def cover_readers(self, sector):
        """The mode of a decoded sector, and in joint mode where its own flags erase one reader or both."""
        mode = sector_mode(sector)
        cover("reader_mode", MODE_NAMES[mode])
        if mode != MODE_JOINT:
            return
        erased = [any(flags & ~other for flags, other in zip(mine, theirs))
                  for mine, theirs in ((sector_flags(sector, 0), sector_flags(sector, 1)),
                                       (sector_flags(sector, 1), sector_flags(sector, 0)))]
        both = any(first & second for first, second in zip(sector_flags(sector, 0), sector_flags(sector, 1)))
        for name, hit in (("reader0", erased[0]), ("reader1", erased[1]), ("both", both)):
            if hit:
                cover("reader_erasure", name)

    def on_packet_start(self, start):
        self.model.packet_started(*start)

    def on_first_beat(self, first):
        self.report(self.model.packet_first_beat(*first))

    def on_enc_beat(self, beat):
        self.report(self.model.enc_beat(*beat))

    def on_codeword(self, codeword):
        data = b"".join(word.to_bytes(8, "little") for word in codeword.data)
        self.codewords.append((codeword.cycles[0], codeword.cycles[-1]))
        self.codeword_items.append((data, codeword.user))
        found = self.model.enc_codeword(codeword)
        code = self.model.last_codeword_code
        if code is not None and code not in self.parity:
            self.parity[code] = ParityCheck(code)
        unsatisfied = self.parity[code].unsatisfied(data) if code is not None else None
        if unsatisfied != 0:
            found.append(self.model.error(f"codeword ending at cycle {codeword.cycles[-1]}: "
                                          f"{unsatisfied} unsatisfied checks of H c of code "
                                          f"{tlm.CODE_NAMES[code] if code is not None else 'unknown'}"))
        self.report(found)

    def describe(self):
        waiting = ", ".join(f"tag {tag} {sector.state}" for tag, sector in sorted(self.model.expected.items()))
        if self.model.enc_expected:
            waiting += f"{', ' if waiting else ''}{len(self.model.enc_expected)} codewords"
        return f"waiting for {waiting or 'nothing'}"

    def on_reset(self, cycle):
        self.model.end_by_reset()
        self.model.reset(cycle)
        self.last_mode = None


class Watchdog(uvm_component):
    """Fails the test after a stretch of cycles with no transfer on any port."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.bound = 150_000
        self.step = 1000
        self.sources = []
        self.describe = lambda: ""

    def progress(self):
        return sum(source() for source in self.sources)

    async def run_phase(self):
        last = None
        idle = 0
        while True:
            await ClockCycles(self.dut.clk, self.step)
            now = self.progress()
            idle = idle + self.step if now == last else 0
            last = now
            if idle >= self.bound:
                save_coverage()
                raise AssertionError(f"watchdog: no progress for {idle} cycles at cycle {cycle_now()}, "
                                     f"{self.describe()}")


class TopEnv(uvm_env):
    def build_phase(self):
        self.apb = ApbAgent("apb", self)
        self.samples = SampleAgent("samples", self)
        self.output = OutputAgent("output", self)
        self.encoder = EncoderAgent("encoder", self)
        self.resets = ResetMonitor("resets", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.watchdog = Watchdog("watchdog", self)
        self.grant = GrantCheck("grant", self)

    def connect_phase(self):
        self.apb.monitor.ap.connect(self.scoreboard.apb_in.analysis_export)
        self.samples.monitor.ap.connect(self.scoreboard.sample_in.analysis_export)
        self.output.monitor.ap.connect(self.scoreboard.packet_in.analysis_export)
        self.output.monitor.started.connect(self.scoreboard.start_in.analysis_export)
        self.output.monitor.first.connect(self.scoreboard.first_in.analysis_export)
        self.resets.ap.connect(self.scoreboard.reset_in.analysis_export)
        self.encoder.input_monitor.ap.connect(self.scoreboard.enc_in.analysis_export)
        self.encoder.output_monitor.ap.connect(self.scoreboard.codeword_in.analysis_export)
        self.watchdog.describe = self.scoreboard.describe
        self.grant.model = self.scoreboard.model
        self.scoreboard.leaving.append(self.grant.leaving)
        self.watchdog.sources = [
            lambda: self.samples.monitor.beats,
            lambda: self.output.monitor.beats,
            lambda: self.encoder.input_monitor.beats,
            lambda: self.encoder.output_monitor.beats,
        ]


def test_set():
    return os.environ.get("MT_TOP_SET", "ci")


def coverage_file():
    return os.environ.get("MT_TOP_COVERAGE")


def save_coverage():
    if coverage_file():
        coverage_db.export_to_yaml(coverage_file())


def save_metrics(name, values):
    path = os.environ.get("MT_TOP_METRICS")
    if not path:
        return
    data = {}
    if os.path.exists(path):
        with open(path) as handle:
            data = json.load(handle)
    data.setdefault(name, {}).update(values)
    with open(path, "w") as handle:
        json.dump(data, handle, indent=1)


class TopTest(uvm_test):
    """Clock, reset, helpers and the end-of-test checks shared by every top-level test."""

    def build_phase(self):
        self.dut = cocotb.top
        ConfigDB().set(None, "*", "dut", self.dut)
        self.env = TopEnv("env", self)
        self.long = test_set() == "long"
        # before any agent starts, so their own first values win
        self.drive_inputs()

    def end_of_elaboration_phase(self):
        self.model = self.env.scoreboard.model
        self.apb = self.env.apb
        self.source = self.env.samples.driver
        self.encoder = self.env.encoder

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start())
        await self.reset(first=True)
        await self.body()
        await self.finish()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def drive_inputs(self):
        """Every input gets a value at time zero, so no port starts from the random initial state."""
        dut = self.dut
        for name in ("rst_n", "psel", "penable", "pwrite", "paddr", "pwdata", "pprot", "s_axis_tvalid",
                     "s_axis_tdata", "s_axis_tuser", "s_axis_tid", "s_axis_tlast", "m_axis_tready",
                     "s_axis_enc_tvalid", "s_axis_enc_tdata", "s_axis_enc_tkeep", "s_axis_enc_tlast",
                     "m_axis_enc_tready"):
            getattr(dut, name).value = 0
        dut.pstrb.value = 0xF

    # reset

    async def reset(self, cycles=4, first=False):
        dut = self.dut
        dut.rst_n.value = 0
        for index in range(cycles):
            await RisingEdge(dut.clk)
            # at power-up rst_n has no falling edge, so the flops reset on the first clock edge
            if index or not first:
                self.check_reset_outputs("in reset")
        dut.rst_n.value = 1

        # the block leaves reset on the second edge that samples rst_n high
        for _ in range(2):
            await RisingEdge(dut.clk)
            self.check_reset_outputs("before the second edge after reset")
        self.model.left_reset(cycle_now())

    def check_reset_outputs(self, when):
        dut = self.dut
        for name in ("pready", "s_axis_tready", "s_axis_enc_tready", "m_axis_tvalid", "m_axis_enc_tvalid", "irq"):
            value = getattr(dut, name).value
            if not value.is_resolvable or int(value) != 0:
                self.model.error(f"cycle {cycle_now()}: {name} is {value} {when}")
                self.logger.error(self.model.errors[-1])

    # registers and jobs

    async def write(self, addr, data, gap=None, strobe=0xF):
        return await self.apb.write(addr, data, gap, strobe)

    async def read(self, addr, gap=None):
        return await self.apb.read(addr, gap)

    async def push(self, tag, in_order=False, hold=False, expect=None, code=tlm.CODE_A):
        item = await self.write(tlm.push_address(code), tag | (int(in_order) << 8) | (int(hold) << 9))
        if expect is not None:
            self.expect(bool(item.slverr) == (not expect),
                        f"push{'' if code == tlm.CODE_A else ' B'} of tag {tag} "
                        f"{'accepted' if not item.slverr else 'rejected'}, expected {'accepted' if expect else 'rejected'}")
        return item

    async def abort(self, tag, gap=None):
        return await self.write(tlm.ABORT, tag, gap)

    async def set_params(self, params, apply=True, offset_b=None):
        """Writes a set into the normal staging set, with another OFFSET_B if given, and applies it."""
        for index, value in enumerate(params.to_regs()):
            if index == tlm.DEC_CTRL and offset_b is not None:
                value = value & ~(tlm.OFFSET_B_MASK << tlm.OFFSET_B_LSB) | offset_b << tlm.OFFSET_B_LSB
            await self.write(tlm.STAGING_NORMAL + 4 * index, value)
        if apply:
            await self.write(tlm.APPLY, 1)

    async def check_irq(self, when, settle=4):
        """Compares the irq pin with IRQ_STATUS and IRQ_ENABLE of the model a few cycles after a change."""
        await self.cycles(settle)
        expected = int(self.model.irq_expected())
        self.expect(bool(int(self.dut.irq.value)) in self.model.irq_allowed(),
                    f"irq is {self.dut.irq.value} {when}, expected {expected} with IRQ_STATUS "
                    f"0x{self.model.irq_status:02X} and IRQ_ENABLE 0x{self.model.irq_enable:02X}")

    def expect(self, condition, text):
        if not condition:
            self.logger.error(self.model.error(f"cycle {cycle_now()}: {text}"))

    # traffic

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def send(self, items):
        await self.env.samples.send(items)

    def start_send(self, items):
        return cocotb.start_soon(self.send(items))

    async def wait_for(self, condition, limit=200_000, step=1):
        for _ in range(0, limit, step):
            if condition():
                return True
            await ClockCycles(self.dut.clk, step)
        self.expect(False, f"condition not met within {limit} cycles")
        return False

    async def wait_packets(self, count, limit=300_000):
        target = len(self.env.scoreboard.packets) + count
        await self.wait_for(lambda: len(self.env.scoreboard.packets) >= target, limit, 16)

    async def quiesce(self, limit=300_000):
        """Waits for every expected packet, then lets the registers settle."""
        model = self.model

        def done():
            return all(sector.state == "arriving" for sector in model.expected.values()) \
                and not self.source.busy and self.dut.m_axis_tvalid.value == 0 \
                and not self.encoder.source.busy and model.enc_idle() and self.dut.m_axis_enc_tvalid.value == 0

        await self.wait_for(done, limit, 16)
        await self.cycles(64)
        model.quiescent = True

    async def check_registers(self):
        """Compares STATUS, IRQ_STATUS, the counters, the records and irq with the model."""
        await self.quiesce()
        await self.read(tlm.STATUS)
        await self.read(tlm.IRQ_STATUS)
        for index in range(len(tlm.COUNTER_NAMES)):
            await self.read(tlm.COUNTERS + 4 * index)
        await self.read(tlm.ENC_GROUP)
        await self.read(tlm.OEC_STATUS)
        for addr in range(tlm.CTX_BASE, tlm.CTX_END, 4):
            await self.read(addr)
        await self.write(tlm.IRQ_ENABLE, tlm.IRQ_MASK)
        await self.cycles(4)
        self.expect(bool(int(self.dut.irq.value)) in self.model.irq_allowed(),
                    f"irq is {self.dut.irq.value} with IRQ_STATUS 0x{self.model.irq_status:02X} enabled")
        for _ in range(tlm.RECORD_DEPTH + 1):
            item = await self.read(tlm.REC0)
            if not item.rdata >> 31:
                break
            await self.read(tlm.REC1)
            await self.write(tlm.REC_POP, 0)
        self.expect(not self.model.records, f"{len(self.model.records)} records expected but REC0 is not valid")
        await self.write(tlm.IRQ_STATUS, tlm.IRQ_MASK)
        await self.read(tlm.IRQ_STATUS)
        await self.cycles(4)
        self.expect(int(self.dut.irq.value) == 0, "irq stays high after IRQ_STATUS was cleared")
        await self.write(tlm.IRQ_ENABLE, 0)

    def decoder_counters(self, code=tlm.CODE_A):
        """Cycles and layers of one code's invocations counted by the layer sequencer since reset."""
        sequencer = self.dut.u_dec.u_lseq
        cycles, layers = PERF_COUNTERS[code]
        return (int(getattr(sequencer, cycles).value), int(getattr(sequencer, layers).value))

    def code_iteration_cycles(self, code):
        """(cycles, layers, cycles per iteration) of one code, an iteration being the code's own layer count."""
        cycles, layers = self.decoder_counters(code)
        return cycles, layers, (CODE_LAYERS[code] * cycles / layers if layers else None)

    def iteration_cycles(self):
        cycles, layers = self.decoder_counters()
        return cycles, layers, (12.0 * cycles / layers if layers else None)

    def record_decoder_figures(self):
        try:
            cycles, layers, per_iteration = self.iteration_cycles()
        except (AttributeError, ValueError) as error:
            self.expect(False, f"decoder layer counters cannot be read: {error}")
            return None
        save_metrics(type(self).__name__, {"decoder_layer_cycles": cycles, "decoder_layers": layers,
                                           "cycles_per_iteration": per_iteration})
        self.logger.info(f"decoder: {layers} layers in {cycles} cycles, "
                         f"{per_iteration if per_iteration is None else round(per_iteration, 1)} cycles per iteration")
        return per_iteration

    async def finish(self):
        await self.check_registers()
        self.record_decoder_figures()
        save_metrics(type(self).__name__, self.env.grant.summary())
        self.env.scoreboard.report(self.model.finish())
        for text in self.env.output.monitor.protocol_errors + self.env.encoder.output_monitor.protocol_errors:
            self.model.error(text)
        save_coverage()
        errors = self.model.errors
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
