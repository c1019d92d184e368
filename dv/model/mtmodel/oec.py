import copy
from dataclasses import dataclass, field
from typing import Optional

import numpy as np

from .code import CODE_SEL_A, CODE_SEL_B, SIZES
from .crc import crc_bytes
from .outer import MAX_MEMBERS, check, power, scale, solve

CONTEXTS = 4

# Order-free windows of the interface's meeting table, in cycles. The encoder's has no
# number there, so a write within two edges of a payload's first beat may go either way.
OEC_MEET = 8
# a rebuild stays in progress this long after its packet's last beat, while the read path drains
OEC_DRAIN = 24
ENC_MEET = 2

RECOVERED = 5
RECOVERY_MISMATCH = 6

IRQ_MEMBER_DROP = 1 << 6
IRQ_GROUP_BROKEN = 1 << 7

CTX_BROKEN = 1 << 0
CTX_NOT_COLLECTED = 1 << 1
CTX_FROZEN = 1 << 2
CTX_COLLECTING = 1 << 3

ENC_TUSER_PARITY = 1
ENC_TUSER_LAST = 2

# outcomes of a GOOD member packet
COLLECTED = "collected"
NOT_OPEN = "not_open"
OUT_OF_RANGE = "out_of_range"
WRONG_CODE = "wrong_code"
DUPLICATE = "duplicate"
FROZEN = "frozen"
DETACHED = "detached"
BROKEN = "broken"
IGNORED = "ignored"


def group_fields_valid(G, E):
    return G >= 1 and E in (1, 2) and G + E <= MAX_MEMBERS


def payload_bytes(code=CODE_SEL_A):
    """Payload length of a code select: 4,220 bytes in code A, 4,124 in code B."""
    return SIZES["B" if code == CODE_SEL_B else "A"]["payload_bytes"]


def code_of_payload(payload):
    """The code select whose payload has this length."""
    for name, sizes in SIZES.items():
        if len(payload) == sizes["payload_bytes"]:
            return sizes["select"]
    raise ValueError(f"no code has a payload of {len(payload)} bytes")


class Sums:
    """The two sums A and B of a group over the members added so far, at the payload length of its code."""

    def __init__(self, code=CODE_SEL_A):
        self.code = code
        length = payload_bytes(code)
        self.a = np.zeros(length, dtype=np.uint8)
        self.b = np.zeros(length, dtype=np.uint8)

    def add(self, index, payload):
        data = np.frombuffer(bytes(payload), dtype=np.uint8)
        if data.size != self.a.size:
            raise ValueError(f"a payload of this group is {self.a.size} bytes, got {data.size}")
        self.a ^= data
        self.b ^= scale(power(index), data)

    def copy(self):
        other = Sums(self.code)
        other.a = self.a.copy()
        other.b = self.b.copy()
        return other


def parity(data_payloads, redundancy):
    """The parity payloads of a group of data payloads of one code, index G first."""
    count = len(data_payloads)
    if count < 1 or redundancy not in (1, 2) or count + redundancy > MAX_MEMBERS:
        raise ValueError(f"no group with G = {count} and E = {redundancy}")
    sums = Sums(code_of_payload(data_payloads[0]))
    for index, payload in enumerate(data_payloads):
        sums.add(index, payload)
    if redundancy == 1:
        return [sums.a.tobytes()]
    first, second = solve(sums, count, count + 1)
    return [first, second]


def decode_open(word):
    return {"group": word & 0x7FFF, "G": word >> 16 & 0x3F, "E": word >> 24 & 3, "context": word >> 28 & 3,
            "code": word >> 31 & 1}


def decode_rebuild(word):
    named = bool(word >> 31 & 1)
    return {"tag": word & 0xFF, "context": word >> 8 & 3, "a": word >> 16 & 0x3F,
            "b": (word >> 24 & 0x3F) if named else None}


def decode_enc_group(word):
    return {"G": word & 0x3F, "E": word >> 8 & 3, "enable": bool(word >> 16 & 1), "code": word >> 24 & 1}


@dataclass
class Rebuild:
    status: int
    payload: bytes
    code: int = CODE_SEL_A

    @property
    def dataword(self):
        return self.payload + crc_bytes(self.payload)


def rebuild_from(sums, E, a, b):
    """The rebuilt payload of index a and its status, from the sums of the known members."""
    payload, _ = solve(sums, a, b)
    status = RECOVERED
    if E == 2 and b is None and not check(sums, a):
        status = RECOVERY_MISMATCH
    return Rebuild(status, payload, getattr(sums, "code", CODE_SEL_A))


class Context:
    def __init__(self):
        self.open = False
        self.group = 0
        self.G = 0
        self.E = 0
        self.code = CODE_SEL_A
        self.bitmap = 0
        self.broken = False
        self.not_collected = False
        self.sums = Sums()
        self.collecting = None
        self.hi_latch = {0}
        # the state before the last packet end, visible for OEC_MEET cycles after it
        self.previous = None
        self.settle = -1

    @property
    def count(self):
        return bin(self.bitmap).count("1")

    def snapshot(self, cycle):
        """Keeps the current state as the one a read may still see until cycle + OEC_MEET."""
        previous = copy.copy(self)
        previous.previous = None
        previous.sums = self.sums
        self.previous = previous
        self.settle = cycle + OEC_MEET
        self.sums = self.sums.copy()

    def views(self, cycle):
        if self.previous is not None and cycle <= self.settle:
            return [self.previous, self]
        return [self]


@dataclass
class Pending:
    """A first beat of a GOOD member packet, decided OEC_MEET cycles later unless a rebuild forced it."""
    cycle: int
    tag: int
    group: int
    index: int
    forced: Optional[str] = None
    code: int = CODE_SEL_A


@dataclass
class Obligation:
    """A rejected rebuild that only a first beat up to the deadline can explain."""
    deadline: int
    context: int
    text: str


class World:
    """One state of the read path that is consistent with everything seen so far."""

    def __init__(self):
        self.contexts = [Context() for _ in range(CONTEXTS)]
        self.irq = 0
        self.collections = {}
        self.outcomes = {}
        self.pending = []
        self.obligations = []
        self.recent_opens = []
        self.rebuild = None

    def clone(self):
        other = copy.copy(self)
        other.contexts = []
        for context in self.contexts:
            twin = copy.copy(context)
            twin.sums = context.sums.copy()
            twin.hi_latch = set(context.hi_latch)
            if context.previous is not None:
                twin.previous = copy.copy(context.previous)
                twin.previous.sums = context.previous.sums.copy()
            other.contexts.append(twin)
        other.collections = dict(self.collections)
        other.outcomes = dict(self.outcomes)
        other.pending = [copy.copy(p) for p in self.pending]
        other.obligations = list(self.obligations)
        other.recent_opens = list(self.recent_opens)
        return other

    def context_of(self, group):
        for number, context in enumerate(self.contexts):
            if context.open and context.group == group:
                return number
        return None


@dataclass
class RebuildRun:
    tag: int
    context: int
    a: int
    b: Optional[int]
    accept_cycle: int
    first_offer: Optional[int] = None
    left_cycle: Optional[int] = None
    kill_cycle: Optional[int] = None


class OuterModel:
    """Contexts, collection and rebuild of the read path, as a set of possible states."""

    def __init__(self, error, members_waiting=lambda group: False):
        self.error = error
        # whether a member packet of a group may still have its first beat
        self.members_waiting = members_waiting
        self.reset(0)

    def reset(self, cycle):
        self.worlds = [World()]
        self.last_rebuild = None
        self.last_rejection = None
        self.cycle = cycle

    # worlds

    def keep(self, worlds, text):
        """Keeps the worlds that agree with an observation, or reports it and keeps the old ones."""
        if worlds:
            self.worlds = worlds[:32]
            return []
        return [self.error(text)]

    def advance(self, cycle):
        """Decides the collections whose meeting windows have passed."""
        self.cycle = max(self.cycle, cycle)
        found = []
        if not any(world.pending or world.obligations for world in self.worlds):
            return found
        survivors = []
        for world in self.worlds:
            for branch in self.settle(world, cycle):
                if all(cycle <= duty.deadline + OEC_MEET for duty in branch.obligations):
                    survivors.append(branch)
        if not survivors:
            duties = [duty.text for world in self.worlds for duty in world.obligations]
            return [self.error(f"cycle {cycle}: {duties[0] if duties else 'no consistent read-path state'}")]
        self.worlds = survivors[:32]
        return found

    def settle(self, world, cycle, everything=False):
        """Decides, in order, every first beat of a world whose window has passed."""
        open_branches = [world]
        done = []
        while open_branches:
            branch = open_branches.pop()
            ready = [p for p in branch.pending if everything or p.cycle + OEC_MEET < cycle]
            if not ready:
                done.append(branch)
                continue
            first = min(ready, key=lambda p: p.cycle)
            branch.pending = [p for p in branch.pending if p is not first]
            open_branches += self.decide(branch, first)
        return done

    def finish(self):
        found = []
        worlds = []
        for world in self.worlds:
            worlds += self.settle(world, self.cycle, everything=True)
        self.worlds = [w for w in worlds if not w.obligations] or worlds
        if all(w.obligations for w in worlds) and worlds:
            found.append(self.error(worlds[0].obligations[0].text))
        return found

    # collection

    def first_beat(self, cycle, tag, member, good, code=CODE_SEL_A):
        if not good:
            for world in self.worlds:
                world.outcomes[tag] = IGNORED
            return
        group, index = member
        for world in self.worlds:
            world.pending.append(Pending(cycle, tag, group, index, code=code))

    def drop(self, world, pending, reason, context=None, irq=True):
        world.outcomes[pending.tag] = reason
        if irq:
            world.irq |= IRQ_MEMBER_DROP
        if context is not None:
            world.contexts[context].not_collected = True

    def decide(self, world, pending):
        """Branches of the collection decision of one first beat."""
        if pending.forced is not None:
            return [self.apply_forced(world, pending)]
        base = world.clone()
        other = self.decide_now(base, pending)
        branches = [base] if other is None else [base, other]

        # an open of this group, or of the context that held it, within the window
        for opened, context, new_group, old_group in world.recent_opens:
            if abs(pending.cycle - opened) > OEC_MEET:
                continue
            if new_group == pending.group:
                # not collected, with or without the new context's NOT_COLLECTED
                for flagged in (None, context):
                    other = world.clone()
                    self.drop(other, pending, NOT_OPEN, flagged)
                    branches.append(other)
            elif old_group == pending.group:
                other = world.clone()
                other.outcomes[pending.tag] = DETACHED
                branches.append(other)
        return branches

    def apply_forced(self, world, pending):
        """A first beat that an accepted rebuild kept out of its context."""
        self.drop(world, pending, pending.forced, world.context_of(pending.group))
        return world

    def admit(self, world, pending, number):
        context = world.contexts[number]
        context.collecting = pending.tag
        world.collections[pending.tag] = (number, pending.index, pending.cycle)
        world.outcomes[pending.tag] = COLLECTED
        world.obligations = [duty for duty in world.obligations
                             if not (duty.context == number and pending.cycle <= duty.deadline)]

    def frozen_states(self, number, cycle):
        """Whether context number is frozen for a first beat at cycle, after the rebuild's acceptance."""
        run = self.last_rebuild
        # given the acceptance, a first beat that met the command was not collected
        if run is None or run.context != number or cycle < run.accept_cycle - OEC_MEET:
            return {False}
        if run.left_cycle is not None and cycle > run.left_cycle + OEC_MEET:
            return {False}
        if run.first_offer is None and run.kill_cycle is None and run.left_cycle is None:
            return {True}
        return {True, False}

    def decide_now(self, world, pending):
        """Decides one first beat on the world's state; returns the alternative world when that is free."""
        number = world.context_of(pending.group)
        if number is None:
            self.drop(world, pending, NOT_OPEN)
            return None
        context = world.contexts[number]
        if pending.index >= context.G + context.E:
            self.drop(world, pending, OUT_OF_RANGE, number)
            return None
        if pending.code != context.code:
            self.drop(world, pending, WRONG_CODE, number)
            return None
        if context.bitmap >> pending.index & 1 or self.index_collecting(world, number, pending):
            self.drop(world, pending, DUPLICATE, number)
            return None
        frozen = self.frozen_states(number, pending.cycle)
        other = None
        if len(frozen) == 2:
            other = world.clone()
            self.drop(other, pending, FROZEN, number)
        if True in frozen and len(frozen) == 1:
            self.drop(world, pending, FROZEN, number)
        else:
            self.admit(world, pending, number)
        return other

    @staticmethod
    def index_collecting(world, number, pending):
        for tag, (context, index, _) in world.collections.items():
            if context == number and index == pending.index and tag != pending.tag:
                return True
        return False

    def packet_end(self, cycle, tag, payload, cut):
        """The last beat of a member packet left; payload is its dataword less the CRC (4,220 or 4,124 bytes)."""
        worlds = []
        for world in self.worlds:
            for branch in self.settle_tag(world, tag):
                self.end_collection(branch, cycle, tag, payload, cut)
                worlds.append(branch)
        self.worlds = worlds[:32]

    def settle_tag(self, world, tag):
        branches = [world]
        pending = next((p for p in world.pending if p.tag == tag), None)
        if pending is None:
            return branches
        world.pending = [p for p in world.pending if p.tag != tag]
        return self.decide(world, pending)

    def end_collection(self, world, cycle, tag, payload, cut):
        entry = world.collections.pop(tag, None)
        if entry is None:
            return
        number, index, _ = entry
        context = world.contexts[number]
        if context.collecting != tag:
            return
        context.snapshot(cycle)
        context.collecting = None
        if cut:
            context.broken = True
            world.irq |= IRQ_GROUP_BROKEN
            world.outcomes[tag] = BROKEN
            return
        context.sums.add(index, payload)
        context.bitmap |= 1 << index

    # commands

    def open_reasons(self, world, fields, decision):
        reasons = set()
        run = self.last_rebuild
        for busy in self.in_progress(decision):
            if busy and run.context == fields["context"]:
                reasons.add("rebuild in progress")
            elif not group_fields_valid(fields["G"], fields["E"]):
                reasons.add("G, E")
            elif any(number != fields["context"] and context.open and context.group == fields["group"]
                     for number, context in enumerate(world.contexts)):
                reasons.add("same group open elsewhere")
            else:
                reasons.add(None)
        return reasons

    def open_outcomes(self, word, cycle=None):
        fields = decode_open(word)
        decision = self.cycle if cycle is None else cycle - 1
        return {reason is None for world in self.worlds for reason in self.open_reasons(world, fields, decision)}

    def open(self, cycle, word, slverr):
        fields = decode_open(word)
        worlds = []
        seen = set()
        for world in self.worlds:
            reasons = self.open_reasons(world, fields, cycle - 1)
            seen |= reasons
            if slverr and reasons - {None}:
                worlds.append(world)
            elif not slverr and None in reasons:
                self.apply_open(world, cycle, fields)
                worlds.append(world)
        self.last_rejection = next(iter(seen - {None}), None) if slverr else None
        expected = "accepted" if None in seen else f"rejected ({', '.join(sorted(r for r in seen if r))})"
        return self.keep(worlds, f"cycle {cycle}: OEC_OPEN 0x{word:08X} {'rejected' if slverr else 'accepted'}, "
                                 f"expected {expected}")

    def apply_open(self, world, cycle, fields):
        number = fields["context"]
        old = world.contexts[number]
        old_group = old.group if old.open else None
        if old.collecting is not None:
            world.collections.pop(old.collecting, None)
            world.outcomes[old.collecting] = DETACHED
        context = Context()
        context.open = True
        context.group = fields["group"]
        context.G = fields["G"]
        context.E = fields["E"]
        context.code = fields.get("code", CODE_SEL_A)
        context.sums = Sums(context.code)
        context.hi_latch = old.hi_latch
        world.contexts[number] = context
        world.recent_opens = [entry for entry in world.recent_opens if cycle - entry[0] <= 4 * OEC_MEET]
        world.recent_opens.append((cycle, number, fields["group"], old_group))
        return world

    def rebuild_reason(self, view, fields, busy, tag_used):
        a, b = fields["a"], fields["b"]
        if not view.open:
            return "context open"
        if view.broken:
            return "not broken"
        if busy:
            return "rebuild in progress"
        if view.collecting is not None:
            return "collecting"
        if a >= view.G:
            return "a < G"
        if view.bitmap >> a & 1:
            return "a in bitmap"
        if b is not None:
            if b == a:
                return "b differs"
            if b >= view.G + view.E:
                return "b < G + E"
            if view.bitmap >> b & 1:
                return "b in bitmap"
            if view.E != 2:
                return "E = 2"
            if view.count != view.G + view.E - 2:
                return "count"
        elif view.count != view.G + view.E - 1:
            return "count"
        if tag_used:
            return "tag in use"
        return None

    def in_progress(self, decision):
        """Whether a rebuild counts as in progress for a command decided at decision."""
        run = self.last_rebuild
        if run is None or decision < run.accept_cycle:
            return {False}
        if run.left_cycle is None:
            return {True}
        return {True, False} if decision <= run.left_cycle + OEC_DRAIN else {False}

    def reasons(self, views, fields, decision, tag_in_use):
        tag_states = {True, False} if tag_in_use is None else {bool(tag_in_use)}
        return [self.rebuild_reason(view, fields, busy, tag_used) for view in views
                for busy in self.in_progress(decision) for tag_used in tag_states]

    def rebuild_branches(self, world, cycle, fields, tag_in_use):
        """(accepted, reason, world) for every outcome this world allows."""
        number = fields["context"]
        decision = cycle - 1
        context = world.contexts[number]
        reasons = self.reasons(context.views(decision), fields, decision, tag_in_use)
        branches = []

        if None in reasons:
            accept = world.clone()
            for pending in accept.pending:
                if pending.forced is None and accept.context_of(pending.group) == number:
                    pending.forced = self.frozen_outcome(accept, pending, number)
            branches.append((True, None, accept))

        # a collection whose first beat met the command may give way to it
        if context.collecting is not None:
            tag = context.collecting
            first = world.collections[tag][2]
            if decision - first <= OEC_MEET:
                other = world.clone()
                del other.collections[tag]
                other.contexts[number].collecting = None
                if None in self.reasons([other.contexts[number]], fields, decision, tag_in_use):
                    self.drop(other, Pending(first, tag, 0, 0), FROZEN, number)
                    branches.append((True, None, other))

        rejections = [reason for reason in reasons if reason is not None]
        if rejections:
            branches.append((False, rejections[0], world.clone()))
        elif context.open and (self.members_waiting(context.group)
                               or any(world.context_of(p.group) == number for p in world.pending)):
            # the design may have seen a first beat up to OEC_MEET cycles later as collecting
            reject = world.clone()
            reject.obligations.append(Obligation(decision + OEC_MEET, number,
                                                 f"OEC_REBUILD at cycle {cycle} was rejected, but context {number} "
                                                 f"met every rule and no member packet was collected into it "
                                                 f"within {OEC_MEET} cycles"))
            branches.append((False, "collecting", reject))
        return branches

    def frozen_outcome(self, world, pending, number):
        context = world.contexts[number]
        if pending.index >= context.G + context.E:
            return OUT_OF_RANGE
        if context.bitmap >> pending.index & 1:
            return DUPLICATE
        return FROZEN

    def rebuild_outcomes(self, word, cycle, tag_in_use):
        fields = decode_rebuild(word)
        return {accepted for world in self.worlds
                for accepted, _, _ in self.rebuild_branches(world, cycle, fields, tag_in_use)}

    def command_rebuild(self, cycle, word, slverr, tag_in_use):
        """Checks one OEC_REBUILD; returns (errors, accepted fields or None)."""
        fields = decode_rebuild(word)
        worlds = []
        reasons = set()
        allowed = set()
        for world in self.worlds:
            for accepted, reason, branch in self.rebuild_branches(world, cycle, fields, tag_in_use):
                allowed.add(accepted)
                if accepted == (not slverr):
                    worlds.append(branch)
                    reasons.add(reason)
        self.last_rejection = next(iter(reasons - {None}), None) if slverr else None
        found = self.keep(worlds, f"cycle {cycle}: OEC_REBUILD 0x{word:08X} {'rejected' if slverr else 'accepted'}, "
                                  f"expected {'accepted' if True in allowed else 'rejected'}"
                                  f"{self.explain(fields, cycle, tag_in_use) if slverr else ''}")
        if slverr:
            return found, None
        number = fields["context"]
        for world in self.worlds:
            context = world.contexts[number]
            world.rebuild = rebuild_from(context.sums, context.E, fields["a"], fields["b"])
        self.last_rebuild = RebuildRun(fields["tag"], number, fields["a"], fields["b"], cycle)
        return found, fields

    def explain(self, fields, cycle, tag_in_use):
        world = self.worlds[0]
        view = world.contexts[fields["context"]].views(cycle - 1)[-1]
        reason = self.reasons([view], fields, cycle - 1, tag_in_use)[0]
        return f", the model's context {fields['context']}: bitmap 0x{view.bitmap:016X} G {view.G} E {view.E} " \
               f"open {int(view.open)} broken {int(view.broken)} ({reason or 'every rule met'})"

    def predict_rebuild(self, number, a, b=None):
        world = self.worlds[0]
        context = world.contexts[number]
        return rebuild_from(context.sums, context.E, a, b)

    def rebuild_results(self):
        results = []
        for world in self.worlds:
            if world.rebuild is not None and world.rebuild not in results:
                results.append(world.rebuild)
        return results

    def keep_rebuild(self, result):
        self.worlds = [world for world in self.worlds if world.rebuild == result] or self.worlds

    @property
    def rebuild(self):
        """The rebuild in progress, up to its packet's last beat, or None."""
        run = self.last_rebuild
        return run if run is not None and run.left_cycle is None else None

    def rebuild_offered(self, cycle):
        if self.rebuild is not None and self.rebuild.first_offer is None:
            self.rebuild.first_offer = cycle

    def rebuild_left(self, cycle):
        if self.rebuild is not None:
            self.rebuild.left_cycle = cycle

    def kill(self, cycle):
        if self.rebuild is not None and self.rebuild.kill_cycle is None:
            self.rebuild.kill_cycle = cycle

    # registers

    def irq_allowed(self):
        values = set()
        for world in self.worlds:
            values.add(world.irq)
            if world.pending:
                values.add(world.irq | IRQ_MEMBER_DROP)
        return values

    def irq_clear(self, mask):
        for world in self.worlds:
            world.irq &= ~mask

    def irq_seen(self, bits):
        self.worlds = [world for world in self.worlds if world.irq == bits or world.pending] or self.worlds

    def frozen_allowed(self, number, decision):
        run = self.last_rebuild
        if run is None or run.context != number or decision < run.accept_cycle:
            return {0}
        if run.left_cycle is not None and decision > run.left_cycle + OEC_MEET:
            return {0}
        if run.first_offer is None and run.kill_cycle is None and run.left_cycle is None:
            return {1}
        return {0, 1}

    def context_values(self, world, number, decision):
        """(status, flags, bitmap) triples a read decided at decision may return."""
        context = world.contexts[number]
        waiting = any(world.context_of(p.group) == number for p in world.pending)
        values = []
        for view in context.views(decision):
            status = 0
            if view.open:
                status = view.group | 1 << 15 | view.G << 16 | view.E << 22 | view.count << 24 | view.code << 31
            flags = int(view.broken) * CTX_BROKEN | int(view.not_collected) * CTX_NOT_COLLECTED
            flag_options = {flags, flags | CTX_NOT_COLLECTED} if waiting else {flags}
            collecting = {0}
            if view.collecting is not None:
                first = world.collections[view.collecting][2] if view.collecting in world.collections else decision
                collecting = {0, 1} if decision - first <= OEC_MEET else {1}
            if waiting:
                collecting = {0, 1}
            for value in flag_options:
                for frozen in self.frozen_allowed(number, decision):
                    for busy in collecting:
                        values.append((status, value | frozen * CTX_FROZEN | busy * CTX_COLLECTING, view.bitmap))
        return values

    def register_allowed(self, offset, decision):
        """Values a read of OEC_STATUS (offset None) or of a context register may return."""
        allowed = set()
        if offset is None:
            run = self.last_rebuild
            busy = {0}
            if run is not None and decision >= run.accept_cycle:
                if run.left_cycle is None:
                    busy = {1}
                elif decision <= run.left_cycle + OEC_DRAIN:
                    busy = {0, 1}
            for value in busy:
                if value:
                    allowed.add(1 | run.context << 4 | run.tag << 8)
                else:
                    allowed.add(0)
                    if run is not None:
                        allowed.add(run.context << 4 | run.tag << 8)
            return allowed
        number, register = offset
        for world in self.worlds:
            for status, flags, bitmap in self.context_values(world, number, decision):
                if register == 0:
                    allowed.add(status)
                elif register == 1:
                    allowed.add(flags)
                elif register == 2:
                    allowed.add(bitmap & 0xFFFFFFFF)
                else:
                    allowed |= world.contexts[number].hi_latch
        return allowed

    def context_read(self, number, register, decision, rdata):
        """Keeps the worlds a context read agrees with, and latches the high half on a low read."""
        worlds = []
        for world in self.worlds:
            values = self.context_values(world, number, decision)
            if register == 0:
                ok = any(status == rdata for status, _, _ in values)
            elif register == 1:
                ok = any(flags == rdata for _, flags, _ in values)
            elif register == 2:
                ok = any(bitmap & 0xFFFFFFFF == rdata for _, _, bitmap in values)
                if ok:
                    world.contexts[number].hi_latch = {bitmap >> 32 for _, _, bitmap in values
                                                      if bitmap & 0xFFFFFFFF == rdata}
            else:
                ok = rdata in world.contexts[number].hi_latch
            if ok:
                worlds.append(world)
        return worlds

    # views for tests

    def member_outcome(self, tag):
        return {world.outcomes.get(tag) for world in self.worlds}

    def context(self, number):
        states = {(c.open, c.group, c.G, c.E, c.bitmap, c.broken, c.not_collected, c.code)
                  for c in (world.contexts[number] for world in self.worlds)}
        if len(states) != 1:
            raise ValueError(f"context {number} is still one of {len(states)} states")
        open_, group, G, E, bitmap, broken, not_collected, code = states.pop()
        return ContextView(open_, group, G, E, bitmap, bin(bitmap).count("1"), broken, not_collected, code)


@dataclass
class ContextView:
    open: bool
    group: int
    G: int
    E: int
    bitmap: int
    count: int
    broken: bool
    not_collected: bool
    code: int = CODE_SEL_A


@dataclass
class EncoderWorld:
    G: int = 0
    E: int = 0
    enable: bool = False
    code: int = CODE_SEL_A
    count: int = 0
    data: list = field(default_factory=list)
    pending: Optional[dict] = None
    expected: list = field(default_factory=list)
    queued: int = 0
    hold_until: int = 0
    before_write: Optional["EncoderWorld"] = None
    write_cycle: Optional[int] = None

    def clone(self):
        other = copy.copy(self)
        other.data = list(self.data)
        other.expected = list(self.expected)
        other.before_write = None
        return other


class WriteGroups:
    """The encoder's group mode: which codewords leave, with which sideband, as possible states."""

    def __init__(self, encode, error):
        self.encode = encode
        self.error = error
        self.cache = {}
        self.reset(0)

    def reset(self, cycle):
        self.worlds = [EncoderWorld()]
        self.register = 0
        self.left = 0
        self.first_cycle = None
        self.groups = []

    def codeword(self, payload):
        if payload not in self.cache:
            if len(self.cache) > 256:
                self.cache.clear()
            self.cache[payload] = self.encode(payload)
        return self.cache[payload]

    def write_outcomes(self, word):
        fields = decode_enc_group(word)
        return {not (fields["enable"] and not group_fields_valid(fields["G"], fields["E"]))}

    def write(self, cycle, word, slverr):
        fields = decode_enc_group(word)
        accepted = self.write_outcomes(word).pop()
        found = []
        if bool(slverr) == accepted:
            found.append(self.error(f"cycle {cycle}: ENC_GROUP write 0x{word:08X} "
                                    f"{'rejected' if slverr else 'accepted'}, expected "
                                    f"{'accepted' if accepted else 'rejected'}"))
        if slverr:
            return found
        self.register = word & 0x101033F
        worlds = []
        for world in self.worlds:
            if self.first_cycle is not None:
                # a payload is partly taken, so the write waits for its TLAST, unless it met the first beat
                if cycle - self.first_cycle <= ENC_MEET:
                    early = world.clone()
                    self.apply(early, fields)
                    worlds.append(early)
                world.pending = fields
                world.before_write = None
                worlds.append(world)
            else:
                before = world.clone()
                before.pending = fields
                self.apply(world, fields)
                world.before_write = before
                world.write_cycle = cycle
                worlds.append(world)
        self.worlds = worlds[:16]
        return found

    @staticmethod
    def apply(world, fields):
        world.G, world.E, world.enable = fields["G"], fields["E"], fields["enable"]
        world.code = fields.get("code", CODE_SEL_A)
        world.count = 0
        world.data = []
        world.pending = None

    def first_beat(self, cycle):
        """The first beat of a payload; a write just before it may instead wait for its TLAST."""
        self.first_cycle = cycle
        worlds = []
        for world in self.worlds:
            worlds.append(world)
            if world.before_write is not None and cycle - world.write_cycle <= ENC_MEET:
                worlds.append(world.before_write)
            world.before_write = None
        self.worlds = worlds[:16]

    def payload_end(self, cycle, payload, good):
        """TLAST of a payload; good is False for one with a length error."""
        self.first_cycle = None
        for world in self.worlds:
            world.before_write = None
            if good:
                self.take(world, payload)
            if world.pending is not None:
                self.apply(world, world.pending)

    def take(self, world, payload):
        world.expected.append((self.codeword(payload), 0))
        world.queued += 1
        if not world.enable:
            return
        world.data.append(payload)
        world.count += 1
        if world.count < world.G:
            return
        world.hold_until = world.queued
        parities = parity(world.data, world.E)
        for number, parity_payload in enumerate(parities):
            last = number == len(parities) - 1
            user = ENC_TUSER_PARITY | (ENC_TUSER_LAST if last else 0)
            world.expected.append((self.codeword(parity_payload), user))
            world.queued += 1
        if world is self.worlds[0]:
            self.groups.append((world.G, world.E, world.data + parities))
        world.count = 0
        world.data = []

    def input_beat(self, cycle):
        """An input beat is an error in every world that holds the input for its parity."""
        held = [world for world in self.worlds if self.left < world.hold_until]
        if held and len(held) == len(self.worlds):
            return [self.error(f"cycle {cycle}: encoder input beat accepted while the parity of a group is "
                               f"pending ({self.left} codewords left, the G-th data codeword is number "
                               f"{held[0].hold_until})")]
        self.worlds = [world for world in self.worlds if world not in held] or self.worlds
        return []

    def expected(self):
        return self.worlds[0].expected

    def codeword_left(self, data, user):
        """Keeps the worlds whose next codeword is this one; returns (expected data, expected user) or None."""
        matching = [world for world in self.worlds if world.expected and world.expected[0] == (data, user)]
        first = self.worlds[0].expected[0] if self.worlds[0].expected else None
        if matching:
            self.worlds = matching
            first = matching[0].expected[0]
        for world in self.worlds:
            if world.expected:
                world.expected.pop(0)
        self.left += 1
        return first, bool(matching)

    def idle(self):
        return not self.worlds[0].expected
