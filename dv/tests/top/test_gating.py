import random

import cocotb
import pyuvm
from cocotb.triggers import Event
from pyuvm import uvm_subscriber

from env import save_metrics
from gating import GateMonitor
from mtmodel import tlm
from mtmodel.sector import FAILED
from stimulus import NOISE
from stream import FULL, LINE, SectorItem
from test_top import PUSH_LEAD, SectorTest
from timing import cycle_now

# a following go no later than this after the detector returns to idle counts as at once
AT_ONCE = 16

# kills placed around the end of a pass, in cycles from the end of the reference pass
END_KILLS_CI = (-12, -8, -6, -4, -3, -2, -1, 0, 2)
END_KILLS_LONG = tuple(range(-16, 4))


class PacketLog(uvm_subscriber):
    def build_phase(self):
        self.packets = []

    def write(self, packet):
        self.packets.append(packet)


def clone(item):
    """A fresh copy of a sector item, for a second run of the same stimulus."""
    return SectorItem("sector", item.tag, item.data, item.flags, item.start, item.last_at, item.label)


def describe(entry):
    if isinstance(entry, tuple) and len(entry) == 5:
        first, last, data, user, _ = entry
        return f"cycles {first} to {last}, {len(data)} beats, TUSER 0x{user[-1]:09X}"
    return str(entry)


class GatingTest(SectorTest):
    """Probes of the engines' clock gates, checked in every cycle, and runs of one stimulus from reset."""

    check_gates = True

    def build_phase(self):
        super().build_phase()
        self.packet_log = PacketLog("packet_log", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.output.monitor.ap.connect(self.packet_log.analysis_export)

    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.env.output.sink.ready_probability = 1.0
        self.gates = GateMonitor(self, check=self.check_gates)
        cocotb.start_soon(self.gates.run())

    def require_probes(self):
        if not self.gates.ok:
            raise AssertionError("the gating probes are missing, so the test cannot run")

    def enables(self):
        return int(self.gates.enable.value)

    def detector_idle(self):
        return bool(int(self.gates.idle.value))

    async def clocks_on(self, value, gap=None):
        return await self.write(tlm.CLOCK_CTRL, value, gap)

    async def until(self, cycle):
        if cycle > cycle_now():
            await self.cycles(cycle - cycle_now())

    async def next_go(self, after, limit=30_000):
        """The edge of the first go after the edge at after."""
        await self.wait_for(lambda: any(go > after for go in self.gates.goes), limit)
        return next((go for go in self.gates.goes if go > after), None)

    async def next_end(self, after, limit=30_000):
        """The edge of the first return to idle after the edge at after."""
        await self.wait_for(lambda: any(end > after for end in self.gates.ends), limit)
        return next((end for end in self.gates.ends if end > after), None)

    def reference_pass(self):
        """Edges of the go and the end of the last pass that ran to its end."""
        self.require(self.gates.goes and self.gates.ends and self.gates.ends[-1] > self.gates.goes[-1],
                     "no whole detector pass was seen")
        return self.gates.goes[-1], self.gates.ends[-1]

    # Runs of one stimulus from reset. Every access goes without a gap and the sectors come at full rate, so
    # no random draw of the testbench moves an event and both runs see the same cycles.

    async def fresh_run(self, clocks_on):
        """Resets the block and sets ENGINE_CLOCKS_ON, so every run starts alike."""
        await self.reset()
        start = self.model.leave_cycle
        await self.clocks_on(clocks_on, gap=0)
        marks = (len(self.packet_log.packets), len(self.gates.goes), len(self.gates.ends))
        return start, marks

    async def write_sets(self, normal, recovery=None):
        for base, params, apply in ((tlm.STAGING_NORMAL, normal, 1), (tlm.STAGING_RECOVERY, recovery, 2)):
            if params is None:
                continue
            for index, value in enumerate(params.to_regs()):
                await self.write(base + 4 * index, value, gap=0)
            await self.write(tlm.APPLY, apply, gap=0)

    async def jobs_at_once(self, jobs):
        """Pushes every job with no gap, then waits past the push window, with the source at full rate."""
        self.source.pacing = FULL
        for tag, in_order, hold in jobs:
            item = await self.write(tlm.JOB_PUSH, tag | (int(in_order) << 8) | (int(hold) << 9), gap=0)
            self.expect(not item.slverr, f"push of tag {tag} rejected")
        await self.cycles(PUSH_LEAD)

    def outcome(self, start, marks):
        """Every packet and every detector pass of a run, in cycles from the run's reset."""
        packets = [(p.first_cycle - start, p.last_cycle - start, tuple(p.data), tuple(p.user), tuple(p.keep))
                   for p in self.packet_log.packets[marks[0]:]]
        return {"packets": packets,
                "goes": [go - start for go in self.gates.goes[marks[1]:]],
                "ends": [end - start for end in self.gates.ends[marks[2]:]]}

    def compare(self, runs, names, packets):
        """Runs of one stimulus must give the same packets, bit for bit and cycle for cycle, and the same passes."""
        first = runs[0]
        self.require(len(first["packets"]) == packets,
                     f"{len(first['packets'])} packets in the {names[0]} run, expected {packets}")
        for name, other in zip(names[1:], runs[1:]):
            for key, entries in first.items():
                theirs = other[key]
                if entries == theirs:
                    continue
                index = next((i for i, (a, b) in enumerate(zip(entries, theirs)) if a != b),
                             min(len(entries), len(theirs)))
                mine = describe(entries[index]) if index < len(entries) else "none"
                other_entry = describe(theirs[index]) if index < len(theirs) else "none"
                self.expect(False, f"{key} of the {name} run differ from the {names[0]} run at entry {index} "
                                   f"({len(entries)} and {len(theirs)} entries): {mine}, against {other_entry}")


@pyuvm.test()
class GateRegister(GatingTest):
    """CLOCK_CTRL reset value, reserved bits, neighbours and aliases, APPLY and reset, and the gates it opens."""

    async def body(self):
        self.require_probes()
        await self.read(tlm.CLOCK_CTRL)
        await self.cycles(4)
        self.expect(self.enables() == 0, f"gates 0x{self.enables():04X} with the block idle after reset, "
                                         f"expected every gate closed")

        for value in (0xFFFFFFFF, 0xFFFFFFFE, 0x80000001, 0x7FFFFFFE, 0x00000003, 0x00000002, 0x00000001):
            await self.clocks_on(value)
            await self.read(tlm.CLOCK_CTRL)
            await self.cycles(4)
            expected = self.gates.all if value & 1 else 0
            self.expect(self.enables() == expected, f"gates 0x{self.enables():04X} after CLOCK_CTRL 0x{value:08X}, "
                                                    f"expected 0x{expected:04X}")

        # not part of a parameter set, so APPLY leaves it as it is
        await self.write(tlm.APPLY, 3)
        await self.read(tlm.CLOCK_CTRL)

        # unaligned, aliased and neighbouring addresses stay unmapped
        for addr in (0x015, 0x016, 0x017, 0x019, 0x020, 0x414, 0x814):
            await self.write(addr, 0)
            await self.read(addr)
        await self.read(tlm.CLOCK_CTRL)
        await self.read(tlm.CAPS)

        # reset clears it, and the gates close once the block is out of reset
        await self.reset()
        await self.read(tlm.CLOCK_CTRL, gap=0)
        await self.cycles(4)
        self.expect(self.enables() == 0, f"gates 0x{self.enables():04X} after reset, expected every gate closed")


@pyuvm.test()
class GateReset(GatingTest):
    """Reset with every gate closed, then in mid-pass with every gate open, each followed by sectors against the model."""

    async def body(self):
        self.require_probes()
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()

        # the first pass after the power-up reset, from a random initial state
        await self.run_jobs([(160, False, False)], FULL)
        await self.send([self.stim.sector(160)])
        await self.quiesce()
        go, end = self.reference_pass()
        length = end - go
        self.expect(self.enables() == 0, f"gates 0x{self.enables():04X} with the block idle, expected every gate closed")

        # reset with every gate closed
        closed = cycle_now()
        await self.reset()
        await self.setup_channel()
        await self.run_jobs([(161, False, False), (162, True, False)], FULL)
        first, second = self.stim.sector(161), self.stim.sector(162)
        sender = self.start_send([first, second])
        await self.wait_for(lambda: first.last_cycle is not None)
        go = await self.next_go(first.last_cycle - 1)

        # reset with every gate open, at a random point of the pass
        offset = random.randint(8, max(9, length - 8))
        await self.until(go + offset)
        busy = not self.detector_idle()
        self.require(busy and self.enables() == self.gates.all,
                     f"detector {'busy' if busy else 'idle'} and gates 0x{self.enables():04X} {offset} cycles "
                     f"after the go, expected a pass in progress with every gate open")
        opened = cycle_now()
        await self.reset()
        await sender

        await self.setup_channel()
        await self.run_jobs([(161, False, False), (163, True, False)], FULL)
        await self.send([self.stim.sector(161), self.stim.sector(163)])
        await self.quiesce()
        self.logger.info(f"reset with the gates closed at cycle {closed}, with the gates open {offset} cycles "
                         f"into a pass of {length} cycles at cycle {opened}")
        save_metrics(type(self).__name__, {"pass_cycles": length, "reset_offset": offset})


@pyuvm.test()
class GateFirstGo(GatingTest):
    """The earliest go after the power-up reset and after a reset in a run, with the push in the first cycle."""

    async def body(self):
        self.require_probes()
        self.env.output.sink.ready_probability = 1.0
        self.source.pacing = FULL
        delays = []
        for index, tag in enumerate((170, 171)):
            if index:
                await self.reset()
            leave = self.model.leave_cycle
            sector = self.stim.sector(tag)
            sector.gate = Event()
            sender = self.start_send([sector])

            push = await self.write(tlm.JOB_PUSH, tag, gap=0)
            self.expect(not push.slverr and push.cycle == leave + 2,
                        f"push in the first cycle after reset completed at cycle {push.cycle} with PSLVERR "
                        f"{push.slverr}, reset ended at cycle {leave}")
            for offset, value in enumerate(self.stim.params.to_regs()):
                await self.write(tlm.STAGING_NORMAL + 4 * offset, value, gap=0)
            apply = await self.write(tlm.APPLY, 1, gap=0)

            # the start beat on the first edge that both the push window and the APPLY allow
            await self.until(max(apply.cycle, push.cycle + tlm.PUSH_SETUP))
            sector.gate.set()
            await sender
            go = await self.next_go(sector.last_cycle - 1)
            self.require(go is not None and sector.first_cycle == max(apply.cycle, push.cycle + tlm.PUSH_SETUP) + 1,
                         f"start beat at cycle {sector.first_cycle}, push at {push.cycle}, APPLY at {apply.cycle}")
            delays.append((go - leave, go - sector.last_cycle))
            self.logger.info(f"go {go - leave} cycles after reset, {go - sector.last_cycle} after the last beat")
            await self.quiesce()
        save_metrics(type(self).__name__, {"go_after_reset": [delay[0] for delay in delays],
                                           "go_after_last_beat": [delay[1] for delay in delays]})


@pyuvm.test()
class GateKillStates(GatingTest):
    """ABORT of a sector around its go, early and half way through its pass, around the end of the pass, twice
    in a row, and with the abort of the next sector while the detector aborts."""

    def plan(self):
        if self.long:
            return ([("go", k) for k in (-2, -1, 0, 1, 2, 3)] + [("pass", 8), ("pass", 40), ("half", 0),
                                                                 ("double", 0), ("other", 0)]
                    + [("end", k) for k in END_KILLS_LONG])
        return ([("go", k) for k in (-1, 0, 2)] + [("pass", 8), ("half", 0), ("double", 0), ("other", 0)]
                + [("end", k) for k in END_KILLS_CI])

    async def body(self):
        self.require_probes()
        self.env.output.sink.ready_probability = 1.0
        await self.setup_channel()
        plan = self.plan()
        count = 1 + len(plan) + sum(1 for kind, _ in plan if kind == "other")
        tags = list(range(1, count + 1))
        sectors = [self.stim.sector(tag) for tag in tags]
        pushed = min(count, tlm.QUEUE_DEPTH)
        await self.run_jobs([(tag, False, False) for tag in tags[:pushed]], FULL)
        sender = self.start_send(sectors)

        # the reference sector runs its pass to the end
        await self.wait_for(lambda: sectors[0].last_cycle is not None, step=8)
        go = await self.next_go(sectors[0].last_cycle - 1)
        end = await self.next_end(go)
        delay, length = go - sectors[0].last_cycle, end - go
        self.logger.info(f"reference pass: go {delay} cycles after the last beat, {length} cycles long")

        kills = []
        position = 1
        for kind, offset in plan:
            sector = sectors[position]
            position += 1
            await self.wait_for(lambda: sector.last_cycle is not None)
            if kind == "go":
                target = sector.last_cycle + delay + offset
            else:
                go = await self.next_go(sector.last_cycle - 1)
                target = go + {"pass": offset, "half": length // 2, "double": length // 3,
                               "other": length // 2, "end": length + offset}[kind]
            await self.until(target - 2)
            item = await self.abort(sector.tag, gap=0)
            if kind == "double":
                await self.abort(sector.tag, gap=0)
            elif kind == "other":
                await self.abort(sectors[position].tag, gap=0)
                position += 1
            kills.append((kind, offset, sector, item.cycle))

            # jobs for the sectors still to come
            while pushed < count and len(self.model.queue) < tlm.QUEUE_DEPTH - 1:
                await self.push(tags[pushed], expect=True)
                pushed += 1
        await sender
        await self.quiesce()
        self.classify(kills, delay, length)

    def classify(self, kills, delay, length):
        """Where each abort met the sector's pass: before its go, at it, in time to change where the pass ends,
        or too late to change it."""
        found = {}
        rows = []
        for kind, offset, sector, abort in kills:
            goes = [go for go in self.gates.goes if sector.last_cycle <= go <= abort + AT_ONCE]
            if not goes:
                where, cycles = "before_go", None
            else:
                go = goes[0]
                end = next((end for end in self.gates.ends if end > go), None)
                cycles = None if end is None else end - go
                if abort <= go:
                    where = "at_go"
                elif cycles is not None and cycles != length:
                    where = "moved_end"
                else:
                    where = "whole_pass"
            found[where] = found.get(where, 0) + 1
            rows.append([kind, offset, abort - sector.last_cycle - delay, cycles, where])
            self.logger.info(f"abort of tag {sector.tag} ({kind} {offset}) {abort - sector.last_cycle - delay} "
                             f"cycles after its expected go: pass of {cycles} cycles, {where}")
        drains = [cycles for _, cycles in self.gates.drains if cycles]
        self.logger.info(f"aborts by outcome {found}, engines drained after the detector was idle "
                         f"{sorted(set(drains)) or 'never needed'}")
        save_metrics(type(self).__name__, {"pass_cycles": length, "kills": rows, "outcomes": found,
                                           "drain_cycles": sorted(set(drains))})
        late = [row for row in rows if row[4] == "moved_end" and row[3] > length]
        self.require(found.get("moved_end", 0) >= 3 and late and found.get("whole_pass", 0) >= 1,
                     f"aborts by outcome {found}, expected passes ended by their abort, one of them in its last "
                     f"cycles, and a pass that ran to its end")


@pyuvm.test()
class GateKillNextGo(GatingTest):
    """A recovery killed in its pass while another waits, so the next go follows at once; run with gating on and
    off and compared bit for bit."""

    def offsets(self, length):
        offsets = [length // 2, length - 10]
        return [3] + offsets if self.long else offsets

    async def body(self):
        self.require_probes()
        normal = self.stim.fast_fail_params()
        # one iteration a pass, so the recovery runs two passes
        recovery = self.stim.capped_params(2, 2, 1)
        pairs = 3 if self.long else 2
        held = [self.stim.sector(tag, NOISE) for tag in range(180, 180 + 2 * pairs)]
        for item in held[:1]:
            first, again = self.model_result(item, normal), self.model_result(item, recovery)
            self.require(first.status == FAILED and again.status == FAILED and again.passes == 2,
                         f"noise sector {first.status_name} first and {again.status_name} after {again.passes} "
                         f"passes in recovery")

        runs, gaps = [], []
        for clocks_on in (0, 1):
            start, marks = await self.fresh_run(clocks_on)
            await self.write_sets(normal, recovery)
            await self.jobs_at_once([(item.tag, False, True) for item in held])
            await self.send([clone(item) for item in held])
            await self.quiesce()
            go, end = self.reference_pass()
            length = end - go

            run_gaps = []
            for pair, offset in enumerate(self.offsets(length)):
                killed, waiting = held[2 * pair].tag, held[2 * pair + 1].tag
                first = await self.write(tlm.RECOVER, killed | (killed + 20) << 8, gap=0)
                second = await self.write(tlm.RECOVER, waiting | (waiting + 20) << 8, gap=0)
                self.expect(not first.slverr and not second.slverr, f"RECOVER of tag {killed} or {waiting} rejected")
                go = await self.next_go(first.cycle - 1)
                await self.until(go + offset - 2)
                item = await self.abort(killed + 20, gap=0)
                end = await self.next_end(go)
                following = await self.next_go(end)
                run_gaps.append((item.cycle - go, end - go, following - end))
                self.require(following - end <= AT_ONCE,
                             f"next go {following - end} cycles after the detector returned to idle from the kill")
                await self.quiesce()
            for item in held[1::2]:
                await self.write(tlm.RELEASE, item.tag + 20, gap=0)
            await self.quiesce()
            runs.append(self.outcome(start, marks))
            gaps.append(run_gaps)
            self.logger.info(f"ENGINE_CLOCKS_ON {clocks_on}: aborts (cycles after the go, pass cycles, cycles to "
                             f"the next go) {run_gaps}")
        self.compare(runs, ["gating on", "gating off"], len(held) + 2 * pairs)
        save_metrics(type(self).__name__, {"kills": gaps})


@pyuvm.test()
class GateToggle(GatingTest):
    """CLOCK_CTRL toggled at random through a three-pass recovery and a sector, in mid-pass and between passes."""

    async def toggle(self, log, done):
        value = 0
        while not done.is_set():
            await self.cycles(random.randint(60, 400))
            value ^= 1
            item = await self.clocks_on(value, gap=0)
            log.append((item.cycle, value))

    async def body(self):
        self.require_probes()
        self.env.output.sink.ready_probability = 1.0
        normal = self.stim.fast_fail_params()
        # two iterations a pass, so the recovery runs three passes with the decoder between them
        recovery = self.stim.capped_params(3, 6, 2)
        noise = self.stim.sector(200, NOISE)
        result = self.model_result(noise, recovery)
        self.require(result.status == FAILED and result.passes == 3,
                     f"noise sector {result.status_name} after {result.passes} passes in recovery")
        await self.set_params(normal)
        await self.set_recovery_params(recovery)
        await self.run_jobs([(200, False, True), (201, False, False)], FULL)
        await self.send([noise])
        await self.quiesce()

        log, done = [], Event()
        toggler = cocotb.start_soon(self.toggle(log, done))
        first = await self.recover(200, 202, expect=True)
        self.source.pacing = LINE
        await self.send([self.stim.sector(201)])
        await self.wait_for(lambda: self.left_cycle(202) is not None and self.left_cycle(201) is not None, step=16)
        done.set()
        await toggler
        await self.clocks_on(0)
        await self.quiesce()
        self.expect(self.enables() == 0, f"gates 0x{self.enables():04X} with the block idle and gating on")

        # toggles that met a pass, and toggles between two passes of the recovery
        goes = [go for go in self.gates.goes if go > first.cycle]
        ends = [end for end in self.gates.ends if end > first.cycle]
        mid = [cycle for cycle, _ in log if not self.gates.idle_at(cycle)]
        between = [cycle for cycle, _ in log if self.gates.idle_at(cycle) and goes and ends
                   and goes[0] < cycle < ends[-1]]
        self.logger.info(f"{len(log)} toggles over {len(goes)} passes, {len(mid)} in mid-pass, "
                         f"{len(between)} between passes")
        save_metrics(type(self).__name__, {"toggles": len(log), "mid_pass": len(mid), "between_passes": len(between),
                                           "passes": len(goes)})
        self.require(len(goes) >= 4 and len(mid) >= 4 and len(between) >= 2,
                     f"{len(goes)} passes, {len(mid)} toggles in mid-pass and {len(between)} between passes")
        await self.write(tlm.RELEASE, 202)


@pyuvm.test()
class GateOffStream(GatingTest):
    """Four sectors at 9 dB back to back at full rate, run with gating on, then from reset with ENGINE_CLOCKS_ON
    set, packet for packet."""

    snr_db = 9.0
    sectors = 4

    async def body(self):
        self.require_probes()
        sectors = [self.stim.sector(tag) for tag in range(self.sectors)]
        runs = []
        metrics = {}
        for clocks_on in (0, 1):
            start, marks = await self.fresh_run(clocks_on)
            await self.write_sets(self.stim.params)
            await self.jobs_at_once([(item.tag, False, False) for item in sectors])
            since = self.gates.snapshot()
            await self.send([clone(item) for item in sectors])
            await self.quiesce()
            if clocks_on:
                cycles, gated, _ = self.gates.shares(since)
                self.expect(cycles > 0 and not any(gated),
                            f"gates closed for {gated} of {cycles} cycles with ENGINE_CLOCKS_ON set")
            else:
                self.gates.report(type(self).__name__, since, metrics)
            runs.append(self.outcome(start, marks))
        self.compare(runs, ["gating on", "gating off"], self.sectors)
        save_metrics(type(self).__name__, metrics)
