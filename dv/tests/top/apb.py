import random

from cocotb.triggers import RisingEdge
from pyuvm import (ConfigDB, uvm_agent, uvm_analysis_port, uvm_driver, uvm_monitor, uvm_sequence,
                   uvm_sequence_item, uvm_sequencer)

from timing import cycle_now


class ApbItem(uvm_sequence_item):
    def __init__(self, name="apb_item", addr=0, write=False, data=0):
        super().__init__(name)
        self.addr = addr
        self.write = write
        self.data = data
        self.rdata = None
        self.slverr = None
        self.cycle = None
        self.strobe = 0xF
        self.waits = 0

    def __str__(self):
        kind = "write" if self.write else "read"
        return f"{kind} 0x{self.addr:03X} data 0x{self.data:08X} rdata {self.rdata} slverr {self.slverr}"


class ApbAccess(uvm_sequence):
    def __init__(self, name="apb_access", addr=0, write=False, data=0, gap=None, strobe=0xF):
        super().__init__(name)
        self.item = ApbItem("apb_item", addr, write, data)
        self.item.gap = gap
        self.item.strobe = strobe

    async def body(self):
        await self.start_item(self.item)
        await self.finish_item(self.item)


class ApbDriver(uvm_driver):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.max_gap = 3

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0

    async def run_phase(self):
        dut = self.dut
        self.idle()
        dut.paddr.value = 0
        dut.pwdata.value = 0
        dut.pstrb.value = 0xF
        dut.pprot.value = 0
        while True:
            item = await self.seq_item_port.get_next_item()
            gap = item.gap if getattr(item, "gap", None) is not None else random.randint(0, self.max_gap)
            for _ in range(gap):
                await RisingEdge(dut.clk)

            # setup phase
            dut.paddr.value = item.addr
            dut.pwrite.value = int(item.write)
            dut.pwdata.value = item.data if item.write else random.getrandbits(32)
            dut.pstrb.value = item.strobe if item.write else 0
            dut.pprot.value = random.getrandbits(3)
            dut.psel.value = 1
            dut.penable.value = 0
            await RisingEdge(dut.clk)

            # access phase
            dut.penable.value = 1
            item.waits = 0
            while True:
                await RisingEdge(dut.clk)
                if dut.pready.value == 1:
                    break
                item.waits += 1
            item.rdata = dut.prdata.value.to_unsigned()
            item.slverr = int(dut.pslverr.value)
            item.cycle = cycle_now()
            self.idle()
            self.seq_item_port.item_done()


class ApbMonitor(uvm_monitor):
    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.ap = uvm_analysis_port("ap", self)

    async def run_phase(self):
        dut = self.dut
        waits = 0
        while True:
            # the bus is only sampled while it is selected
            if dut.psel.value != 1:
                waits = 0
                await RisingEdge(dut.psel)
            await RisingEdge(dut.clk)
            if dut.psel.value != 1 or dut.penable.value != 1:
                waits = 0
            elif dut.pready.value != 1:
                waits += 1
            elif dut.rst_n.value == 1:
                item = ApbItem("observed", dut.paddr.value.to_unsigned(), bool(dut.pwrite.value),
                               dut.pwdata.value.to_unsigned())
                item.rdata = dut.prdata.value.to_unsigned()
                item.slverr = int(dut.pslverr.value)
                item.cycle = cycle_now()
                item.waits = waits
                self.ap.write(item)
                waits = 0


class ApbAgent(uvm_agent):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = ApbDriver("driver", self)
        self.monitor = ApbMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)

    async def access(self, addr, write=False, data=0, gap=None, strobe=0xF):
        sequence = ApbAccess("apb_access", addr, write, data, gap, strobe)
        await sequence.start(self.sequencer)
        return sequence.item

    async def write(self, addr, data, gap=None, strobe=0xF):
        return await self.access(addr, True, data, gap, strobe)

    async def read(self, addr, gap=None):
        return await self.access(addr, False, 0, gap)
