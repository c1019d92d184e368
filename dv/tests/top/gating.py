from cocotb.triggers import RisingEdge

from timing import cycle_now

# edges that sample rst_n low before the enables must show their reset value
RESET_SETTLE = 3
# the block leaves reset on the second edge that samples rst_n high, and the enables hold their
# reset value until the edge after that
RESET_HOLD = 2
OUT_OF_RESET = 4
# CLOCK_CTRL acts on the edge that ends its access, and the enables follow one edge later
CONTROL_SETTLE = 2
MAX_REPORTED = 10


class GateMonitor:
    """Samples the engines' clock enables, the detector's idle state and the engines' empty flags every cycle.

    Counts, per engine, the cycles with the gate closed and the cycles with the detector idle and the
    engine empty. With check set it also holds every enable to its rule in every cycle: open during
    reset, open while CLOCK_CTRL.ENGINE_CLOCKS_ON is set, and otherwise closed exactly while the
    detector is idle and the engine is empty.
    """

    def __init__(self, test, check=False):
        self.test = test
        self.dut = test.dut
        self.check = check
        self.ok = True
        try:
            detector = self.dut.u_det
            self.enable = detector.engine_clock_en
            self.idle = detector.detector_idle
            self.empty = detector.engine_empty
            self.engines = len(self.enable.value)
        except (AttributeError, TypeError, ValueError) as error:
            self.ok = False
            self.engines = 0
            self.fail(f"gating probes cannot be read: {error}")
        self.all = (1 << self.engines) - 1
        self.cycles = 0
        self.gated = [0] * self.engines
        self.idle_empty = [0] * self.engines
        self.goes = []
        self.ends = []
        self.drains = []
        self.mismatches = 0
        self.samples = 0
        self.low = 0
        self.high = 0
        self.previous_idle = None
        self.drain_start = None

    def fail(self, text):
        self.mismatches += 1
        if self.mismatches <= MAX_REPORTED:
            self.test.logger.error(self.test.model.error(f"cycle {cycle_now()}: {text}"))
        else:
            self.test.model.error(f"cycle {cycle_now()}: {text}")

    def snapshot(self):
        return self.cycles, list(self.gated), list(self.idle_empty)

    def shares(self, since):
        """Gated and idle-and-empty shares of every engine over the cycles after a snapshot."""
        cycles = self.cycles - since[0]
        gated = [now - then for now, then in zip(self.gated, since[1])]
        idle_empty = [now - then for now, then in zip(self.idle_empty, since[2])]
        return cycles, gated, idle_empty

    def idle_at(self, cycle):
        """The detector's idle state in the cycle that ends at the edge at cycle, from the recorded passes."""
        goes = [go for go in self.goes if go < cycle]
        ends = [end for end in self.ends if end < cycle]
        if not goes:
            return True
        return bool(ends) and ends[-1] > goes[-1]

    def expected(self, idle, empty):
        model = self.test.model
        if cycle_now() < model.clock_ctrl_cycle + CONTROL_SETTLE:
            return None
        if model.clock_ctrl & 1:
            return self.all
        closed = empty if idle else 0
        return self.all & ~closed

    async def run(self):
        if not self.ok:
            return
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.samples += 1
            enable = int(self.enable.value)
            if int(dut.rst_n.value) == 0:
                self.low += 1
                self.high = 0
                # a pass cut by reset ends at the reset
                if self.goes and (not self.ends or self.ends[-1] < self.goes[-1]):
                    self.ends.append(cycle_now() - 1)
                self.previous_idle = None
                self.drain_start = None
                if self.low >= RESET_SETTLE and enable != self.all:
                    self.fail(f"engine clock enables 0x{enable:04X} in reset, expected every gate open")
                continue
            self.high += 1
            if self.low and self.high <= RESET_HOLD and enable != self.all:
                self.fail(f"engine clock enables 0x{enable:04X} before the block left reset, "
                          f"expected every gate open")
            if self.high < OUT_OF_RESET:
                continue
            self.low = 0
            idle = int(self.idle.value)
            empty = int(self.empty.value)
            self.count(enable, idle, empty)
            self.passes(idle, empty)
            if self.check:
                expected = self.expected(idle, empty)
                if expected is not None and enable != expected:
                    self.fail(f"engine clock enables 0x{enable:04X} with the detector "
                              f"{'idle' if idle else 'busy'}, engines empty 0x{empty:04X} and ENGINE_CLOCKS_ON "
                              f"{self.test.model.clock_ctrl & 1}, expected 0x{expected:04X}")

    def count(self, enable, idle, empty):
        self.cycles += 1
        for engine in range(self.engines):
            if not enable >> engine & 1:
                self.gated[engine] += 1
            if idle and empty >> engine & 1:
                self.idle_empty[engine] += 1

    def passes(self, idle, empty):
        """Edges of every go and every return to idle, and the cycles that the engines take to drain after it."""
        edge = cycle_now() - 1
        if self.previous_idle == 1 and not idle:
            self.goes.append(edge)
        elif self.previous_idle == 0 and idle:
            self.ends.append(edge)
            self.drain_start = edge
        if self.drain_start is not None and (empty == self.all or not idle):
            self.drains.append((self.drain_start, edge - self.drain_start if idle else None))
            self.drain_start = None
        self.previous_idle = idle

    def report(self, name, since, metrics):
        """Checks and records the shares since a snapshot: no engine may be gated for fewer cycles than it is idle and empty."""
        cycles, gated, idle_empty = self.shares(since)
        if not self.ok:
            return
        if cycles <= 0:
            self.fail("no cycle was sampled for the gated share")
            return
        short = [engine for engine in range(self.engines) if gated[engine] < idle_empty[engine]]
        gated_share = [round(value / cycles, 4) for value in gated]
        idle_share = [round(value / cycles, 4) for value in idle_empty]
        self.test.logger.info(f"{name}: over {cycles} cycles, gated share per engine {gated_share}, "
                              f"idle-and-empty share {idle_share}")
        metrics.update({"gate_cycles": cycles, "gated_share": gated_share, "idle_empty_share": idle_share,
                        "gated_min": min(gated_share), "idle_empty_max": max(idle_share)})
        for engine in short:
            self.fail(f"engine {engine} gated for {gated[engine]} of {cycles} cycles, fewer than the "
                      f"{idle_empty[engine]} cycles with the detector idle and the engine empty")
