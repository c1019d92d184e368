import random
import zlib

import pyuvm

from encoder import LONG, SHORT, PayloadItem, payload_beats, random_payload
from env import cover, save_metrics
from mtmodel import tlm
from outer_code import PAYLOAD_BYTES, outer_check, payload_of
from test_top import EncoderTest
from timing import cycle_now

PARITY = 1
LAST_PARITY = 2

# accesses that ENC_GROUP must reject with ENABLE set: G = 0, E not 1 or 2, G + E > 64
REJECTED_GROUPS = ((0, 1), (0, 2), (0, 0), (4, 0), (4, 3), (63, 2))


class Run:
    """Data codewords since the last group, and the parity codewords that closed them."""

    def __init__(self):
        self.data = []
        self.parity = []
        self.closed = False


class WriteGroupTest(EncoderTest):
    def start_of_simulation_phase(self):
        super().start_of_simulation_phase()
        self.sent = []
        self.checked_groups = 0

    async def set_group(self, G, E, enable=True, expect=True):
        item = await self.write(tlm.ENC_GROUP, tlm.enc_group_word(G, E, enable))
        self.expect(bool(item.slverr) != expect,
                    f"ENC_GROUP G {G} E {E} enable {int(enable)} {'rejected' if item.slverr else 'accepted'}, "
                    f"expected {'accepted' if expect else 'rejected'}")
        return item

    def good_payload(self):
        item = self.payload()
        self.sent.append(item)
        return item

    def halves(self, split):
        """One good payload as two items, the first without TLAST, so that the source can pause between them."""
        data = random_payload(random)
        beats = payload_beats(data, rng=random)
        first = PayloadItem("payload", beats[:split], "first half")
        second = PayloadItem("payload", beats[split:], "second half")
        self.sent.append(second)
        second.payload = data
        return first, second

    def codewords(self):
        return self.env.scoreboard.codeword_items

    def runs(self, start=0):
        """Splits the codewords from start into runs that end with a group's last parity codeword."""
        runs = [Run()]
        for number, (data, users) in enumerate(self.codewords()[start:], start):
            run = runs[-1]
            user = users[0] if users else None
            if user is None:
                self.expect(False, f"codeword {number}: no m_axis_enc_tuser")
                continue
            self.expect(all(value == user for value in users),
                        f"codeword {number}: m_axis_enc_tuser changes within the codeword")
            if user & PARITY:
                run.parity.append(data)
                cover("write_group", "parity")
            else:
                self.expect(not run.parity and not user & LAST_PARITY,
                            f"codeword {number}: data codeword with m_axis_enc_tuser {user} inside a parity run")
                run.data.append(data)
            if user & LAST_PARITY:
                run.closed = True
                runs.append(Run())
        return runs

    def check_run(self, run, G, E, dropped=0, where=""):
        """A closed run: dropped data codewords without parity, then a group of G data and E parity codewords."""
        self.expect(run.closed, f"{where}: the group has no last parity codeword")
        self.expect(len(run.data) == dropped + G and len(run.parity) == E,
                    f"{where}: {len(run.data)} data and {len(run.parity)} parity codewords, expected "
                    f"{dropped + G} and {E}")
        for number, codeword in enumerate(run.parity):
            payload = payload_of(codeword)
            stored = int.from_bytes(codeword[PAYLOAD_BYTES:PAYLOAD_BYTES + 4], "little")
            self.expect(zlib.crc32(payload) == stored, f"{where}: parity codeword {number} has a wrong CRC-32")
        payloads = [payload_of(codeword) for codeword in run.data[dropped:] + run.parity]
        self.expect(len(payloads) == G + E and outer_check(payloads, G, E),
                    f"{where}: the payloads of the group (G {G}, E {E}) fail the outer code")
        self.checked_groups += 1
        cover("write_group", f"E{E}")

    def check_plain(self, run, count, where=""):
        self.expect(not run.closed and not run.parity and len(run.data) == count,
                    f"{where}: {len(run.data)} data and {len(run.parity)} parity codewords, expected {count} "
                    f"data codewords alone")

    def check_data(self):
        """The data codewords carry the good payloads in the order they were sent."""
        data = [payload_of(codeword) for codeword, users in self.codewords() if users and not users[0] & PARITY]
        sent = [getattr(item, "payload", None) or self.payload_bytes(item) for item in self.sent]
        self.expect(data == sent, f"{len(data)} data codewords, {len(sent)} good payloads sent, or their bytes "
                                  f"differ")

    @staticmethod
    def payload_bytes(item):
        words = [beat[0] for beat in item.beats]
        return b"".join(word.to_bytes(8, "little") for word in words)[:PAYLOAD_BYTES]

    async def groups_in_a_row(self, G, E, count):
        start = len(self.codewords())
        await self.set_group(G, E)
        await self.encode([self.good_payload() for _ in range(G * count)])
        await self.quiesce()
        runs = self.runs(start)
        self.expect(len(runs) == count + 1 and not runs[-1].data,
                    f"G {G} E {E}: {len(runs) - 1} groups and {len(runs[-1].data)} codewords after them, "
                    f"expected {count} groups")
        for number, run in enumerate(runs[:count]):
            self.check_run(run, G, E, where=f"G {G} E {E} group {number}")

    async def finish(self):
        self.check_data()
        await super().finish()


class WriteGroupSizes(WriteGroupTest):
    sizes = ()

    async def body(self):
        self.encoder.sink.ready_probability = 0.7
        start = cycle_now()
        for G, E in self.sizes:
            await self.groups_in_a_row(G, E, 3)
        self.expect(self.checked_groups == 3 * len(self.sizes), f"{self.checked_groups} groups checked")
        save_metrics(type(self).__name__, {"codewords": self.model.enc_checked,
                                           "cycles_per_codeword": (cycle_now() - start) / self.model.enc_checked})


@pyuvm.test()
class WriteGroups(WriteGroupSizes):
    """Three groups in a row with G = 1 and 8 and E = 1 and 2, against the model and the outer code."""

    sizes = ((1, 1), (1, 2), (8, 1), (8, 2))


@pyuvm.test()
class WriteGroupsLarge(WriteGroupSizes):
    """Three groups in a row with G = 62 and E = 1 and 2."""

    sizes = ((62, 1), (62, 2))


@pyuvm.test()
class WriteGroupHold(WriteGroupTest):
    """The next payload offered at once after the G-th, and paused half way, for G = 1 and 2 and E = 1 and 2."""

    async def body(self):
        self.encoder.sink.ready_probability = 1.0
        self.encoder.source.gap_probability = 0.0
        for G in (1, 2):
            for E in (1, 2):
                start = len(self.codewords())
                await self.set_group(G, E)

                # the next group's first payload waits at once behind the G-th
                first = [self.good_payload() for _ in range(G)]
                waiting = self.good_payload()
                await self.encode(first + [waiting])
                self.check_wait(waiting, start + G - 1, f"G {G} E {E}, next payload offered at once")

                # the payload after the second group is offered at once and pauses half way
                await self.encode([self.good_payload() for _ in range(G - 1)])
                head, tail = self.halves(250)
                await self.encode([head])
                self.check_wait(head, start + G + E + G - 1, f"G {G} E {E}, paused payload")
                await self.cycles(400)
                await self.encode([tail] + [self.good_payload() for _ in range(G - 1)])
                await self.quiesce()

                runs = self.runs(start)
                self.expect(len(runs) == 4, f"G {G} E {E}: {len(runs) - 1} groups, expected 3")
                for number, run in enumerate(runs[:3]):
                    self.check_run(run, G, E, where=f"G {G} E {E} group {number}")

    def check_wait(self, item, last_data, where):
        """The payload after the G-th is taken only once the G-th data codeword has left."""
        codewords = self.env.scoreboard.codewords
        if last_data >= len(codewords):
            self.expect(False, f"{where}: codeword {last_data} never left")
            return
        left = codewords[last_data][1]
        self.expect(item.first_cycle is not None and item.first_cycle > left,
                    f"{where}: the next payload's first beat was taken at cycle {item.first_cycle}, the G-th data "
                    f"codeword left at cycle {left}")


@pyuvm.test()
class WriteGroupLengthError(WriteGroupTest):
    """Payloads with a length error inside a group count for nothing."""

    async def body(self):
        self.encoder.sink.ready_probability = 0.8
        start = len(self.codewords())
        await self.set_group(3, 2)
        items = [self.good_payload(), self.payload(SHORT), self.good_payload(), self.payload(LONG),
                 self.good_payload()]
        await self.encode(items)
        await self.quiesce()
        item = await self.read(tlm.IRQ_STATUS)
        self.expect(item.rdata & tlm.IRQ_ENC_ERROR, "ENC_ERROR clear after a short and a long payload")
        await self.write(tlm.IRQ_STATUS, tlm.IRQ_ENC_ERROR)

        # a bad payload as the G-th, then the group completes with the next good one
        await self.set_group(2, 1)
        await self.encode([self.good_payload(), self.payload(SHORT)])
        await self.cycles(2000)
        self.expect(len(self.codewords()) == start + 6,
                    f"{len(self.codewords()) - start} codewords, expected 6 (a group of 3 + 2 and one data)")
        await self.encode([self.good_payload()])
        await self.quiesce()
        runs = self.runs(start)
        self.expect(len(runs) == 3, f"{len(runs) - 1} groups, expected 2")
        self.check_run(runs[0], 3, 2, where="G 3 E 2 with two bad payloads")
        self.check_run(runs[1], 2, 1, where="G 2 E 1 with a bad payload second")
        self.require(self.model.enc_errors == 3, f"{self.model.enc_errors} payloads seen as wrong by the model")


@pyuvm.test()
class WriteGroupRegister(WriteGroupTest):
    """ENC_GROUP written before and after the G-th payload, between two parity codewords, mid-payload, and clear."""

    async def body(self):
        self.encoder.sink.ready_probability = 0.8
        start = len(self.codewords())

        # before the G-th payload: the partial group leaves without parity
        await self.set_group(3, 1)
        await self.encode([self.good_payload(), self.good_payload()])
        await self.quiesce()
        await self.set_group(2, 2)
        await self.encode([self.good_payload(), self.good_payload()])
        await self.quiesce()
        cover("write_group", "write_before_last")

        # after the G-th payload, while its parity is pending: the parity follows, then the new settings
        await self.set_group(2, 1)
        await self.encode([self.good_payload(), self.good_payload()])
        await self.set_group(1, 2)
        await self.encode([self.good_payload()])
        await self.quiesce()
        cover("write_group", "write_after_last")

        # between two parity codewords
        self.encoder.sink.ready_probability = 1.0
        await self.set_group(1, 2)
        base = len(self.codewords())
        await self.encode([self.good_payload()])
        await self.wait_for(lambda: len(self.codewords()) >= base + 2)
        item = await self.set_group(2, 1)
        await self.quiesce()
        between = self.env.scoreboard.codewords
        self.require(len(between) >= base + 3 and between[base + 1][1] < item.cycle < between[base + 2][1],
                     f"the write at cycle {item.cycle} did not land between the two parity codewords")
        await self.encode([self.good_payload(), self.good_payload()])
        await self.quiesce()
        cover("write_group", "write_between_parity")

        # mid-payload: the payload being taken still belongs to the old settings
        self.encoder.sink.ready_probability = 0.8
        await self.set_group(2, 1)
        await self.encode([self.good_payload()])
        head, tail = self.halves(264)
        await self.encode([head])
        await self.set_group(3, 1)
        await self.encode([tail])
        await self.encode([self.good_payload() for _ in range(3)])
        await self.quiesce()

        # mid-payload before the G-th: the group is dropped after that payload
        await self.set_group(3, 2)
        await self.encode([self.good_payload()])
        head, tail = self.halves(100)
        await self.encode([head])
        await self.set_group(1, 1)
        await self.encode([tail])
        await self.encode([self.good_payload()])
        await self.quiesce()
        cover("write_group", "write_mid_payload")

        # ENABLE clear: ordinary codewords
        await self.set_group(5, 2, enable=False)
        await self.encode([self.good_payload(), self.good_payload()])
        await self.quiesce()
        item = await self.read(tlm.ENC_GROUP)
        self.expect(item.rdata == tlm.enc_group_word(5, 2, False), f"ENC_GROUP 0x{item.rdata:08X}")

        runs = self.runs(start)
        expected = [((2, 2, 2), "write before the G-th payload"), ((2, 1, 0), "write after the G-th payload"),
                    ((1, 2, 0), "the group after that write"), ((1, 2, 0), "write between two parity codewords"),
                    ((2, 1, 0), "the group after that write"), ((2, 1, 0), "write mid-payload, old group"),
                    ((3, 1, 0), "write mid-payload, new group"), ((1, 1, 2), "write mid-payload before the G-th")]
        self.expect(len(runs) == len(expected) + 1, f"{len(runs) - 1} groups, expected {len(expected)}")
        if len(runs) == len(expected) + 1:
            for run, ((G, E, dropped), where) in zip(runs, expected):
                self.check_run(run, G, E, dropped=dropped, where=where)
            self.check_plain(runs[-1], 2, where="ENABLE clear")


@pyuvm.test()
class WriteGroupReject(WriteGroupTest):
    """ENC_GROUP rejects G = 0, E = 0 or 3, and G + E > 64 with ENABLE set, and a group goes on across them."""

    async def body(self):
        self.encoder.sink.ready_probability = 0.8
        start = len(self.codewords())
        await self.set_group(2, 2)
        await self.encode([self.good_payload()])
        for G, E in REJECTED_GROUPS:
            await self.set_group(G, E, expect=False)
            item = await self.read(tlm.ENC_GROUP)
            self.expect(item.rdata == tlm.enc_group_word(2, 2), f"ENC_GROUP 0x{item.rdata:08X} after a rejected "
                                                                f"write of G {G} E {E}")
        await self.encode([self.good_payload()])
        await self.quiesce()

        # the largest groups are accepted, and with ENABLE clear any fields are, reading back their bits alone
        for G, E in ((62, 2), (63, 1), (1, 1)):
            await self.set_group(G, E)
        item = await self.write(tlm.ENC_GROUP, 0xFFFEFFFF)
        self.expect(not item.slverr, "ENC_GROUP with ENABLE clear and every other bit set rejected")
        item = await self.read(tlm.ENC_GROUP)
        self.expect(item.rdata == 0x100033F, f"ENC_GROUP 0x{item.rdata:08X} after a write of 0xFFFEFFFF")

        # CODE, bit 24, selects code B, so it is cleared before the code-A payload
        item = await self.write(tlm.ENC_GROUP, 0xFEFEFFFF)
        self.expect(not item.slverr, "ENC_GROUP with ENABLE and CODE clear and every other bit set rejected")
        item = await self.read(tlm.ENC_GROUP)
        self.expect(item.rdata == 0x33F, f"ENC_GROUP 0x{item.rdata:08X} after a write of 0xFEFEFFFF")
        await self.encode([self.good_payload()])
        await self.quiesce()
        runs = self.runs(start)
        self.expect(len(runs) == 2, f"{len(runs) - 1} groups, expected 1")
        self.check_run(runs[0], 2, 2, where="a group across rejected writes")
        self.check_plain(runs[-1], 1, where="ENABLE clear")


@pyuvm.test()
class WriteGroupReset(WriteGroupTest):
    """Reset during a parity codeword clears ENC_GROUP and drops the group."""

    async def body(self):
        self.encoder.sink.ready_probability = 0.3
        await self.set_group(1, 2)
        base = len(self.codewords())
        await self.encode([self.good_payload()])
        await self.wait_for(lambda: len(self.codewords()) >= base + 1, step=4)
        beats = self.encoder.output_monitor.beats
        await self.wait_for(lambda: self.encoder.output_monitor.beats >= beats + 20, step=2)
        await self.reset()
        self.require(self.encoder.output_monitor.dropped == 1,
                     f"{self.encoder.output_monitor.dropped} codewords cut by reset, expected the first parity")
        item = await self.read(tlm.ENC_GROUP)
        self.expect(item.rdata == 0, f"ENC_GROUP 0x{item.rdata:08X} after reset")
        self.encoder.sink.ready_probability = 0.8
        after = len(self.codewords())
        await self.encode([self.good_payload()])
        await self.quiesce()
        self.check_plain(self.runs(after)[-1], 1, where="after reset")
        cover("write_group", "reset")
