# ----------------------------------------------------------------------------
# test_prior_pairing_faults.py: prior pairing with injected faults
# ----------------------------------------------------------------------------
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import make_case, top  # noqa: E402

CASES = make_case.load_cases()
OK, PRIOR = top.OK, top.PRIOR

# ----------------------------------------------------------------------------
# Constants of the pairing (Interface Specification, section 5.4)
# ----------------------------------------------------------------------------
LATE_ENTRIES = 4
OWED_LIMIT = 65535

# traffic of the random runs
CONTEXTS = 4
TONE_RANGE = 64
PRIOR_VECTORS = (20, 36)
CLEAR_CHANCE = 0.25
TAG_MODES = ("two", "three", "four", "distinct")
DATA_MODES = ("per_vector", "per_tag")
FAULTS = ("lost", "repeat", "wrong", "extra")

# seeds of the runs
AGREEMENT_SEED = "pairing_fault_alder"
STALL_SEED = "pairing_fault_birch"
RECOVERY_SEEDS = {
    "lost": "pairing_fault_cedar",
    "repeat": "pairing_fault_hazel",
    "wrong": "pairing_fault_larch",
    "extra": "pairing_fault_maple",
}
AGREEMENT_RUNS = 600
STALL_RUNS = 200
RECOVERY_RUNS = 500
STALL_AFTER_RECOVERY_SEED = "pairing_fault_rowan"
STALL_AFTER_RECOVERY_RUNS = 400

# faults one after another
SERIES_SEED = "pairing_fault_spruce"
SERIES_RUNS = 3000
SPACED_SEED = "pairing_fault_willow"
SPACED_RUNS = 2000
SERIES_TAG_MODES = ("two", "three", "four", "rotating", "distinct")
SERIES_VECTORS = 56
SERIES_FAULTS = (2, 4)
SERIES_GAPS = (0, 0, 0, 0, 1, 2, 3, 5, 8)
SERIES_TAIL = 10
SERIES_BREAK_CHANCE = 0.3
FAULT_SPACING = 4
PACKET_ORDERS = ((0, 1, 2), (1, 2, 0), (2, 0, 1))

# two beats for no vector in a row
TWO_BEATS_SEED = "pairing_fault_poplar"
TWO_BEATS_RUNS = 1600
TWO_BEATS_TAG_MODES = ("two", "three", "four", "distinct")

# full-flow cases
HOLD_LIMIT = 500
CASE_VECTORS = 80
ROTATING_VECTORS = 81


# ----------------------------------------------------------------------------
# Reference pairing
# ----------------------------------------------------------------------------
@dataclass(eq=False)
class Beat:
    tag: tuple
    data: int
    owner: object = None


@dataclass
class Outcome:
    kind: str
    drops: int = 0
    taken: Beat = None
    late: list = None

    @property
    def status(self):
        return OK if self.kind in ("-", "T") else PRIOR

    def line(self):
        return self.kind if self.kind == "-" else f"{self.kind} {self.drops}"


class Reference:
    """Pairing of the prior stream at transaction level, every late beat dropped before the next vector."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.fifo = []
        self.last_accepted = None
        self.refused = False
        self.refuser = None
        self.late = []
        self.owed = 0
        self.owner = None
        self.vectors = 0

    def accept(self, beat):
        repeat = self.last_accepted == (beat.tag, beat.data)
        self.last_accepted = (beat.tag, beat.data)
        self.fifo.append((beat, repeat))

    # list entries ``(tag, firm, vector)``, oldest first, each with the
    # number of the vector that joined
    @property
    def entries(self):
        return [(tag, firm) for tag, firm, _ in self.late]

    def firm(self, tag):
        return (tag, True) in self.entries

    def oldest_weak(self, tag):
        return self.entries[:1] == [(tag, False)]

    def join(self, tag, expiry=False, firm=True):
        if len(self.late) == LATE_ENTRIES:
            _, pushed_firm, _ = self.late.pop(0)
            if expiry and pushed_firm:
                self.owed = min(OWED_LIMIT, self.owed + 1)
        self.late.append((tag, firm, self.vectors))

    def mark(self, firm):
        self.late = [(entry, firm, vector) for entry, _, vector in self.late]

    def remove_weak(self):
        self.late = [entry for entry in self.late if entry[1]]

    def head_late(self):
        return bool(self.fifo) and (self.owed > 0 or self.firm(self.fifo[0][0].tag))

    def settle(self):
        """Drop every late beat at the head."""
        while self.head_late():
            beat, _ = self.fifo.pop(0)
            self.refused = False
            if self.owner is not None:
                self.owner.drops += 1
            if self.owed:
                self.owed -= 1
                continue
            oldest = self.entries.index((beat.tag, True))
            del self.late[: oldest + 1]

    def vector(self, tag, prior, expire=False):
        """Outcome of a vector at the head of the vector stream, or None while it waits."""
        if not prior:
            return Outcome("-")
        self.settle()
        if not self.fifo:
            if not expire:
                return None
            self.join(tag, expiry=True)
            return self.own(Outcome("N"))

        beat, repeat = self.fifo[0]
        equals_oldest_weak = self.oldest_weak(beat.tag)
        suspect = repeat or equals_oldest_weak
        matches = beat.tag == tag

        # refusal
        if not (matches or suspect or self.refused):
            self.refused = True
            self.refuser = self.vectors
            self.remove_weak()
            self.join(tag)
            return self.own(Outcome("K"))

        # consumption, by the list bullets in their order
        self.fifo.pop(0)
        if equals_oldest_weak:
            del self.late[0]
            self.mark(firm=not matches)
            self.join(tag, firm=not matches)
        elif matches and self.refused:
            self.late = [(entry, False, vector) for entry, _, vector in self.late if vector == self.refuser]
            self.join(tag)
        elif matches:
            self.late = []
        else:
            self.remove_weak()
            self.join(tag)
        self.refused = False
        return self.own(Outcome("T", taken=beat) if matches else Outcome("M"))

    def own(self, outcome):
        # every weak entry is older than every firm entry
        firm = [firm for _, firm in self.entries]
        assert firm == sorted(firm)
        outcome.late = self.entries
        self.owner = outcome
        self.vectors += 1
        return outcome


# ----------------------------------------------------------------------------
# Traffic
# ----------------------------------------------------------------------------
@dataclass(eq=False)
class Fault:
    kind: str
    v: int
    beat: Beat = None
    before: Beat = None
    after: Beat = None

    @property
    def extra_tag(self):
        return self.beat.tag if self.kind == "extra" else None


@dataclass
class Traffic:
    vectors: list
    beats: list
    own: list
    faults: list
    stall: tuple = None
    gens: list = field(default_factory=lambda: [0] * CONTEXTS)

    def prior_tags(self):
        return [tag for tag, prior in self.vectors if prior]


def draw_tag_sequence(rng, count, mode, gens):
    def fresh():
        ctx = rng.randrange(CONTEXTS)
        return ctx, rng.randrange(TONE_RANGE), gens[ctx]

    if mode == "distinct":
        tags = []
        while len(tags) < count:
            tag = fresh()
            if tag not in tags:
                tags.append(tag)
        return tags
    size = {"two": 2, "three": 3, "four": 4, "rotating": 3}[mode]
    pool = []
    while len(pool) < size:
        tag = fresh()
        if tag not in pool:
            pool.append(tag)
    if mode == "rotating":
        # packets of three in the orders 0 1 2, 1 2 0 and 2 0 1 by turns
        phase = rng.randrange(9)
        return [pool[PACKET_ORDERS[(i // 3) % 3][i % 3]] for i in range(phase, phase + count)]
    tags = [rng.choice(pool)]
    while len(tags) < count:
        tags.append(rng.choice([tag for tag in pool if tag != tags[-1]]))
    return tags


def wrong_tag(rng, tags, index, gens):
    ctx, tone, gen = tags[index]
    choices = [(ctx, tone, (gen + rng.randrange(1, 4)) & 3), (ctx, (tone + 1) % TONE_RANGE, gen),
               ((ctx + 1) % CONTEXTS, tone, gens[(ctx + 1) % CONTEXTS])]
    choices += [tags[j] for j in (index - 1, index + 1, index + 2) if 0 <= j < len(tags)]
    choices += list(dict.fromkeys(tags))
    return rng.choice([tag for tag in choices if tag != tags[index]])


class Stream:
    """Beats of the PRIOR vectors of ``tags`` and the tags of the PRIOR-clear vectors in front of them."""

    def __init__(self, rng, tags, gens, data_mode):
        self.rng = rng
        self.tags = tags
        self.gens = gens
        self.data_mode = data_mode
        self.by_tag = {}
        self.used = set()
        self.own = [Beat(tag, self.data_of(tag), index) for index, tag in enumerate(tags)]
        self.beats = list(self.own)
        self.owners = list(self.own)
        self.clear = {}

    def fresh_data(self):
        while True:
            data = self.rng.getrandbits(48)
            if data not in self.used:
                self.used.add(data)
                return data

    def data_of(self, tag):
        if self.data_mode == "per_tag":
            if tag not in self.by_tag:
                self.by_tag[tag] = self.fresh_data()
            return self.by_tag[tag]
        return self.fresh_data()

    def position(self, beat):
        return next(i for i, sent in enumerate(self.beats) if sent is beat)

    def inject(self, kind, at, tag=None):
        """One fault on PRIOR vector ``at``: its beat lost, sent twice, sent with ``tag``, or
        an extra beat of ``tag`` for a PRIOR-clear vector in front of it."""
        own = self.own
        if kind == "lost":
            index = self.position(own[at])
            del self.beats[index]
            self.owners[at] = None
            return Fault(kind, at, before=self.beats[index - 1] if index else None,
                         after=self.beats[index] if index < len(self.beats) else None)
        if kind == "repeat":
            copy = Beat(own[at].tag, own[at].data, ("copy", at))
            self.beats.insert(self.position(own[at]) + 1, copy)
            return Fault(kind, at + 1, copy, before=own[at])
        if kind == "wrong":
            index = self.position(own[at])
            wrong = Beat(tag, own[at].data, ("wrong", at))
            self.beats[index] = wrong
            self.owners[at] = None
            return Fault(kind, at, wrong)
        index = self.position(own[at])
        extra = Beat(tag, self.data_of(tag), ("extra", at))
        self.beats.insert(index, extra)
        self.clear[at] = tag
        return Fault(kind, at, extra, before=self.beats[index - 1] if index else None)

    def traffic(self, faults, clear_chance=CLEAR_CHANCE):
        """Vectors with PRIOR-clear ones between them, each extra beat's in front of its v."""
        vectors = []
        for index, tag in enumerate(self.tags):
            if index in self.clear:
                vectors.append((self.clear[index], False))
            elif index and clear_chance and self.rng.random() < clear_chance:
                clear = self.rng.choice(self.tags + [None])
                if clear is None:
                    ctx = self.rng.randrange(CONTEXTS)
                    clear = ctx, self.rng.randrange(TONE_RANGE), self.gens[ctx]
                vectors.append((clear, False))
            vectors.append((tag, True))
        return Traffic(vectors, self.beats, self.owners, faults, gens=self.gens)


def draw_traffic(rng, fault, tag_mode, data_mode):
    """One run of PRIOR vectors, PRIOR-clear vectors between them and exactly one fault."""
    gens = [rng.randrange(4) for _ in range(CONTEXTS)]
    count = rng.randint(*PRIOR_VECTORS)
    tags = draw_tag_sequence(rng, count, tag_mode, gens)
    assert all(a != b for a, b in zip(tags, tags[1:]))
    stream = Stream(rng, tags, gens, data_mode)
    at = rng.randrange(1, count - 10)
    tag = None
    if fault == "wrong":
        tag = wrong_tag(rng, tags, at, gens)
    elif fault == "extra":
        neighbours = [tags[j] for j in range(at - 2, at + 3) if 0 <= j < count]
        tag = rng.choice(neighbours + [wrong_tag(rng, tags, at, gens)])
    return stream.traffic([stream.inject(fault, at, tag)])


def draw_runs(seed, count, faults=FAULTS):
    rng = random.Random(seed)
    runs = []
    for index in range(count):
        fault = faults[index % len(faults)]
        runs.append(draw_traffic(rng, fault, rng.choice(TAG_MODES), rng.choice(DATA_MODES)))
    return runs


# ----------------------------------------------------------------------------
# Both pairings of one traffic
# ----------------------------------------------------------------------------
def reference_run(traffic, expire=True):
    """Outcome of every vector, or None when a vector waits for good."""
    reference = Reference()
    outcomes = []
    sent = 0

    def offer():
        nonlocal sent
        while sent < len(traffic.beats) and (traffic.stall is None or sent < traffic.stall[0]
                                             or len(outcomes) >= traffic.stall[1]):
            reference.accept(traffic.beats[sent])
            sent += 1

    for tag, prior in traffic.vectors:
        offer()
        outcome = reference.vector(tag, prior, expire)
        if outcome is None:
            return None
        outcomes.append(outcome)
    offer()
    reference.settle()
    return outcomes


def model_run(traffic, expire=True):
    """Pairing lines and records of the transaction model, or None when a vector waits for good."""
    model = top.Model()
    for ctx, context in enumerate(model.contexts):
        context.state = top.READY
        context.gen = traffic.gens[ctx]
    sent = 0

    def offer():
        nonlocal sent
        while sent < len(traffic.beats) and (traffic.stall is None or sent < traffic.stall[0]
                                             or len(model.pairing) >= traffic.stall[1]):
            beat = traffic.beats[sent]
            if not model.prior_beat(top.make_tuser(*beat.tag), 0, beat.data):
                return
            sent += 1

    for tag, prior in traffic.vectors:
        offer()
        tuser = top.make_tuser(*tag, prior)
        if model.vec_decision(tuser) != "held":
            model.admit(tuser, 0, 0, OK)
        elif expire:
            model.admit(tuser, 0, 0, OK, beat=False)
        else:
            return None
    offer()
    lines = [make_case.pairing_line(entry) for entry in model.pairing]
    return lines, model.records


def record_data(record):
    return None if record.prior is None else top.prior_word(record.prior, top.DEFAULT)


def short(result):
    """Pairing line, status and the low 16 bits of the taken beat's data."""
    line, status, data = result
    return line, status, None if data is None else f"{data & 0xFFFF:04x}"


def differences(traffic, outcomes, lines, records):
    """Vectors on which the reference and the model differ, as readable lines."""
    found = []
    if len(lines) != len(outcomes) or len(records) != len(outcomes):
        return [f"{len(outcomes)} vectors, model gives {len(lines)} lines and {len(records)} records"]
    for index, (outcome, line, record) in enumerate(zip(outcomes, lines, records)):
        want_data = outcome.taken.data if outcome.taken is not None else None
        got = (line, record.status, record_data(record))
        want = (outcome.line(), outcome.status, want_data)
        if got != want:
            found.append(f"vector {index} {traffic.vectors[index]}: reference {short(want)}, model {short(got)}")
    return found


def describe(traffic):
    """Traffic as a short listing of PRIOR tags, PRIOR-clear tags and beats."""
    names = {}
    for tag in traffic.prior_tags():
        names.setdefault(tag, chr(ord("A") + len(names)) if len(names) < 26 else str(tag))

    def name(tag):
        return names.get(tag, str(tag))

    vectors = " ".join(name(tag) if prior else f"({name(tag)})" for tag, prior in traffic.vectors)
    beats = " ".join(f"{name(beat.tag)}:{beat.data & 0xFFF:03x}" for beat in traffic.beats)
    faults = ", ".join(f"{fault.kind} at v{fault.v}" for fault in traffic.faults)
    stall = "" if traffic.stall is None else f"; stall {traffic.stall}"
    return f"{faults}; vectors {vectors}; beats {beats}{stall}"


def prior_only(traffic, outcomes):
    return [o for o, (_, prior) in zip(outcomes, traffic.vectors) if prior]


# ----------------------------------------------------------------------------
# Recovery paragraphs of section 5.4
# ----------------------------------------------------------------------------
def alternate(tags, first, last):
    """Tags ``first`` to ``last`` take turns between two tags."""
    if first < 0 or last >= len(tags):
        return False
    return all(tags[j] == tags[j - 2] for j in range(first + 2, last + 1))


def breaker(tags, first):
    """First vector from ``first`` on whose tag differs from that of the vector two before it."""
    return next((j for j in range(max(first, 2), len(tags)) if tags[j] != tags[j - 2]), None)


def same_beat(first, second):
    return first is not None and second is not None and (first.tag, first.data) == (second.tag, second.data)


def exception_of(traffic, fault):
    """The named traffic, told from the traffic alone, that ``fault`` falls under, or None."""
    tags = traffic.prior_tags()
    v = fault.v
    if fault.kind == "lost" and same_beat(fault.before, fault.after):
        return "lost between equal beats"
    if fault.kind == "extra":
        if same_beat(fault.beat, fault.before) or same_beat(fault.beat, traffic.own[v]):
            return "extra beat taken for a repeat"
        if fault.extra_tag in tags[v : v + 2] and alternate(tags, v, v + 3):
            return "extra beat in an alternation"
    return None


TWO_BEFORE = "taken for the beat of w - 2"


def taken_for_two_before(traffic, fault, prior_outcomes):
    """The later fault that section 5.4 names: a vector u refuses a beat that u + 1 consumes
    as its own, w is the first vector from u + 2 on that breaks the alternation, no vector
    from u + 2 to w - 1 gets a PRIOR record, no beat is dropped as late from the consumption
    by u + 1 to the admission of w, and the fault at w puts a beat with the tag of w - 2 at
    the head. ``prior_outcomes`` are the outcomes of the PRIOR vectors."""
    tags = traffic.prior_tags()
    w = fault.v
    if w < 2:
        return False
    head = {"lost": fault.after, "wrong": fault.beat, "extra": fault.beat}.get(fault.kind)
    if head is None or head.tag != tags[w - 2]:
        return False
    kinds = [outcome.kind for outcome in prior_outcomes]
    for u in range(w - 1):
        if kinds[u] == "K" and kinds[u + 1] == "T" and breaker(tags, u + 2) == w \
                and not any(kind in "KMN" for kind in kinds[u + 2 : w]) \
                and not any(outcome.drops for outcome in prior_outcomes[u + 1 : w]):
            return True
    return False


def two_before_violations(traffic, prior_outcomes, fault):
    """What section 5.4 states of the named later fault: w consumes the beat with a PRIOR
    record and joins the list with w - 1 as firm entries."""
    tags = traffic.prior_tags()
    w = fault.v
    broken = []
    if prior_outcomes[w].kind != "M":
        broken.append(f"w = {w} does not consume the beat with a PRIOR record: {prior_outcomes[w].line()}")
    elif not {(tags[w - 1], True), (tags[w], True)} <= set(prior_outcomes[w].late):
        broken.append(f"w - 1 and w = {w} are not firm entries after w: {prior_outcomes[w].late}")
    return broken


def recovered_from(traffic, fault):
    """First vector with PRIOR set from which the statements for one fault have every
    vector take its own beat again, or None where they state no such vector."""
    tags = traffic.prior_tags()
    v = fault.v
    kind = exception_of(traffic, fault)
    if kind == "lost between equal beats":
        return None if alternate(tags, v - 1, v + 2) else v + 2
    if kind == "extra beat in an alternation":
        end = breaker(tags, v + 2)
        return None if end is None else end + 1
    return v + 4


def fault_violations(traffic, prior_outcomes, fault, end, named=True):
    """Statements for one fault that the outcomes of PRIOR vectors v to ``end`` - 1 break,
    those of its fault kind alone when not ``named``."""
    tags = traffic.prior_tags()
    v = fault.v
    window = range(v, end)

    # a record tells beats apart only by tag and LLRs
    def taken_from(j, beat):
        taken = prior_outcomes[j].taken
        return prior_outcomes[j].status == OK and beat is not None and taken is not None \
            and (taken.tag, taken.data) == (beat.tag, beat.data)

    def takes_own(j):
        return taken_from(j, traffic.own[j])

    def takes_other(j):
        return prior_outcomes[j].status == OK and prior_outcomes[j].taken is not None

    records = {j for j in window if prior_outcomes[j].status == PRIOR}
    broken = []
    kind = exception_of(traffic, fault) if named else None

    def one_beat_bounds():
        # one wrong or extra beat, the repeat taken for a stray beat included
        if len(records) > 2 or not records <= set(range(v, v + 4)):
            broken.append(f"PRIOR records {sorted(records)}, expected at most two among v to v + 3, v = {v}")
        middle = [j for j in range(v, min(v + 3, end)) if j not in records and not takes_other(j)]
        if middle:
            broken.append(f"vectors {middle} of v to v + 2 neither get PRIOR nor take a beat with OK")
        if v + 3 < end and v + 3 not in records and not takes_own(v + 3):
            broken.append(f"vector v + 3 = {v + 3} gets no PRIOR record and does not take its own beat")
        later = [j for j in range(v + 4, end) if not takes_own(j)]
        if later:
            broken.append(f"vectors {later} from v + 4 on do not take their own beats")

    if kind is None and fault.kind in ("lost", "repeat"):
        if records != {v}:
            broken.append(f"PRIOR records {sorted(records)}, expected only v = {v}")
        others = [j for j in range(v + 1, end) if not takes_own(j)]
        if others:
            broken.append(f"vectors {others} after v do not take their own beats")
    elif kind is None:
        one_beat_bounds()
    elif kind == "extra beat taken for a repeat":
        # as a repeated beat: one PRIOR record, and every other vector takes
        # a beat equal to its own in tag and LLRs
        one_beat_bounds()
        if len(records) != 1:
            broken.append(f"PRIOR records {sorted(records)}, expected exactly one")
        others = [j for j in window if j not in records and not takes_own(j)]
        if others:
            broken.append(f"vectors {others} from v on neither get the PRIOR record nor take their own beats")
    elif kind == "lost between equal beats" and alternate(tags, v - 1, v + 2):
        # only the record of v is stated, the streams may stay unpaired until reset
        if v not in records:
            broken.append(f"v = {v} gets no PRIOR record")
    elif kind == "lost between equal beats":
        if records != {v, v + 1}:
            broken.append(f"PRIOR records {sorted(records)}, expected those of v and v + 1, v = {v}")
        others = [j for j in range(v + 2, end) if not takes_own(j)]
        if others:
            broken.append(f"vectors {others} from v + 2 on do not take their own beats")
    else:
        holder = v if fault.extra_tag == tags[v] else v + 1
        other = v + 1 if holder == v else v
        if not taken_from(holder, fault.beat):
            broken.append(f"vector {holder} does not take the extra beat with OK")
        if other not in records:
            broken.append(f"vector {other} gets no PRIOR record")
        last = breaker(tags, v + 2)
        last = end if last is None else last
        chain = [j for j in range(v + 2, min(last, end)) if not taken_from(j, traffic.own[j - 2])]
        if chain:
            broken.append(f"vectors {chain} do not take the beat of the vector two before")
        if last < end and last not in records:
            broken.append(f"vector {last}, which breaks the alternation, gets no PRIOR record")
        if records != {other} | ({last} if last < end else set()):
            broken.append(f"PRIOR records {sorted(records)}")
        later = [j for j in range(last + 1, end) if not takes_own(j)]
        if later:
            broken.append(f"vectors {later} after the break do not take their own beats")
    return broken


@dataclass
class Check:
    broken: list
    named: list
    checked: int
    recovered: int = None
    recovers_as_one_fault: bool = None


def check_statements(traffic, outcomes, stop=None):
    """Every fault against the statements for one fault, vector v of each fault to that of the next.

    The named later fault that section 5.4 calls taken for the beat of w - 2
    is checked against what the text states of it and ends the check, because
    nothing after it is stated. Whether it recovers as one fault all the same
    is returned, to count that part of the named traffic.
    ``recovered`` is the vector from which the statements have every vector
    take its own beat after the last fault, None where they state none. The
    check of the last fault ends before PRIOR vector ``stop``, where a stall
    begins.
    """
    prior_outcomes = prior_only(traffic, outcomes)
    count = len(prior_outcomes) if stop is None else stop
    faults = traffic.faults
    broken, named = [], []
    first = faults[0].v
    before = [j for j in range(first) if not (prior_outcomes[j].status == OK
                                               and same_beat(prior_outcomes[j].taken, traffic.own[j]))]
    if before:
        broken.append(f"vectors {before} ahead of the first fault do not take their own beats")
    recovered = None
    for index, fault in enumerate(faults):
        end = faults[index + 1].v if index + 1 < len(faults) else count
        kind = exception_of(traffic, fault)
        if taken_for_two_before(traffic, fault, prior_outcomes):
            named.append(TWO_BEFORE + (f", also {kind}" if kind else ""))
            for line in two_before_violations(traffic, prior_outcomes, fault):
                broken.append(f"{fault.kind} at v{fault.v}: {line}")
            recovers = not fault_violations(traffic, prior_outcomes, fault, end, named=False)
            return Check(broken, named, index + 1, recovers_as_one_fault=recovers)
        if kind == "lost between equal beats" and alternate(traffic.prior_tags(), fault.v - 1, fault.v + 2):
            kind += ", alternating"
        named.append(kind)
        for line in fault_violations(traffic, prior_outcomes, fault, end):
            broken.append(f"{fault.kind} at v{fault.v}: {line}")
        recovered = recovered_from(traffic, fault)
        if recovered is None:
            return Check(broken, named, index + 1)
    return Check(broken, named, len(faults), recovered)


def recovery_violations(traffic, outcomes):
    return check_statements(traffic, outcomes).broken


# ----------------------------------------------------------------------------
# Reference against the model
# ----------------------------------------------------------------------------
def test_reference_agrees_with_the_model():
    compared = {fault: 0 for fault in FAULTS}
    kinds = set()
    for traffic in draw_runs(AGREEMENT_SEED, AGREEMENT_RUNS):
        outcomes = reference_run(traffic)
        lines, records = model_run(traffic)
        found = differences(traffic, outcomes, lines, records)
        assert not found, describe(traffic) + "\n" + "\n".join(found[:6])
        compared[traffic.faults[0].kind] += 1
        kinds |= {outcome.kind for outcome in outcomes}
    assert all(count >= AGREEMENT_RUNS // len(FAULTS) for count in compared.values())
    assert kinds == {"-", "T", "K", "M", "N"}


def test_reference_agrees_with_the_model_through_stalls():
    rng = random.Random(STALL_SEED)
    expiries = 0
    for traffic in draw_runs(STALL_SEED, STALL_RUNS):
        start = rng.randrange(2, len(traffic.beats) - 4)
        traffic.stall = (start, start + rng.randrange(2, 10))
        outcomes = reference_run(traffic)
        lines, records = model_run(traffic)
        found = differences(traffic, outcomes, lines, records)
        assert not found, describe(traffic) + "\n" + "\n".join(found[:6])
        expiries += sum(outcome.kind == "N" for outcome in outcomes)
    assert expiries >= STALL_RUNS


# ----------------------------------------------------------------------------
# Recovery of the reference pairing
# ----------------------------------------------------------------------------
def recovery_runs(fault, data_mode=None):
    rng = random.Random(RECOVERY_SEEDS[fault])
    runs = []
    while len(runs) < RECOVERY_RUNS:
        mode = data_mode or rng.choice(DATA_MODES)
        runs.append(draw_traffic(rng, fault, rng.choice(TAG_MODES), mode))
    return runs


def check_recovery(runs):
    seen = {}
    for traffic in runs:
        outcomes = reference_run(traffic)
        assert outcomes is not None, describe(traffic)
        check = check_statements(traffic, outcomes)
        assert not check.broken, describe(traffic) + "\n" + "\n".join(check.broken)
        kind = check.named[0] or "general"
        seen[kind] = seen.get(kind, 0) + 1
    return seen


def test_lost_beat_recovers():
    seen = check_recovery(recovery_runs("lost"))
    assert seen.get("general", 0) >= 200 and seen.get("lost between equal beats", 0) >= 20
    assert seen.get("lost between equal beats, alternating", 0) >= 20


def test_repeated_beat_recovers():
    seen = check_recovery(recovery_runs("repeat"))
    assert seen == {"general": RECOVERY_RUNS}


def test_wrong_tag_recovers():
    seen = check_recovery(recovery_runs("wrong"))
    assert seen == {"general": RECOVERY_RUNS}


def test_extra_beat_recovers():
    seen = check_recovery(recovery_runs("extra", "per_vector"))
    assert seen.get("general", 0) >= 200 and seen.get("extra beat in an alternation", 0) >= 20


def test_extra_beat_with_recurring_llrs_recovers():
    # LLRs that recur with their tag make most extra beats equal to the beat
    # sent before them or to the beat of v
    seen = check_recovery(recovery_runs("extra", "per_tag"))
    assert seen.get("general", 0) >= 150 and seen.get("extra beat taken for a repeat", 0) >= 200
    assert seen.get("extra beat in an alternation", 0) >= 5


def stall_after_recovery(rng, traffic, recovered):
    """Hold back the beats of PRIOR vectors ``first`` to ``last``, all from ``recovered`` on,
    until ``last`` has been admitted. None when there is no room."""
    count = len(traffic.own)
    if recovered is None or recovered + 2 > count:
        return None
    first = rng.randrange(recovered, count - 1)
    last = min(count - 2, first + rng.randrange(9))
    prior_positions = [i for i, (_, prior) in enumerate(traffic.vectors) if prior]
    start = next(i for i, beat in enumerate(traffic.beats) if beat is traffic.own[first])
    traffic.stall = (start, prior_positions[last] + 1)
    return first, last


def stall_violations(traffic, outcomes, recovered, first, last):
    """Vectors from the recovery on that neither take their own beat nor, within the
    stall, expire without a beat while their beat is dropped."""
    prior_outcomes = prior_only(traffic, outcomes)
    taken = {id(o.taken) for o in outcomes if o.taken is not None}
    broken = []
    for j in range(recovered, len(prior_outcomes)):
        outcome = prior_outcomes[j]
        if first <= j <= last:
            if outcome.kind != "N" or id(traffic.own[j]) in taken:
                broken.append(f"vector {j} of the stall: {outcome.line()}, its beat consumed by a vector "
                              f"{id(traffic.own[j]) in taken}")
        elif not (outcome.status == OK and same_beat(outcome.taken, traffic.own[j])):
            broken.append(f"vector {j} after the recovery: {outcome.line()}, not its own beat")
    return broken


def test_stall_after_recovery_drops_the_beats_of_the_expired_vectors():
    rng = random.Random(STALL_AFTER_RECOVERY_SEED)
    seen = {"runs": 0, "expiries": 0, "past the list": 0}
    for index in range(STALL_AFTER_RECOVERY_RUNS):
        traffic = draw_traffic(rng, FAULTS[index % len(FAULTS)], rng.choice(TAG_MODES), rng.choice(DATA_MODES))
        recovered = recovered_from(traffic, traffic.faults[0])
        stall = stall_after_recovery(rng, traffic, recovered)
        if stall is None:
            continue
        outcomes = reference_run(traffic)
        broken = stall_violations(traffic, outcomes, recovered, *stall)
        assert not broken, describe(traffic) + "\n" + "\n".join(broken)
        found = differences(traffic, outcomes, *model_run(traffic))
        assert not found, describe(traffic) + "\n" + "\n".join(found[:6])
        seen["runs"] += 1
        seen["expiries"] += stall[1] - stall[0] + 1
        seen["past the list"] += stall[1] - stall[0] + 1 > LATE_ENTRIES
    assert seen["runs"] >= 300 and seen["expiries"] >= 1000 and seen["past the list"] >= 100


# ----------------------------------------------------------------------------
# Faults one after another
# ----------------------------------------------------------------------------
def draw_fault_runs(rng, tag_mode, data_mode, gaps=SERIES_GAPS, aim=True):
    """PRIOR vectors with two to four faults, each ``gaps`` vectors after the first vector
    that both follows the vector from which the statements have every vector take its own
    beat after the fault before it and lies ``FAULT_SPACING`` vectors after that fault's v."""
    gens = [rng.randrange(4) for _ in range(CONTEXTS)]
    tags = draw_tag_sequence(rng, SERIES_VECTORS, tag_mode, gens)
    assert all(a != b for a, b in zip(tags, tags[1:]))
    stream = Stream(rng, tags, gens, data_mode)
    wanted = rng.randint(*SERIES_FAULTS)
    faults = []
    bound = rng.randrange(2, 6)
    while len(faults) < wanted:
        kind = rng.choice(FAULTS)
        v = bound + rng.choice(gaps)
        # some faults fall where the tags stop alternating after the fault before
        end = breaker(tags, faults[-1].v + 2) if aim and faults and rng.random() < SERIES_BREAK_CHANCE else None
        aimed = end is not None and end >= bound and kind != "repeat"
        if aimed:
            v = end
        if v + SERIES_TAIL > len(tags):
            break
        at = v - 1 if kind == "repeat" else v
        tag = None
        if aimed and kind in ("wrong", "extra"):
            tag = tags[v - 2]
        elif kind == "wrong":
            tag = wrong_tag(rng, tags, at, gens)
        elif kind == "extra":
            neighbours = [tags[j] for j in range(at - 2, at + 3) if 0 <= j < len(tags)]
            tag = rng.choice(neighbours + [wrong_tag(rng, tags, at, gens)])
        # a fault after which the statements leave the streams unpaired ends the run
        saved = list(stream.beats), list(stream.owners), dict(stream.clear)
        fault = stream.inject(kind, at, tag)
        recovered = recovered_from(Traffic([(tag, True) for tag in tags], stream.beats, stream.owners, []), fault)
        if recovered is None and len(faults) + 1 < wanted:
            stream.beats, stream.owners, stream.clear = saved
            continue
        faults.append(fault)
        if recovered is None:
            break
        bound = max(recovered, v + FAULT_SPACING)
    return stream.traffic(faults)


def fault_series(seed, runs, gaps=SERIES_GAPS, stalls=True, aim=True):
    """Runs of every tag mode and data mode in turn, with ``stalls`` a third of them with a
    stall after the last recovery."""
    rng = random.Random(seed)
    series = []
    while len(series) < runs:
        index = len(series)
        tag_mode = SERIES_TAG_MODES[index % len(SERIES_TAG_MODES)]
        data_mode = DATA_MODES[(index // len(SERIES_TAG_MODES)) % len(DATA_MODES)]
        traffic = draw_fault_runs(rng, tag_mode, data_mode, gaps, aim)
        if len(traffic.faults) < SERIES_FAULTS[0]:
            continue
        stall = None
        last = traffic.faults[-1]
        recovered = recovered_from(traffic, last)
        if stalls and index % 3 == 2 and recovered is not None:
            stall = stall_after_recovery(rng, traffic, max(recovered, last.v + FAULT_SPACING))
        series.append((traffic, tag_mode, stall))
    return series


def check_series(series):
    """Statements, stalls and model agreement of every run. Returns counts of runs, faults,
    stalls and named traffic."""
    seen = dict.fromkeys(("runs", "faults", "checked faults", "stalls", "expiries"), 0)
    named = {}
    modes = {}
    for traffic, tag_mode, stall in series:
        outcomes = reference_run(traffic)
        assert outcomes is not None, describe(traffic)
        check = check_statements(traffic, outcomes, None if stall is None else stall[0])
        assert not check.broken, describe(traffic) + "\n" + "\n".join(check.broken)
        if stall is not None and check.recovered is not None:
            recovered = max(check.recovered, traffic.faults[-1].v + FAULT_SPACING)
            broken = stall_violations(traffic, outcomes, recovered, *stall)
            assert not broken, describe(traffic) + "\n" + "\n".join(broken)
            seen["stalls"] += 1
            seen["expiries"] += stall[1] - stall[0] + 1
        found = differences(traffic, outcomes, *model_run(traffic))
        assert not found, describe(traffic) + "\n" + "\n".join(found[:6])
        seen["runs"] += 1
        seen["faults"] += len(traffic.faults)
        seen["checked faults"] += check.checked
        for kind in check.named:
            if kind is not None:
                named[kind] = named.get(kind, 0) + 1
            if kind is not None and kind.startswith(TWO_BEFORE):
                named[TWO_BEFORE + ", all"] = named.get(TWO_BEFORE + ", all", 0) + 1
        if check.recovers_as_one_fault:
            key = TWO_BEFORE + ", recovers as one fault"
            named[key] = named.get(key, 0) + 1
        modes[tag_mode] = modes.get(tag_mode, 0) + len(traffic.faults)
    return seen, named, modes


def test_faults_one_after_another_recover():
    seen, named, modes = check_series(fault_series(SERIES_SEED, SERIES_RUNS))
    print(f"faults one after another: {seen}, named traffic {named}, faults by tags {modes}")
    assert seen["runs"] == SERIES_RUNS and seen["checked faults"] >= 2 * SERIES_RUNS
    assert seen["stalls"] >= SERIES_RUNS // 5 and seen["expiries"] >= SERIES_RUNS
    assert set(modes) == set(SERIES_TAG_MODES)
    assert named.get(TWO_BEFORE + ", all", 0) >= 30 and named.get(TWO_BEFORE + ", recovers as one fault", 0) >= 5
    assert named.get("lost between equal beats", 0) >= 100 and named.get("extra beat in an alternation", 0) >= 100


def test_faults_at_the_least_spacing_recover():
    # every fault at the first vector that the statements allow
    seen, named, modes = check_series(fault_series(SPACED_SEED, SPACED_RUNS, gaps=(0,), stalls=False, aim=False))
    print(f"faults at the least spacing: {seen}, named traffic {named}, faults by tags {modes}")
    assert seen["runs"] == SPACED_RUNS and seen["checked faults"] >= 2 * SPACED_RUNS
    assert set(modes) == set(SERIES_TAG_MODES)
    assert named.get(TWO_BEFORE + ", all", 0) >= 10 and named.get(TWO_BEFORE + ", recovers as one fault", 0) >= 5


# ----------------------------------------------------------------------------
# Two beats for no vector in a row
# ----------------------------------------------------------------------------
def draw_two_beats(rng, tag_mode, data_mode, clear):
    """PRIOR vectors with two beats of tags of no PRIOR vector and of different LLRs ahead of
    the beat of v, sent for two PRIOR-clear vectors in front of v when ``clear``. Returns the
    traffic and v."""
    gens = [rng.randrange(4) for _ in range(CONTEXTS)]
    tags = draw_tag_sequence(rng, rng.randint(*PRIOR_VECTORS), tag_mode, gens)
    stream = Stream(rng, tags, gens, data_mode)
    v = rng.randrange(1, len(tags) - 10)
    strays = []
    while len(strays) < 2:
        ctx = rng.randrange(CONTEXTS)
        tag = ctx, rng.randrange(TONE_RANGE), gens[ctx]
        if tag not in tags:
            strays.append(tag)
    if rng.random() < 0.5:
        strays[1] = strays[0]
    beats = [Beat(tag, stream.fresh_data(), ("extra", v)) for tag in strays]
    index = stream.position(stream.own[v])
    stream.beats[index:index] = beats
    traffic = stream.traffic([Fault("extra", v, beat) for beat in beats])
    if clear:
        at = [i for i, (_, prior) in enumerate(traffic.vectors) if prior][v]
        traffic.vectors[at:at] = [(tag, False) for tag in strays]
    return traffic, v


def two_beats_violations(traffic, outcomes, v):
    """Four PRIOR records, v and v + 2 refusing the two beats and v + 1 and v + 3 consuming
    them, the beats of v to v + 3 dropped as late, and every other PRIOR vector with its own beat."""
    prior_outcomes = prior_only(traffic, outcomes)
    broken = []
    lines = [o.line() for o in prior_outcomes[v : v + 4]]
    if lines != ["K 0", "M 0", "K 0", "M 4"]:
        broken.append(f"v to v + 3 = {v} to {v + 3}: {lines}")
    others = [j for j, o in enumerate(prior_outcomes) if not v <= j < v + 4
              and not (o.status == OK and o.taken is traffic.own[j])]
    if others:
        broken.append(f"vectors {others} do not take their own beats")
    return broken


def test_two_beats_for_no_vector_in_a_row_recover():
    # Section 5.4 states no outcome for two faults closer than four vectors.
    # The pairing gives these beats the four PRIOR records of design review
    # row S5: the refusals keep the firm entries, so the list holds v to v + 3
    # when their beats arrive.
    rng = random.Random(TWO_BEATS_SEED)
    seen = {}
    for index in range(TWO_BEATS_RUNS):
        tag_mode = TWO_BEATS_TAG_MODES[index % len(TWO_BEATS_TAG_MODES)]
        clear = index // len(TWO_BEATS_TAG_MODES) % 2 == 1
        traffic, v = draw_two_beats(rng, tag_mode, rng.choice(DATA_MODES), clear)
        outcomes = reference_run(traffic, expire=False)
        assert outcomes is not None, describe(traffic)
        broken = two_beats_violations(traffic, outcomes, v)
        assert not broken, describe(traffic) + "\n" + "\n".join(broken)
        lines, records = model_run(traffic, expire=False)
        found = differences(traffic, outcomes, lines, records)
        assert not found, describe(traffic) + "\n" + "\n".join(found[:6])
        one_tag = traffic.faults[0].beat.tag == traffic.faults[1].beat.tag
        key = tag_mode, "clear" if clear else "stray", "one tag" if one_tag else "two tags"
        seen[key] = seen.get(key, 0) + 1
    print(f"two beats for no vector in a row: {dict(sorted(seen.items()))}")
    assert len(seen) == 4 * len(TWO_BEATS_TAG_MODES) and min(seen.values()) >= TWO_BEATS_RUNS // 40


# ----------------------------------------------------------------------------
# Worked examples of section 5.4
# ----------------------------------------------------------------------------
def plain_traffic(tags, faults):
    """PRIOR vectors on ``tags`` with beat data 0x100 + index and the faults ``(kind, at, tag)``."""
    stream = Stream(random.Random(0), tags, [0] * CONTEXTS, "per_vector")
    stream.own = [Beat(tag, 0x100 + index, index) for index, tag in enumerate(tags)]
    stream.beats, stream.owners = list(stream.own), list(stream.own)
    found = []
    for kind, at, tag in faults:
        found.append(stream.inject(kind, at, tag))
        if kind == "extra":
            found[-1].beat.data = 0x200
    return stream.traffic(found, clear_chance=0)


def test_extra_beat_equal_to_the_beat_of_v():
    # A B A B C D E with the extra beat a copy of the beat of v in tag and LLRs.
    # v takes the extra beat, the beat of v repeats it and v + 1 consumes it
    # with a PRIOR record, and the beat of v + 1 is dropped as late.
    tags = [(0, tone, 0) for tone in (0, 1, 0, 1, 2, 3, 4)]
    traffic = plain_traffic(tags, [("extra", 0, tags[0])])
    traffic.faults[0].beat.data = traffic.own[0].data
    outcomes = reference_run(traffic)
    assert exception_of(traffic, traffic.faults[0]) == "extra beat taken for a repeat"
    assert not recovery_violations(traffic, outcomes)
    assert not differences(traffic, outcomes, *model_run(traffic))
    assert [o.line() for o in outcomes] == ["-", "T 0", "M 1", "T 0", "T 0", "T 0", "T 0", "T 0"]
    assert outcomes[1].taken.owner == ("extra", 0)
    assert [o.taken.owner for o in outcomes[3:]] == [2, 3, 4, 5, 6]


def test_extra_beat_equal_to_the_beat_sent_before_it():
    # A B A B A B C with the extra beat, of tag B, a copy of the beat of v - 1.
    # The tag is that of v + 1 and v to v + 3 alternate, but the beat repeats:
    # v consumes it with a PRIOR record and the beat of v is dropped as late.
    tags = [(0, tone, 0) for tone in (0, 1, 0, 1, 0, 1, 2, 3)]
    traffic = plain_traffic(tags, [("extra", 2, tags[1])])
    traffic.faults[0].beat.data = traffic.own[1].data
    outcomes = reference_run(traffic)
    assert exception_of(traffic, traffic.faults[0]) == "extra beat taken for a repeat"
    assert not recovery_violations(traffic, outcomes)
    assert not differences(traffic, outcomes, *model_run(traffic))
    assert [o.line() for o in outcomes] == ["T 0", "T 0", "-", "M 1", "T 0", "T 0", "T 0", "T 0", "T 0"]
    assert [o.taken.owner for o in outcomes if o.kind == "T"] == [0, 1, 3, 4, 5, 6, 7]


def test_worked_examples():
    tags = [(0, tone, 0) for tone in range(10)]
    lines = [o.line() for o in reference_run(plain_traffic(tags, [("lost", 3, None)]))]
    assert lines[2:6] == ["T 0", "K 0", "T 0", "T 0"]
    lines = [o.line() for o in reference_run(plain_traffic(tags, [("repeat", 3, None)]))]
    assert lines[2:7] == ["T 0", "T 0", "M 1", "T 0", "T 0"]
    traffic = plain_traffic(tags, [("extra", 3, tags[4])])
    outcomes = [o for o in reference_run(traffic) if o.kind != "-"]
    assert [o.line() for o in outcomes[2:8]] == ["T 0", "K 0", "T 0", "M 2", "T 0", "T 0"]
    assert outcomes[4].taken.owner == ("extra", 3)


def stepped_run(traffic):
    """Outcomes of the reference and its late list after each vector."""
    reference = Reference()
    for beat in traffic.beats:
        reference.accept(beat)
    steps = []
    for tag, prior in traffic.vectors:
        outcome = reference.vector(tag, prior)
        steps.append((outcome, reference.entries, reference.fifo[0][0] if reference.fifo else None))
    return steps


def test_worked_example_of_two_lost_beats():
    # v4 to v7 carry tags A and B by turns, v8 a third tag C and v9 the tag
    # of v7. The beats of v4 and v8 are lost.
    a, b, c = (0, 20, 0), (0, 21, 0), (0, 22, 0)
    tags = [(0, tone, 0) for tone in range(4)] + [a, b, a, b, c, b, a, c, (0, 4, 0), (0, 5, 0)]
    traffic = plain_traffic(tags, [("lost", 4, None), ("lost", 8, None)])
    steps = stepped_run(traffic)
    outcomes = [outcome for outcome, _, _ in steps]
    weak, firm = False, True

    # v4 refuses the beat of v5, and v5 consumes it
    assert [o.line() for o in outcomes[4:6]] == ["K 0", "T 0"]
    assert outcomes[5].taken.owner == 5
    assert steps[5][1] == [(a, weak), (b, firm)]

    # v6 and v7 consume their own beats, each equal to the oldest weak entry
    for j, older in ((6, a), (7, b)):
        assert steps[j - 1][2].tag == older and steps[j - 1][1][0] == (older, weak)
        assert outcomes[j].line() == "T 0" and outcomes[j].taken.owner == j
    assert steps[7][1] == [(a, weak), (b, weak)]

    # v8 refuses the beat of v9, which equals only a weak entry that is not
    # the oldest, and v9 consumes it
    assert steps[7][2].owner == 9 and steps[7][2].tag == b
    assert outcomes[8].line() == "K 0" and outcomes[9].line() == "T 0" and outcomes[9].taken.owner == 9

    # v4 and v8 get the only PRIOR records
    assert {j for j, o in enumerate(outcomes) if o.status == PRIOR} == {4, 8}
    assert all(o.taken.owner == j for j, o in enumerate(outcomes) if o.status == OK)
    assert not recovery_violations(traffic, outcomes)
    assert not differences(traffic, outcomes, *model_run(traffic))


def lost_then_break():
    """A lost beat at u = 3, A and B by turns to w - 1 = 6 and C on w. The beat of w is lost
    and the next beat carries the tag of w - 2."""
    a, b, c = (0, 20, 0), (0, 21, 0), (0, 22, 0)
    tags = [(0, tone, 0) for tone in range(3)] + [a, b, a, b, c, a, b, c] + [(0, tone, 0) for tone in range(4, 8)]
    return plain_traffic(tags, [("lost", 3, None), ("lost", 7, None)])


def wrong_tag_then_break():
    """u = 2 refuses its own beat, sent with the tag of u + 1, and u + 1 consumes it as its
    own. The tags alternate from u to w - 1 = 5, and the beat of w is lost where the next
    beat carries the tag of w - 2."""
    a, b, c = (0, 20, 0), (0, 21, 0), (0, 22, 0)
    tags = [(0, tone, 0) for tone in range(2)] + [a, b, a, b, c, a] + [(0, tone, 0) for tone in range(4, 10)]
    return plain_traffic(tags, [("wrong", 2, b), ("lost", 6, None)])


def test_later_fault_at_the_break_of_an_alternation():
    a, b, c = (0, 20, 0), (0, 21, 0), (0, 22, 0)
    weak, firm = False, True

    # After a lost beat the weak entries hold A and B until w, which meets
    # a beat equal to the oldest and consumes it with a PRIOR record. w - 1
    # and w join as firm entries, and their beats are dropped as late.
    traffic = lost_then_break()
    steps = stepped_run(traffic)
    outcomes = [outcome for outcome, _, _ in steps]
    assert taken_for_two_before(traffic, traffic.faults[1], outcomes)
    check = check_statements(traffic, outcomes)
    assert not check.broken and check.named == [None, TWO_BEFORE] and not check.recovers_as_one_fault
    assert steps[4][1] == [(a, weak), (b, firm)]
    assert steps[6][1] == [(a, weak), (b, weak)] and steps[6][2].tag == a
    assert [o.line() for o in outcomes[3:8]] == ["K 0", "T 0", "T 0", "T 0", "M 2"]
    assert steps[7][1] == [(b, firm), (c, firm)]
    assert not differences(traffic, outcomes, *model_run(traffic))


def test_later_fault_after_a_late_drop_recovers_as_one_fault():
    # u + 1 consumes the wrong-tagged beat of u as its own, and its own beat
    # is then dropped as late with the weak entry of u. The drop settles the
    # reading, so the traffic is not named: w refuses the next beat and w + 1
    # consumes it, the outcome of one lost beat.
    traffic = wrong_tag_then_break()
    steps = stepped_run(traffic)
    outcomes = [outcome for outcome, _, _ in steps]
    b = (0, 21, 0)
    assert steps[3][1] == [((0, 20, 0), False), (b, True)]
    assert outcomes[3].line() == "T 1" and steps[5][1] == []
    assert not taken_for_two_before(traffic, traffic.faults[1], outcomes)
    check = check_statements(traffic, outcomes)
    assert not check.broken and check.named == [None, None]
    assert [o.kind for o in outcomes[2:8]] == ["K", "T", "T", "T", "K", "T"]
    assert {j for j, o in enumerate(outcomes) if o.status == PRIOR} == {2, 6}
    assert not differences(traffic, outcomes, *model_run(traffic))


def extra_beat_at_the_break():
    """A lost beat at u = 3, A and B by turns to w - 1 = 6, and w to w + 3 on C and A by turns.
    An extra beat of tag A, that of w - 2 and of w + 1, stands before the beat of w."""
    a, b, c = (0, 20, 0), (0, 21, 0), (0, 22, 0)
    tags = [(0, tone, 0) for tone in range(3)] + [a, b, a, b, c, a, c, a] + [(0, tone, 0) for tone in range(4, 10)]
    return plain_traffic(tags, [("lost", 3, None), ("extra", 7, a)])


def test_extra_beat_at_the_break_is_consumed_by_w():
    # The extra beat equals the oldest weak entry, so w consumes it with a
    # PRIOR record, the beat of w is dropped as late with the entries of
    # w - 1 and w, and w + 1 on take their own beats.
    traffic = extra_beat_at_the_break()
    steps = [step for step in stepped_run(traffic) if step[0].kind != "-"]
    outcomes = [outcome for outcome, _, _ in steps]
    extra = traffic.faults[1]
    assert taken_for_two_before(traffic, extra, outcomes)
    assert steps[6][1] == [((0, 20, 0), False), ((0, 21, 0), False)] and steps[6][2] is extra.beat
    assert outcomes[7].line() == "M 1" and outcomes[7].late == [((0, 21, 0), True), ((0, 22, 0), True)]
    assert {j for j, o in enumerate(outcomes) if o.status == PRIOR} == {3, 7}
    assert all(o.taken is traffic.own[j] for j, o in enumerate(outcomes) if j not in (3, 7))
    assert not differences(traffic, reference_run(traffic), *model_run(traffic))


def test_extra_beat_at_the_break_follows_the_later_fault_statement():
    # The extra beat carries the tag of w + 1 where w to w + 3 alternate, so
    # the sentence on a beat for a vector with PRIOR clear would take it for
    # a lost beat that w + 1 takes with status OK. The later-fault reading
    # comes first: w consumes it with a PRIOR record, and this traffic still
    # recovers as one fault does.
    traffic = extra_beat_at_the_break()
    outcomes = reference_run(traffic)
    extra = traffic.faults[1]
    assert exception_of(traffic, extra) == "extra beat in an alternation"
    check = check_statements(traffic, outcomes)
    assert not check.broken and check.named == [None, TWO_BEFORE + ", also extra beat in an alternation"]
    assert check.recovers_as_one_fault
    prior_outcomes = prior_only(traffic, outcomes)
    assert prior_outcomes[8].taken is traffic.own[8]
    assert fault_violations(traffic, prior_outcomes, extra, len(prior_outcomes))


# ----------------------------------------------------------------------------
# Full-flow traffics of faults that must pair again
# ----------------------------------------------------------------------------
def case_run(name, lengths, bases, layout, faults):
    """Full-flow run of ``layout`` (context, tone, tlast, PRIOR per vector) with ``faults``, each
    ``(kind, at)`` on PRIOR vector ``at``: its beat lost, its beat sent twice, or for ``extra``
    a beat for the PRIOR-clear vector in front of it. Returns the traffic and the model's
    records and pairing lines."""
    case = CASES.Case(name)
    links = [CASES.Link(case, 1, [CASES.QPSK], 12.0, length) for length in lengths]

    def program(ctx, spec, _):
        link, k, m = spec
        case.program(ctx, link, k=k, m=m, base=bases[ctx], arm_gen=0)

    CASES.write_ready(case, [(link, 1, 0) for link in links], program, HOLD_LIMIT)

    kinds = dict((at, kind) for kind, at in faults)
    vectors, own, beats, extras = [], [], [], {}
    for ctx, tone, tlast, prior in layout:
        _, y = links[ctx].draw(1, np.array([tone]))
        llrs = case.rng.integers(-128, 128, (case.build.nss_max, top.LABEL_BITS))
        case.vec_raw(ctx, tone, 0, y[0], tlast, lanes=links[ctx].nrx, prior=prior)
        tag = (ctx, tone, 0)
        vectors.append((tag, prior))
        if prior:
            beat = Beat(tag, top.prior_word(llrs, case.build), len(own))
            own.append(beat)
            if kinds.get(beat.owner) != "lost":
                beats.append(beat)
            if kinds.get(beat.owner) == "repeat":
                beats.append(Beat(tag, beat.data, ("copy", beat.owner)))
        elif kinds.get(len(own)) == "extra":
            extras[len(own)] = Beat(tag, top.prior_word(llrs, case.build), ("extra", len(own)))
            beats.append(extras[len(own)])
    for beat in beats:
        case.prior_beat(*beat.tag, top.prior_llrs(beat.data, case.build))

    found = []
    for kind, at in faults:
        if kind == "lost":
            index = next(i for i, beat in enumerate(beats) if beat.owner == at + 1)
            found.append(Fault(kind, at, before=beats[index - 1] if index else None, after=beats[index]))
        elif kind == "repeat":
            copy = next(beat for beat in beats if beat.owner == ("copy", at))
            found.append(Fault(kind, at + 1, copy, before=own[at]))
        else:
            index = beats.index(extras[at])
            found.append(Fault(kind, at, extras[at], before=beats[index - 1] if index else None))
    owners = [None if kinds.get(j) == "lost" else beat for j, beat in enumerate(own)]
    traffic = Traffic(vectors, beats, owners, found)
    records, _, model = top.run_checked(case.apb, case.chan, case.vec, case.build, 1, case.prior)
    lines = [make_case.pairing_line(entry) for entry in model.pairing]
    return traffic, records, lines


def packets(tones, count, prior=lambda tone: True):
    """``count`` vectors of context 0 on ``tones`` in turn, tlast on the last tone of each turn."""
    return [(0, tones[i % len(tones)], i % len(tones) == len(tones) - 1, prior(tones[i % len(tones)]))
            for i in range(count)]


def rotating_packets(count):
    """``count`` vectors of context 0 in packets of three tones, the orders 0 1 2, 1 2 0 and 2 0 1 by turns."""
    return [(0, PACKET_ORDERS[(i // 3) % 3][i % 3], i % 3 == 2, True) for i in range(count)]


FIVE_CASES = {
    "one_context_two_tones": ([2], [0], packets([0, 1], CASE_VECTORS), [("repeat", 7)]),
    "two_contexts_by_turns": ([8, 8], [0, 16], [(i % 2, 5, True, True) for i in range(CASE_VECTORS)],
                              [("repeat", 7)]),
    "prior_on_half_the_tones": ([4], [0], packets([0, 1, 2, 3], CASE_VECTORS, lambda tone: tone in (0, 2)),
                                [("repeat", 7)]),
    "packets_in_two_orders": ([4], [0], [(0, tone, k == 3, True) for p in range(CASE_VECTORS // 4)
                                         for k, tone in enumerate((0, 1, 2, 3) if p % 2 == 0 else (1, 3, 0, 2))],
                              [("repeat", 6)]),
    "beat_for_a_prior_clear_vector": ([3], [0], packets([0, 1, 2], 3) + [(0, 1, False, False)]
                                      + packets([0, 1, 2], CASE_VECTORS - 4), [("extra", 3)]),
}

# PRIOR records and the PRIOR vector that takes the extra beat
FIVE_CASE_OUTCOMES = {
    "one_context_two_tones": ({8}, None),
    "two_contexts_by_turns": ({8}, None),
    "prior_on_half_the_tones": ({8}, None),
    "packets_in_two_orders": ({7}, None),
    "beat_for_a_prior_clear_vector": ({3, 5}, 4),
}


def check_case(traffic, records, lines, prior_records, holder=None):
    """Reference and model of a full-flow run: PRIOR records exactly at ``prior_records``, the
    extra beat taken by ``holder`` and every other PRIOR vector with its own beat."""
    outcomes = reference_run(traffic, expire=False)
    assert outcomes is not None
    check = check_statements(traffic, outcomes)
    assert not check.broken, "\n".join(check.broken)
    assert all(kind is None for kind in check.named)

    prior_outcomes = prior_only(traffic, outcomes)
    assert {j for j, o in enumerate(prior_outcomes) if o.status == PRIOR} == prior_records
    for j, outcome in enumerate(prior_outcomes):
        if j == holder:
            assert outcome.status == OK and outcome.taken is traffic.faults[0].beat
        elif j not in prior_records:
            assert outcome.status == OK and outcome.taken is traffic.own[j]

    # the model's records
    found = differences(traffic, outcomes, lines, records)
    assert not found, "\n".join(found[:6])
    assert [(r.ctx, r.tone, r.gen) for r in records] == [tag for tag, _ in traffic.vectors]
    prior_records_seen = [j for j, r in enumerate(r for r, (_, p) in zip(records, traffic.vectors) if p)
                          if r.status == PRIOR]
    assert set(prior_records_seen) == prior_records


@pytest.mark.parametrize("name", FIVE_CASES)
def test_five_cases_pair_again(name):
    lengths, bases, layout, faults = FIVE_CASES[name]
    traffic, records, lines = case_run(f"pairing_fault_{name}", lengths, bases, layout, faults)
    check_case(traffic, records, lines, *FIVE_CASE_OUTCOMES[name])


def test_two_lost_beats_in_rotating_packets():
    # The beats of vector 4 and of a vector 4 to 9 later are lost in packets
    # of three tones in rotating orders, tones 0 1 2 1 2 0 2 0 1 from vector
    # 0. Vectors 4 and 8 are the case of the worked example.
    layout = rotating_packets(ROTATING_VECTORS)
    assert [tone for _, tone, _, _ in layout[:12]] == [0, 1, 2, 1, 2, 0, 2, 0, 1, 0, 1, 2]
    failed = []
    for second in range(8, 14):
        traffic, records, lines = case_run(f"pairing_fault_rotating_lost_4_{second}", [3], [0], layout,
                                           [("lost", 4), ("lost", second)])
        prior_records = [j for j, record in enumerate(records) if record.status == PRIOR]
        try:
            check_case(traffic, records, lines, {4, second})
        except AssertionError as error:
            failed.append(f"vectors 4 and {second}: {len(prior_records)} PRIOR records of {len(records)}, "
                          f"first {prior_records[:6]}: {str(error).splitlines()[0]}")
    assert not failed, "\n".join(failed)
