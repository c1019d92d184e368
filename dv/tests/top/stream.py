import random

from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import (ConfigDB, uvm_agent, uvm_analysis_port, uvm_component, uvm_driver, uvm_monitor,
                   uvm_sequence, uvm_sequence_item, uvm_sequencer)

from mtmodel.tlm import Packet
from timing import cycle_now

START_BIT = 1 << 8

# pacing of the sample source
FULL = "full"
LINE = "line"
RANDOM = "random"

LINE_SAMPLES = 5
BEAT_SAMPLES = 8
CREDIT_CAP = 8 * BEAT_SAMPLES


class SectorItem(uvm_sequence_item):
    """Beats of one sector as the formatter sends them, framing faults included."""

    def __init__(self, name="sector", tag=0, data=(), flags=(), start=True, last_at=None, label=""):
        super().__init__(name)
        self.tag = tag
        self.data = list(data)
        self.flags = list(flags)
        self.start = start
        self.last_at = len(self.data) - 1 if last_at is None else last_at
        self.label = label
        self.gate = None
        self.first_cycle = None
        self.last_cycle = None
        self.accepted = 0

    def __str__(self):
        return f"sector tag {self.tag} {self.label} {len(self.data)} beats"


class SectorSequence(uvm_sequence):
    def __init__(self, name="sectors", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


class SampleDriver(uvm_driver):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.pacing = LINE
        self.gap_probability = 0.1
        self.credit = 0
        self.stalls = []
        self.busy = False

    def tick(self):
        if self.pacing == LINE:
            self.credit = min(self.credit + LINE_SAMPLES, CREDIT_CAP)

    def may_send(self):
        if self.pacing == LINE:
            if self.credit < BEAT_SAMPLES:
                return False
            # skip a cycle now and then, the credit keeps the average
            return self.credit >= CREDIT_CAP - BEAT_SAMPLES or random.random() >= self.gap_probability
        if self.pacing == RANDOM:
            return random.random() >= self.gap_probability
        return True

    async def run_phase(self):
        dut = self.dut
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tid.value = 0
        dut.s_axis_tlast.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            self.busy = True
            if item.gate is not None:
                dut.s_axis_tvalid.value = 0
                await item.gate.wait()
            for index, (data, flags) in enumerate(zip(item.data, item.flags)):
                while not self.may_send():
                    dut.s_axis_tvalid.value = 0
                    await RisingEdge(dut.clk)
                    self.tick()
                user = flags | (START_BIT if index == 0 and item.start else 0)
                dut.s_axis_tdata.value = data
                dut.s_axis_tuser.value = user
                dut.s_axis_tid.value = item.tag if index == 0 else random.getrandbits(8)
                dut.s_axis_tlast.value = int(index == item.last_at)
                dut.s_axis_tvalid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    self.tick()
                    if dut.s_axis_tready.value == 1 and dut.rst_n.value == 1:
                        break
                    self.stalls.append(cycle_now())
                if self.pacing == LINE:
                    self.credit -= BEAT_SAMPLES
                item.accepted += 1
                if index == 0:
                    item.first_cycle = cycle_now()
            item.last_cycle = cycle_now()
            dut.s_axis_tvalid.value = 0
            self.busy = False
            self.seq_item_port.item_done()


class SampleMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ap = uvm_analysis_port("ap", self)
        self.beats = 0

    async def run_phase(self):
        dut = self.dut
        while True:
            if dut.s_axis_tvalid.value != 1:
                await RisingEdge(dut.s_axis_tvalid)
            await RisingEdge(dut.clk)
            if dut.s_axis_tvalid.value == 1 and dut.s_axis_tready.value == 1 and dut.rst_n.value == 1:
                self.beats += 1
                self.ap.write((cycle_now(), dut.s_axis_tdata.value.to_unsigned(),
                               dut.s_axis_tuser.value.to_unsigned(), dut.s_axis_tid.value.to_unsigned(),
                               int(dut.s_axis_tlast.value)))


class SampleAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = SampleDriver("driver", self)
        self.monitor = SampleMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)

    async def send(self, items):
        await SectorSequence("sectors", items).start(self.sequencer)


class OutputSink(uvm_driver):
    """Drives m_axis_tready with random backpressure, drawn each cycle while a beat is offered."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ready_probability = 0.8

    async def run_phase(self):
        dut = self.dut
        ready = 1
        dut.m_axis_tready.value = 1
        while True:
            if self.ready_probability in (0.0, 1.0):
                await ClockCycles(dut.clk, 16)
            elif dut.m_axis_tvalid.value != 1:
                await RisingEdge(dut.m_axis_tvalid)
            else:
                await RisingEdge(dut.clk)
            value = int(random.random() < self.ready_probability)
            if value != ready:
                dut.m_axis_tready.value = value
                ready = value


class OutputMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ap = uvm_analysis_port("ap", self)
        self.started = uvm_analysis_port("started", self)
        self.first = uvm_analysis_port("first", self)
        self.protocol_errors = []
        self.beats = 0
        self.dropped = 0

    def protocol(self, text):
        self.protocol_errors.append(f"cycle {cycle_now()}: {text}")
        self.logger.error(self.protocol_errors[-1])

    async def run_phase(self):
        dut = self.dut
        data, user, keep, cycles, offers = [], [], [], [], []
        held = None
        offered = False
        offer = None
        while True:
            if not data and held is None and dut.m_axis_tvalid.value != 1:
                await RisingEdge(dut.m_axis_tvalid)
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                # a packet cut by reset is dropped without TLAST
                if data:
                    self.dropped += 1
                data, user, keep, cycles, offers = [], [], [], [], []
                held = None
                offered = False
                offer = None
                continue
            valid = dut.m_axis_tvalid.value == 1
            if held is not None:
                if not valid:
                    self.protocol("m_axis_tvalid dropped before the transfer")
                else:
                    now = (dut.m_axis_tdata.value.to_unsigned(), dut.m_axis_tuser.value.to_unsigned(),
                           int(dut.m_axis_tlast.value))
                    if now != held:
                        self.protocol("m_axis payload changed before the transfer")
                held = None
            if not valid:
                continue
            # a packet starts when its first beat is offered, because an offered beat cannot be withdrawn
            if not offered:
                offered = True
                self.started.write((cycle_now(), dut.m_axis_tuser.value.to_unsigned() & 0xFF))
            if offer is None:
                offer = cycle_now()
            if dut.m_axis_tready.value != 1:
                held = (dut.m_axis_tdata.value.to_unsigned(), dut.m_axis_tuser.value.to_unsigned(),
                        int(dut.m_axis_tlast.value))
                continue
            self.beats += 1
            if not data:
                self.first.write((cycle_now(), dut.m_axis_tuser.value.to_unsigned() & 0xFF,
                                  dut.m_axis_tuser.value.to_unsigned()))
            data.append(dut.m_axis_tdata.value.to_unsigned())
            user.append(dut.m_axis_tuser.value.to_unsigned())
            keep.append(dut.m_axis_tkeep.value.to_unsigned())
            cycles.append(cycle_now())
            offers.append(offer)
            offer = None
            if dut.m_axis_tlast.value == 1:
                self.ap.write(Packet(data, user, keep, cycles, offers))
                data, user, keep, cycles, offers = [], [], [], [], []
                offered = False


class OutputAgent(uvm_agent):
    def build_phase(self):
        self.sink = OutputSink("sink", self)
        self.monitor = OutputMonitor("monitor", self)


class ResetMonitor(uvm_component):
    """Tells the scoreboard when rst_n falls."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.rst_n)
            await RisingEdge(dut.clk)
            self.ap.write(cycle_now())

