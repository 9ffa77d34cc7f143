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

# cases of the five reference traffics
HOLD_LIMIT = 500
CASE_VECTORS = 80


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
        self.late = []
        self.owed = 0
        self.owner = None

    def accept(self, beat):
        repeat = self.last_accepted == (beat.tag, beat.data)
        self.last_accepted = (beat.tag, beat.data)
        self.fifo.append((beat, repeat))

    # list entries ``(tag, firm)``, oldest first
    def firm(self, tag):
        return any(entry == tag and firm for entry, firm in self.late)

    def oldest_weak(self, tag):
        return bool(self.late) and self.late[0] == (tag, False)

    def join(self, tag, expiry=False, firm=True):
        if len(self.late) == LATE_ENTRIES:
            _, pushed_firm = self.late.pop(0)
            if expiry and pushed_firm:
                self.owed = min(OWED_LIMIT, self.owed + 1)
        self.late.append((tag, firm))

    def mark(self, firm):
        self.late = [(entry, firm) for entry, _ in self.late]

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
            oldest = self.late.index((beat.tag, True))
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
            self.late = []
            self.join(tag)
            return self.own(Outcome("K"))

        # consumption, by the list bullets in their order
        self.fifo.pop(0)
        if equals_oldest_weak:
            del self.late[0]
            self.mark(firm=not matches)
            self.join(tag, firm=not matches)
        elif matches and self.refused:
            self.mark(firm=False)
            self.join(tag)
        elif matches:
            self.late = []
        else:
            self.late = [(entry, firm) for entry, firm in self.late if firm]
            self.join(tag)
        self.refused = False
        return self.own(Outcome("T", taken=beat) if matches else Outcome("M"))

    def own(self, outcome):
        # every weak entry is older than every firm entry
        firm = [firm for _, firm in self.late]
        assert firm == sorted(firm)
        self.owner = outcome
        return outcome


# ----------------------------------------------------------------------------
# Traffic
# ----------------------------------------------------------------------------
@dataclass
class Traffic:
    vectors: list
    beats: list
    own: list
    fault: str
    first: int
    extra_tag: tuple = None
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
    size = {"two": 2, "three": 3, "four": 4}[mode]
    pool = []
    while len(pool) < size:
        tag = fresh()
        if tag not in pool:
            pool.append(tag)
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


def draw_traffic(rng, fault, tag_mode, data_mode):
    """One run of PRIOR vectors, PRIOR-clear vectors between them and exactly one fault."""
    gens = [rng.randrange(4) for _ in range(CONTEXTS)]
    count = rng.randint(*PRIOR_VECTORS)
    tags = draw_tag_sequence(rng, count, tag_mode, gens)
    assert all(a != b for a, b in zip(tags, tags[1:]))

    # data of every beat
    by_tag = {}
    used = set()

    def fresh_data():
        while True:
            data = rng.getrandbits(48)
            if data not in used:
                used.add(data)
                return data

    def data_of(tag):
        if data_mode == "per_tag":
            if tag not in by_tag:
                by_tag[tag] = fresh_data()
            return by_tag[tag]
        return fresh_data()

    own = [Beat(tag, data_of(tag), index) for index, tag in enumerate(tags)]
    at = rng.randrange(1, count - 10)

    # PRIOR-clear vectors, one ahead of vector ``at`` for an extra beat
    clear_before = {j for j in range(1, count) if rng.random() < CLEAR_CHANCE}
    extra_tag = None
    if fault == "extra":
        clear_before.add(at)
        neighbours = [tags[j] for j in range(at - 2, at + 3) if 0 <= j < count]
        extra_tag = rng.choice(neighbours + [wrong_tag(rng, tags, at, gens)])
    vectors = []
    for index, tag in enumerate(tags):
        if index in clear_before:
            clear = extra_tag if fault == "extra" and index == at else rng.choice(tags + [None])
            if clear is None:
                ctx = rng.randrange(CONTEXTS)
                clear = ctx, rng.randrange(TONE_RANGE), gens[ctx]
            vectors.append((clear, False))
        vectors.append((tag, True))

    # the fault
    beats = list(own)
    owners = list(own)
    first = at
    if fault == "lost":
        del beats[at]
        owners[at] = None
    elif fault == "repeat":
        beats.insert(at + 1, Beat(own[at].tag, own[at].data, ("copy", at)))
        first = at + 1
    elif fault == "wrong":
        beats[at] = Beat(wrong_tag(rng, tags, at, gens), own[at].data, ("wrong", at))
        owners[at] = None
    else:
        beats.insert(at, Beat(extra_tag, data_of(extra_tag), ("extra", at)))
    return Traffic(vectors, beats, owners, fault, first, extra_tag, gens=gens)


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
    return f"{traffic.fault} at v{traffic.first}; vectors {vectors}; beats {beats}"


# ----------------------------------------------------------------------------
# Recovery paragraph of section 5.4
# ----------------------------------------------------------------------------
def alternate(tags, first, last):
    """Tags ``first`` to ``last`` take turns between two tags."""
    if first < 0 or last >= len(tags):
        return False
    return all(tags[j] == tags[j - 2] for j in range(first + 2, last + 1))


def same_beat(first, second):
    return first is not None and second is not None and (first.tag, first.data) == (second.tag, second.data)


def extra_beat(traffic):
    """The extra beat and the beat sent before it."""
    index = next(i for i, beat in enumerate(traffic.beats) if beat.owner == ("extra", traffic.first))
    return traffic.beats[index], traffic.beats[index - 1] if index else None


def exception_of(traffic):
    """The named exception that the traffic falls under, or None."""
    tags = traffic.prior_tags()
    v = traffic.first
    if traffic.fault == "lost" and v >= 1 and v + 1 < len(tags):
        if same_beat(traffic.own[v - 1], traffic.own[v + 1]):
            return "lost between equal beats"
    if traffic.fault == "extra":
        extra, sent_before = extra_beat(traffic)
        if same_beat(extra, sent_before) or same_beat(extra, traffic.own[v]):
            return "extra beat taken for a repeat"
        if traffic.extra_tag in tags[v : v + 2] and alternate(tags, v, v + 3):
            return "extra beat in an alternation"
    return None


def recovery_violations(traffic, outcomes):
    """Sentences of the recovery paragraph that the outcomes break."""
    prior_outcomes = [o for o, (_, prior) in zip(outcomes, traffic.vectors) if prior]
    tags = traffic.prior_tags()
    count = len(tags)
    v = traffic.first

    # a record tells beats apart only by tag and LLRs
    def taken_from(j, beat):
        taken = prior_outcomes[j].taken
        return prior_outcomes[j].status == OK and beat is not None and taken is not None \
            and (taken.tag, taken.data) == (beat.tag, beat.data)

    def takes_own(j):
        return taken_from(j, traffic.own[j])

    def takes_other(j):
        return prior_outcomes[j].status == OK and prior_outcomes[j].taken is not None

    records = {j for j in range(count) if prior_outcomes[j].status == PRIOR}
    broken = []
    before = [j for j in range(v) if not takes_own(j)]
    if before:
        broken.append(f"vectors {before} ahead of v do not take their own beats")
    kind = exception_of(traffic)

    def one_beat_bounds():
        # one wrong or extra beat, the repeat taken for a stray beat included
        if len(records) > 2 or not records <= set(range(v, v + 4)):
            broken.append(f"PRIOR records {sorted(records)}, expected at most two among v to v + 3, v = {v}")
        middle = [j for j in range(v, min(v + 3, count)) if j not in records and not takes_other(j)]
        if middle:
            broken.append(f"vectors {middle} of v to v + 2 neither get PRIOR nor take a beat with OK")
        if v + 3 < count and v + 3 not in records and not takes_own(v + 3):
            broken.append(f"vector v + 3 = {v + 3} gets no PRIOR record and does not take its own beat")
        later = [j for j in range(v + 4, count) if not takes_own(j)]
        if later:
            broken.append(f"vectors {later} from v + 4 on do not take their own beats")

    if kind is None and traffic.fault in ("lost", "repeat"):
        if records != {v}:
            broken.append(f"PRIOR records {sorted(records)}, expected only v = {v}")
        others = [j for j in range(v + 1, count) if not takes_own(j)]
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
        others = [j for j in range(v, count) if j not in records and not takes_own(j)]
        if others:
            broken.append(f"vectors {others} from v on neither get the PRIOR record nor take their own beats")
    elif kind == "lost between equal beats" and alternate(tags, v - 1, v + 2):
        # only the record of v is stated, the streams may stay unpaired until reset
        if v not in records:
            broken.append(f"v = {v} gets no PRIOR record")
    elif kind == "lost between equal beats":
        if records != {v, v + 1}:
            broken.append(f"PRIOR records {sorted(records)}, expected those of v and v + 1, v = {v}")
        others = [j for j in range(v + 2, count) if not takes_own(j)]
        if others:
            broken.append(f"vectors {others} from v + 2 on do not take their own beats")
    else:
        extra, _ = extra_beat(traffic)
        holder = v if traffic.extra_tag == tags[v] else v + 1
        other = v + 1 if holder == v else v
        if not taken_from(holder, extra):
            broken.append(f"vector {holder} does not take the extra beat with OK")
        if other not in records:
            broken.append(f"vector {other} gets no PRIOR record")
        breaker = next((j for j in range(v + 2, count) if tags[j] != tags[j - 2]), count)
        chain = [j for j in range(v + 2, breaker) if not taken_from(j, traffic.own[j - 2])]
        if chain:
            broken.append(f"vectors {chain} do not take the beat of the vector two before")
        if breaker < count and breaker not in records:
            broken.append(f"vector {breaker}, which breaks the alternation, gets no PRIOR record")
        if records != {other} | ({breaker} if breaker < count else set()):
            broken.append(f"PRIOR records {sorted(records)}")
        later = [j for j in range(breaker + 1, count) if not takes_own(j)]
        if later:
            broken.append(f"vectors {later} after the break do not take their own beats")
    return broken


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
        compared[traffic.fault] += 1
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
        assert not found, describe(traffic) + f"; stall {traffic.stall}\n" + "\n".join(found[:6])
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
        broken = recovery_violations(traffic, outcomes)
        assert not broken, describe(traffic) + "\n" + "\n".join(broken)
        kind = exception_of(traffic) or "general"
        if kind == "lost between equal beats" and alternate(traffic.prior_tags(), traffic.first - 1, traffic.first + 2):
            kind += ", alternating"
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


def recovered_from(traffic):
    """First vector with PRIOR set from which the recovery paragraph has every
    vector take its own beat, or None where it states no such vector."""
    tags = traffic.prior_tags()
    v = traffic.first
    kind = exception_of(traffic)
    if kind == "lost between equal beats":
        return None if alternate(tags, v - 1, v + 2) else v + 2
    if kind == "extra beat in an alternation":
        breaker = next((j for j in range(v + 2, len(tags)) if tags[j] != tags[j - 2]), None)
        return None if breaker is None else breaker + 1
    return v + 4


def stall_after_recovery(rng, traffic):
    """Hold back the beats of PRIOR vectors ``first`` to ``last``, all after the
    recovery, until ``last`` has been admitted. None when there is no room."""
    recovered = recovered_from(traffic)
    count = len(traffic.own)
    if recovered is None or recovered + 2 > count:
        return None
    first = rng.randrange(recovered, count - 1)
    last = min(count - 2, first + rng.randrange(9))
    prior_positions = [i for i, (_, prior) in enumerate(traffic.vectors) if prior]
    start = next(i for i, beat in enumerate(traffic.beats) if beat is traffic.own[first])
    traffic.stall = (start, prior_positions[last] + 1)
    return first, last


def stall_violations(traffic, outcomes, first, last):
    """Vectors from the recovery on that neither take their own beat nor, within the
    stall, expire without a beat while their beat is dropped."""
    prior_outcomes = [o for o, (_, prior) in zip(outcomes, traffic.vectors) if prior]
    taken = {id(o.taken) for o in outcomes if o.taken is not None}
    broken = []
    for j in range(recovered_from(traffic), len(prior_outcomes)):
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
        stall = stall_after_recovery(rng, traffic)
        if stall is None:
            continue
        outcomes = reference_run(traffic)
        broken = stall_violations(traffic, outcomes, *stall)
        assert not broken, describe(traffic) + f"; stall of {stall}\n" + "\n".join(broken)
        found = differences(traffic, outcomes, *model_run(traffic))
        assert not found, describe(traffic) + f"; stall of {stall}\n" + "\n".join(found[:6])
        seen["runs"] += 1
        seen["expiries"] += stall[1] - stall[0] + 1
        seen["past the list"] += stall[1] - stall[0] + 1 > LATE_ENTRIES
    assert seen["runs"] >= 300 and seen["expiries"] >= 1000 and seen["past the list"] >= 100


# ----------------------------------------------------------------------------
# Worked examples of section 5.4
# ----------------------------------------------------------------------------
def plain_traffic(tags, fault, at, extra_tag=None):
    own = [Beat(tag, 0x100 + index, index) for index, tag in enumerate(tags)]
    beats = list(own)
    owners = list(own)
    first = at
    vectors = [(tag, True) for tag in tags]
    if fault == "lost":
        del beats[at]
        owners[at] = None
    elif fault == "repeat":
        beats.insert(at + 1, Beat(own[at].tag, own[at].data, ("copy", at)))
        first = at + 1
    else:
        beats.insert(at, Beat(extra_tag, 0x200, ("extra", at)))
        vectors.insert(at, (extra_tag, False))
    return Traffic(vectors, beats, owners, fault, first, extra_tag)


def test_extra_beat_equal_to_the_beat_of_v():
    # A B A B C D E with the extra beat a copy of the beat of v in tag and LLRs.
    # v takes the extra beat, the beat of v repeats it and v + 1 consumes it
    # with a PRIOR record, and the beat of v + 1 is dropped as late.
    tags = [(0, tone, 0) for tone in (0, 1, 0, 1, 2, 3, 4)]
    traffic = plain_traffic(tags, "extra", 0, extra_tag=tags[0])
    traffic.beats[0].data = traffic.own[0].data
    outcomes = reference_run(traffic)
    assert exception_of(traffic) == "extra beat taken for a repeat"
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
    traffic = plain_traffic(tags, "extra", 2, extra_tag=tags[1])
    traffic.beats[2].data = traffic.own[1].data
    outcomes = reference_run(traffic)
    assert exception_of(traffic) == "extra beat taken for a repeat"
    assert not recovery_violations(traffic, outcomes)
    assert not differences(traffic, outcomes, *model_run(traffic))
    assert [o.line() for o in outcomes] == ["T 0", "T 0", "-", "M 1", "T 0", "T 0", "T 0", "T 0", "T 0"]
    assert [o.taken.owner for o in outcomes if o.kind == "T"] == [0, 1, 3, 4, 5, 6, 7]


def test_worked_examples():
    tags = [(0, tone, 0) for tone in range(10)]
    lines = [o.line() for o in reference_run(plain_traffic(tags, "lost", 3))]
    assert lines[2:6] == ["T 0", "K 0", "T 0", "T 0"]
    lines = [o.line() for o in reference_run(plain_traffic(tags, "repeat", 3))]
    assert lines[2:7] == ["T 0", "T 0", "M 1", "T 0", "T 0"]
    traffic = plain_traffic(tags, "extra", 3, extra_tag=tags[4])
    outcomes = [o for o in reference_run(traffic) if o.kind != "-"]
    assert [o.line() for o in outcomes[2:8]] == ["T 0", "K 0", "T 0", "M 2", "T 0", "T 0"]
    assert outcomes[4].taken.owner == ("extra", 3)


# ----------------------------------------------------------------------------
# Five traffics that the previous rule left unpaired
# ----------------------------------------------------------------------------
def case_run(name, lengths, bases, layout, fault, at):
    """Full-flow run of ``layout`` (context, tone, tlast, PRIOR per vector) with one fault on
    PRIOR vector ``at``, which is a repeated beat, or for ``extra`` a beat for the PRIOR-clear
    vector in front of it. Returns the traffic and the model's records and pairing lines."""
    case = CASES.Case(name)
    links = [CASES.Link(case, 1, [CASES.QPSK], 12.0, length) for length in lengths]

    def program(ctx, spec, _):
        link, k, m = spec
        case.program(ctx, link, k=k, m=m, base=bases[ctx], arm_gen=0)

    CASES.write_ready(case, [(link, 1, 0) for link in links], program, HOLD_LIMIT)

    vectors, own, beats = [], [], []
    for ctx, tone, tlast, prior in layout:
        _, y = links[ctx].draw(1, np.array([tone]))
        llrs = case.rng.integers(-128, 128, (case.build.nss_max, top.LABEL_BITS))
        case.vec_raw(ctx, tone, 0, y[0], tlast, lanes=links[ctx].nrx, prior=prior)
        tag = (ctx, tone, 0)
        vectors.append((tag, prior))
        if prior:
            beat = Beat(tag, top.prior_word(llrs, case.build), len(own))
            own.append(beat)
            beats.append(beat)
            if fault == "repeat" and beat.owner == at:
                beats.append(Beat(tag, beat.data, ("copy", at)))
        elif fault == "extra" and len(own) == at:
            beats.append(Beat(tag, top.prior_word(llrs, case.build), ("extra", at)))
    for beat in beats:
        case.prior_beat(*beat.tag, top.prior_llrs(beat.data, case.build))

    first = at + 1 if fault == "repeat" else at
    extra_tag = next((tag for tag, prior in vectors if not prior), None)
    traffic = Traffic(vectors, beats, own, fault, first, extra_tag)
    records, _, model = top.run_checked(case.apb, case.chan, case.vec, case.build, 1, case.prior)
    lines = [make_case.pairing_line(entry) for entry in model.pairing]
    return traffic, records, lines


def packets(tones, count, prior=lambda tone: True):
    """``count`` vectors of context 0 on ``tones`` in turn, tlast on the last tone of each turn."""
    return [(0, tones[i % len(tones)], i % len(tones) == len(tones) - 1, prior(tones[i % len(tones)]))
            for i in range(count)]


FIVE_CASES = {
    "one_context_two_tones": ([2], [0], packets([0, 1], CASE_VECTORS), "repeat", 7),
    "two_contexts_by_turns": ([8, 8], [0, 16], [(i % 2, 5, True, True) for i in range(CASE_VECTORS)], "repeat", 7),
    "prior_on_half_the_tones": ([4], [0], packets([0, 1, 2, 3], CASE_VECTORS, lambda tone: tone in (0, 2)),
                                "repeat", 7),
    "packets_in_two_orders": ([4], [0], [(0, tone, k == 3, True) for p in range(CASE_VECTORS // 4)
                                         for k, tone in enumerate((0, 1, 2, 3) if p % 2 == 0 else (1, 3, 0, 2))],
                              "repeat", 6),
    "beat_for_a_prior_clear_vector": ([3], [0], packets([0, 1, 2], 3) + [(0, 1, False, False)]
                                      + packets([0, 1, 2], CASE_VECTORS - 4), "extra", 3),
}

# PRIOR records and the PRIOR vector that takes the extra beat, by the prototype of the new rule
FIVE_CASE_OUTCOMES = {
    "one_context_two_tones": ({8}, None),
    "two_contexts_by_turns": ({8}, None),
    "prior_on_half_the_tones": ({8}, None),
    "packets_in_two_orders": ({7}, None),
    "beat_for_a_prior_clear_vector": ({3, 5}, 4),
}


@pytest.mark.parametrize("name", FIVE_CASES)
def test_five_cases_pair_again(name):
    lengths, bases, layout, fault, at = FIVE_CASES[name]
    traffic, records, lines = case_run(f"pairing_fault_{name}", lengths, bases, layout, fault, at)
    outcomes = reference_run(traffic, expire=False)
    assert outcomes is not None
    assert not recovery_violations(traffic, outcomes)

    # outcome of the prototype
    prior_outcomes = [o for o, (_, prior) in zip(outcomes, traffic.vectors) if prior]
    records_at, holder = FIVE_CASE_OUTCOMES[name]
    assert {j for j, o in enumerate(prior_outcomes) if o.status == PRIOR} == records_at
    for j, outcome in enumerate(prior_outcomes):
        if j == holder:
            assert outcome.status == OK and outcome.taken.owner == ("extra", at)
        elif j not in records_at:
            assert outcome.status == OK and outcome.taken is traffic.own[j]

    # the model's records
    found = differences(traffic, outcomes, lines, records)
    assert not found, "\n".join(found[:6])
    assert [(r.ctx, r.tone, r.gen) for r in records] == [tag for tag, _ in traffic.vectors]
