from collections import Counter
from dataclasses import dataclass
from typing import Optional

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_component

from mtmodel import tlm
from timing import cycle_now

NUM_SLOTS = 6

# edges from the last beat of a packet whose slot is freed to the edge on which s_axis_tready rises
RISE_BOUND = 16

# beats that may wait in the input buffer while no slot is free
BUFFER_BEATS = 2

# a sector taken into training keeps its slot until its update is answered, within three answer times
TRAINING_CYCLES = tlm.LMS_PLACES * tlm.LMS_ANSWER_CYCLES + tlm.LMS_SLACK

# a rise later than the bound is still measured this far, for the log
MEASURE_LIMIT = 20_000

FREED = "freed"


@dataclass
class GrantCase:
    tag: int
    edge: int
    outcome: Optional[str] = None
    figure: Optional[int] = None
    note: str = ""


class GrantCheck(uvm_component):
    """Rise of s_axis_tready after a packet frees a slot while beats wait for one.

    The figure of a case is the number of edges from the one that transfers the last beat to the one on
    which s_axis_tready rises, a value sampled on an edge being the one driven after the edge before.
    """

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.model = None
        self.bound = RISE_BOUND
        self.cases = []
        self.skipped = Counter()

    # model view

    def slot_of(self, sector):
        """True when the sector holds a slot, False when it never has one, None when the model cannot tell."""
        if sector.slotless or sector.rebuild is not None:
            return False
        if sector.race:
            return None
        if sector.recovery or sector.state == "filled" or len(sector.data) > BUFFER_BEATS:
            return True

        # a sector of one or two beats may have ended while it waited in the input buffer
        return None

    def holders(self, edge):
        """Slots known busy and slots possibly busy before the edge, the sector on s_axis left out."""
        model = self.model
        certain = len(model.held)
        possible = 0
        for sector in model.expected.values():
            if sector is model.open:
                continue
            held = self.slot_of(sector)
            certain += held is True
            possible += held is None
        possible += sum(1 for update in model.lms_updates
                        if update.trained is not False and 0 < edge - update.last_cycle <= TRAINING_CYCLES)
        return certain, certain + possible

    def input_waits(self):
        """True when the beats on s_axis belong to a sector that needs a slot, None when that is not known."""
        model = self.model
        if model.discarding:
            return None
        if model.open is not None:
            return len(model.open.data) <= BUFFER_BEATS
        if self.dut.s_axis_tuser.value.to_unsigned() >> tlm.START_BIT & 1:
            return True
        return None

    def freed(self, sector, edge):
        """Whether the packet's last beat frees its slot, or why the bound does not apply."""
        if sector.slotless or sector.rebuild is not None:
            return "slotless"
        if self.slot_of(sector) is not True:
            return "slot not known"
        if sector.abort_cycle is not None and edge - sector.abort_cycle <= tlm.MEET_WINDOW:
            return "abort meets the last beat"
        if self.model.held.get(sector.tag) == edge:
            return "held"
        update = next((update for update in self.model.lms_updates if update.sector is sector), None)
        if update is not None and update.trained is not False:
            return "training" if update.trained else "training not known"
        return FREED

    # ports

    def leaving(self, packet, sector):
        """Called on the edge of the packet's last beat, with the model as it stood before that beat."""
        dut = self.dut
        edge = packet.last_cycle
        if cycle_now() != edge or sector is None:
            return
        if dut.rst_n.value != 1 or dut.s_axis_tvalid.value != 1 or dut.s_axis_tready.value != 0:
            return
        waits = self.input_waits()
        if waits is None:
            self.skipped["input not known to wait"] += 1
            return
        if not waits:
            return
        certain, possible = self.holders(edge)
        if possible < NUM_SLOTS:
            return
        if certain != NUM_SLOTS:
            self.skipped["slots not known busy" if certain < NUM_SLOTS else "more holders than slots"] += 1
            return
        case = GrantCase(sector.tag, edge)
        self.cases.append(case)

        # the model takes the packet after this call, and the task starts only then
        cocotb.start_soon(self.measure(case, sector))

    async def measure(self, case, sector):
        case.outcome = self.freed(sector, case.edge)
        if case.outcome != FREED:
            self.logger.info(f"tag {case.tag} left at cycle {case.edge} while beats wait, not checked: "
                             f"{case.outcome}")
            return
        dut = self.dut
        late = False
        while cycle_now() - case.edge < MEASURE_LIMIT:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                case.note = "reset"
                return
            if dut.s_axis_tready.value == 1:
                case.figure = cycle_now() - 1 - case.edge
                break
            if dut.s_axis_tvalid.value != 1:
                case.note = "s_axis_tvalid dropped"
                return
            if not late and cycle_now() - 1 - case.edge >= self.bound:
                late = True
                self.logger.error(self.model.error(
                    f"cycle {cycle_now()}: s_axis_tready has not risen {cycle_now() - 1 - case.edge} cycles after "
                    f"the last beat of tag {case.tag} at cycle {case.edge}, which freed its slot while every slot "
                    f"was busy and a beat waited, expected a rise within {self.bound} cycles"))
        self.logger.info(f"tag {case.tag} freed its slot at cycle {case.edge}, s_axis_tready rose "
                         f"{case.figure if case.figure is not None else 'no'} cycles later")

    def case_at(self, edge):
        return next((case for case in self.cases if case.edge == edge), None)

    def summary(self):
        """Counts and worst figure of the test, as metrics."""
        checked = [case.figure for case in self.cases if case.outcome == FREED and case.figure is not None]
        outcomes = Counter(case.note or (case.outcome if case.outcome != FREED else "no rise seen")
                           for case in self.cases if case.outcome != FREED or case.figure is None)
        outcomes.update(self.skipped)
        worst = max(checked, default=None)
        self.logger.info(f"s_axis_tready after a freed slot: {len(checked)} rises checked, worst {worst} cycles, "
                         f"not checked {dict(outcomes) or 'none'}")
        return {"grant_checked": len(checked), "grant_worst_rise": worst, "grant_not_checked": dict(outcomes)}
