# ----------------------------------------------------------------------------
# test_prior_stream.py: pairing and registers of the prior stream model
# ----------------------------------------------------------------------------
import random
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import make_case, top  # noqa: E402

CASES = make_case.load_cases()
OK, NOCHAN, HOLD, PRIOR = top.OK, top.NOCHAN, top.HOLD, top.PRIOR

# seed of the vector order of the two-context stream
TWO_CTX_ORDER = "prior_two_ctx_interleave"
TWO_CTX_VECTORS = 240
TWO_CTX_PACKETS = (4, 3)

# tones of the long stall repeat with this period
LONG_STALL_PERIOD = 32

# hold limit and vector count of the recovery traffic
RECOVERY_HOLD_LIMIT = 500
RECOVERY_VECTORS = 80


def run_case(name):
    """Records and pairing of every phase of a scenario."""
    case = CASES.SCENARIOS[name](name)
    records, pairing = [], []
    for apb, chan, vec, prior in make_case.case_phases(case):
        phase, _, model = top.run(apb, chan, vec, case.build, prior)
        records += phase
        pairing += model.pairing
    return case, records, pairing


def statuses(records):
    return [r.status for r in records]


# ----------------------------------------------------------------------------
# Streams of one or two QPSK contexts
# ----------------------------------------------------------------------------
def setup(name, lengths, hold_limit=0):
    """Contexts of NSS 1, QPSK, K 1, M 0 and the given LENGTHs, all READY."""
    case = CASES.Case(name)
    links = [CASES.Link(case, 1, [CASES.QPSK], 12.0, length) for length in lengths]
    CASES.prior_setup(case, [(link, 1, 0) for link in links], hold_limit=hold_limit)
    return case, links


def vector(case, link, ctx, tone, tlast=False, prior=True, gen=0):
    """A vector with random a priori LLRs for its beat."""
    _, y = link.draw(1, np.array([tone]))
    llrs = case.rng.integers(-128, 128, (case.build.nss_max, top.LABEL_BITS))
    return {"ctx": ctx, "tone": tone, "gen": gen, "tlast": tlast, "prior": prior, "y": y[0],
            "llrs": llrs, "lanes": link.nrx}


def tag(item):
    return item["ctx"], item["tone"], item["gen"]


def send_vectors(case, items):
    for item in items:
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"],
                     prior=item["prior"])


def send_beats(case, beats):
    """Beats of items, each carrying prior_tlast with its vector's tlast."""
    for item in beats:
        case.prior_beat(item["ctx"], item["tone"], item["gen"], item["llrs"], item["tlast"])


def wrong_gen(item):
    """The item's beat with the next generation, which no vector of the stream has."""
    return {**item, "gen": (item["gen"] + 1) & 3}


def stall(name, tones, expired, hold_limit=32, length=16):
    """One context of LENGTH ``length`` and PRIOR vectors on ``tones``. The vectors at
    indices ``expired`` wait for beats held back until they have expired."""
    case, (link,) = setup(name, [length], hold_limit)
    items = [vector(case, link, 0, tone) for tone in tones]
    send_vectors(case, items[: expired.stop])
    case.vec_post("expired")
    send_vectors(case, items[expired.stop :])
    send_beats(case, items[: expired.start])
    case.prior_wait("expired")
    return case, items


def run(case, orders=2):
    records, _, model = top.run_checked(case.apb, case.chan, case.vec, case.build, orders, case.prior)
    return records, model


def expect(records, items, prior_records, taken=None):
    """PRIOR records exactly at ``prior_records``, every other record OK with its own beat
    or with the LLRs that ``taken`` gives for its index."""
    taken = taken or {}
    assert len(records) == len(items)
    want = [PRIOR if i in prior_records else OK for i in range(len(items))]
    assert statuses(records) == want
    for index, (record, item) in enumerate(zip(records, items)):
        assert tag(item) == (record.ctx, record.tone, record.gen)
        if record.status != OK:
            continue
        if item["prior"]:
            assert np.array_equal(record.prior, taken.get(index, item["llrs"]))
        else:
            assert record.prior is None


def kinds(model):
    return [make_case.pairing_line(entry) for entry in model.pairing]


def packets(name, count, hold_limit=64):
    """One context of LENGTH 32 and ``count`` packets of four PRIOR vectors, packet p on tones
    4(p mod 8) to 4(p mod 8) + 3."""
    case, (link,) = setup(name, [32], hold_limit)
    items = [vector(case, link, 0, 4 * (p % 8) + k, tlast=k == 3) for p in range(count) for k in range(4)]
    return case, link, items


def two_contexts(name):
    """Contexts 0 and 1 of LENGTH 4, packets of four and three PRIOR vectors, interleaved
    vector by vector in a fixed random order."""
    case, links = setup(name, [4, 4])
    order = [0] * TWO_CTX_VECTORS + [1] * TWO_CTX_VECTORS
    random.Random(TWO_CTX_ORDER).shuffle(order)
    used = [0, 0]
    items = []
    for ctx in order:
        i = used[ctx]
        used[ctx] += 1
        items.append(vector(case, links[ctx], ctx, i % 4, tlast=(i + 1) % TWO_CTX_PACKETS[ctx] == 0))
    # neighbouring PRIOR vectors differ in their tags, as the expectations below need
    assert all(tag(a) != tag(b) for a, b in zip(items, items[1:]))
    return case, items


# ----------------------------------------------------------------------------
# Lost, repeated and wrong beats (Interface Specification, section 5.4)
# ----------------------------------------------------------------------------
def test_lost_last_beat_of_a_packet_gives_one_prior_record():
    case, _, items = packets("lost_last_beat", 40)
    send_vectors(case, items)
    send_beats(case, items[:3] + items[4:])
    records, model = run(case)
    # vector 3 meets the beat of vector 4 and refuses it, and vector 4 consumes it
    expect(records, items, {3})
    assert kinds(model)[:6] == ["T 0", "T 0", "T 0", "K 0", "T 0", "T 0"]
    assert not model.prior_fifo and not model.late and not model.owed


def test_repeated_last_beat_of_a_packet_gives_one_prior_record():
    case, _, items = packets("repeated_last_beat", 40)
    send_vectors(case, items)
    send_beats(case, items[:4] + items[3:])
    records, model = run(case)
    # the copy repeats, so vector 4 consumes it with a PRIOR record and
    # joins the list, and beat 4 is late
    expect(records, items, {4})
    assert kinds(model)[:7] == ["T 0", "T 0", "T 0", "T 0", "M 1", "T 0", "T 0"]
    assert not model.prior_fifo and not model.late and not model.owed


def test_lost_beat_without_hold_limit_answers_every_vector():
    case, _, items = packets("lost_beat_no_limit", 12, hold_limit=0)
    case.write(top.HOLD_LIMIT, 0)
    send_vectors(case, items)
    send_beats(case, items[:3] + items[4:])
    records, model = run(case)
    assert model.hold_limit == 0
    expect(records, items, {3})
    assert "N 0" not in kinds(model)


def test_two_contexts_lost_ninth_beat():
    case, items = two_contexts("two_ctx_lost")
    send_vectors(case, items)
    send_beats(case, items[:8] + items[9:])
    records, model = run(case, orders=1)
    expect(records, items, {8})
    assert kinds(model)[7:10] == ["T 0", "K 0", "T 0"]


def test_two_contexts_wrong_tag():
    case, items = two_contexts("two_ctx_wrong_tag")
    send_vectors(case, items)
    send_beats(case, items[:8] + [wrong_gen(items[8])] + items[9:])
    records, model = run(case, orders=1)
    # the wrong beat is refused by vector 8 and consumed by vector 9, whose own beat is late
    expect(records, items, {8, 9})
    assert kinds(model)[7:11] == ["T 0", "K 0", "M 1", "T 0"]


def test_two_contexts_extra_beat_for_prior_clear_vector():
    case, items = two_contexts("two_ctx_extra_beat")
    items[8]["prior"] = False
    assert tag(items[10]) != tag(items[8])
    send_vectors(case, items)
    send_beats(case, items)
    records, model = run(case, orders=1)
    # vectors 9 and 10 meet the beat of vector 8, and their own beats are late
    expect(records, items, {9, 10})
    assert kinds(model)[7:12] == ["T 0", "-", "K 0", "M 2", "T 0"]


def test_expiry_after_refusals_keeps_every_entry():
    case, (link,) = setup("late_push_out", [16], hold_limit=32)
    items = [vector(case, link, 0, tone) for tone in range(10)]
    send_vectors(case, items[:4])
    case.vec_post("expired")
    send_vectors(case, items[4:])
    send_beats(case, items[:1] + [wrong_gen(items[1])])
    case.prior_wait("expired")
    send_beats(case, items[1:2] + items[4:])
    records, model = run(case)
    # vectors 1 and 2 take the wrong beat and vector 3 expires without one,
    # three entries in a list of four. The beat of vector 1 is late and
    # takes its entry, and vector 4 consumes its own beat.
    expect(records, items, {1, 2, 3})
    assert kinds(model)[:6] == ["T 0", "K 0", "M 0", "N 1", "T 0", "T 0"]


def test_mismatch_push_out_owes_no_beat():
    case, items = stall("mismatch_push_out", range(12), range(1, 5))
    stray = wrong_gen(items[5])
    send_beats(case, [stray] + items[7:])
    records, model = run(case)
    # four expiries fill the list, and vectors 5 and 6 push out two entries
    # with the stray beat. Those refusals owe nothing, so vector 7 consumes
    # its own beat.
    expect(records, items, {1, 2, 3, 4, 5, 6})
    assert kinds(model)[:8] == ["T 0", "N 0", "N 0", "N 0", "N 0", "K 0", "M 0", "T 0"]
    assert model.late == [] and model.owed == 0


def test_late_drop_takes_every_older_entry():
    case, (link,) = setup("late_older_entries", [32])
    items = [vector(case, link, 0, tone) for tone in range(12)]
    send_vectors(case, items)
    send_beats(case, items[:1] + [wrong_gen(items[1])] + [items[2], items[1]] + items[3:])
    records, model = run(case)
    # the drop of beat 2 also takes vector 1 off the list, so beat 1 is met
    # by vectors 3 and 4, after which beats 3 and 4 are late
    expect(records, items, {1, 2, 3, 4})
    assert kinds(model)[:6] == ["T 0", "K 0", "M 1", "K 0", "M 2", "T 0"]


def test_prior_tlast_takes_no_part():
    case, _, items = packets("prior_tlast_free", 6)
    send_vectors(case, items)
    beats = [{**item, "tlast": i % 3 == 0} for i, item in enumerate(items)]
    send_beats(case, beats[:5] + beats[6:])
    records, model = run(case)
    expect(records, items, {5})
    assert kinds(model)[4:7] == ["T 0", "K 0", "T 0"]


# ----------------------------------------------------------------------------
# Overflow, equal entries and refused beats that match
# ----------------------------------------------------------------------------
def test_stall_of_six_expiries_owes_two_beats():
    case, items = stall("six_expiries", range(12), range(2, 8))
    send_beats(case, items[2:])
    records, model = run(case)
    # vectors 2 to 7 expire: the list keeps 4 to 7, and the two entries
    # pushed out owe two beats. Beats 2 and 3 are dropped on the count, 4 to
    # 7 on their entries, and vector 8 consumes its own beat.
    expect(records, items, set(range(2, 8)))
    assert kinds(model)[:9] == ["T 0", "T 0"] + ["N 0"] * 5 + ["N 6", "T 0"]
    assert not model.late and not model.owed and not model.prior_fifo
    assert not model.contexts[0].failed


def test_owed_count_drops_a_beat_on_the_list():
    case, items = stall("six_expiries_lost", range(12), range(2, 8))
    send_beats(case, items[3:])
    records, model = run(case)
    # beat 2 is lost: beats 3 and 4 lower the count to zero, beat 4 although
    # it equals an entry, which stays. Beat 5 takes the entries of 4 and 5,
    # beats 6 and 7 the rest, and vector 8 consumes its own beat.
    expect(records, items, set(range(2, 8)))
    assert kinds(model)[:9] == ["T 0", "T 0"] + ["N 0"] * 5 + ["N 5", "T 0"]
    assert not model.late and not model.owed and not model.prior_fifo


def long_stall(name):
    """Tones that repeat every 32 vectors and a stall of 40 expiries, vectors 2 to 41."""
    return stall(name, [i % LONG_STALL_PERIOD for i in range(74)], range(2, 42), hold_limit=128,
                 length=LONG_STALL_PERIOD)


def test_long_stall_with_repeating_tags_recovers():
    case, items = long_stall("long_stall_repeats")
    send_beats(case, items[2:])
    records, model = run(case)
    # The list keeps vectors 38 to 41 and the count owes 36 beats. Beats 2
    # to 37 are dropped on the count, beats 6 to 9 too although they equal
    # the entries of 38 to 41, and beats 38 to 41 on the entries. Vector 42
    # and every later vector consume their own beats.
    expect(records, items, set(range(2, 42)))
    assert kinds(model) == ["T 0"] * 2 + ["N 0"] * 39 + ["N 40"] + ["T 0"] * 32
    assert not model.late and not model.owed and not model.prior_fifo
    assert not model.contexts[0].failed


def test_two_stray_beats_in_a_row_recover():
    case, (link,) = setup("two_stray_beats", [16])
    items = [vector(case, link, 0, tone) for tone in range(12)]
    strays = [vector(case, link, 0, tone) for tone in (12, 13)]
    send_vectors(case, items)
    send_beats(case, items[:2] + strays + items[2:])
    records, model = run(case)
    # Vectors 2 and 3 take the first stray and 4 and 5 the second. The
    # refusals keep the firm entries, so the list holds 2 to 5, beats 2 to 5
    # are dropped and vector 6 consumes its own.
    expect(records, items, {2, 3, 4, 5})
    assert kinds(model)[:7] == ["T 0", "T 0", "K 0", "M 0", "K 0", "M 4", "T 0"]


def test_beats_of_two_prior_clear_vectors_recover():
    case, (link,) = setup("two_clear_beats", [16])
    items = [vector(case, link, 0, tone) for tone in range(12)]
    items[2]["prior"] = items[3]["prior"] = False
    send_vectors(case, items)
    send_beats(case, items)
    records, model = run(case)
    # vectors 4 to 7 take beats 2 and 3, and their own beats are late
    expect(records, items, {4, 5, 6, 7})
    assert kinds(model)[:9] == ["T 0", "T 0", "-", "-", "K 0", "M 0", "K 0", "M 4", "T 0"]


def test_wrong_tag_of_the_next_vector_gives_one_prior_record():
    case, (link,) = setup("wrong_tag_next", [16])
    items = [vector(case, link, 0, tone) for tone in range(12)]
    send_vectors(case, items)
    send_beats(case, items[:2] + [{**items[2], "tone": items[3]["tone"]}] + items[3:])
    records, model = run(case)
    # vector 2 refuses the beat, vector 3 consumes it as its own and joins
    # the list, so beat 3 is dropped as late
    expect(records, items, {2}, taken={3: items[2]["llrs"]})
    assert kinds(model)[:5] == ["T 0", "T 0", "K 0", "T 1", "T 0"]


def test_refused_beat_that_matches_drops_its_copy():
    case, (link,) = setup("refused_match_copy", [16])
    items = [vector(case, link, 0, tone) for tone in range(12)]
    send_vectors(case, items)
    send_beats(case, items[:2] + [items[3], items[3]] + items[4:])
    records, model = run(case)
    # beat 2 is lost and beat 3 sent twice: vector 2 refuses beat 3, vector
    # 3 consumes it and joins the list, and the copy is dropped as late
    expect(records, items, {2})
    assert kinds(model)[:5] == ["T 0", "T 0", "K 0", "T 1", "T 0"]


def test_equal_entries_drop_the_oldest():
    case, items = stall("equal_entries", [0, 1, 2, 2, 3, 4, 5, 6], range(2, 4))
    send_beats(case, items[2:])
    records, model = run(case)
    # vectors 2 and 3 share a tag and expire: beat 2 takes the older entry
    # alone, beat 3 the other, and vector 4 consumes its own beat
    expect(records, items, {2, 3})
    assert kinds(model)[:5] == ["T 0", "T 0", "N 0", "N 2", "T 0"]


def test_owed_count_saturates():
    model = top.Model()
    for index in range(top.LATE_DEPTH + top.OWED_MAX + 1):
        model.admit(top.make_tuser(0, index % 16, 0, prior=True), 0, 0, PRIOR, beat=False)
    assert model.owed == top.OWED_MAX
    assert [tone for (_, tone, _), _ in model.late] == [(top.OWED_MAX + i + 1) % 16 for i in range(top.LATE_DEPTH)]
    assert not any(weak for _, weak in model.late)
    # while the count is not zero every beat lowers it, one on an entry too
    model.prior_beat(top.make_tuser(1, 0, 0), 0, 0)
    for _ in range(top.OWED_MAX - 1):
        model.prior_beat(top.make_tuser(*model.late[1][0]), 0, 0)
        assert len(model.late) == top.LATE_DEPTH
    assert model.owed == 0
    # then a beat on an entry takes it and the older one
    model.prior_beat(top.make_tuser(*model.late[1][0]), 0, 0)
    assert model.owed == 0 and len(model.late) == top.LATE_DEPTH - 2
    assert model.prior_fifo == [] and model.pairing[-1] == ["N", top.OWED_MAX + 1]


# ----------------------------------------------------------------------------
# Expiry
# ----------------------------------------------------------------------------
def test_expiry_without_beat_makes_the_beat_late():
    case, (link,) = setup("expiry_late_beat", [16], hold_limit=32)
    items = [vector(case, link, 0, tone, tlast=tone == 5) for tone in range(12)]
    send_vectors(case, items[:6])
    case.vec_post("expired")
    send_vectors(case, items[6:])
    send_beats(case, items[:5])
    case.prior_wait("expired")
    send_beats(case, items[5:])
    records, model = run(case)
    # the generation does not fail, so the vectors after it are detected
    expect(records, items, {5})
    assert kinds(model)[4:7] == ["T 0", "N 1", "T 0"]
    assert not model.contexts[0].failed


def test_expiry_with_beat_takes_it():
    case, (link,) = setup("expiry_with_beat", [8], hold_limit=32)
    spare = CASES.Link(case, 1, [CASES.QPSK], 12.0, 8)
    # context 1 is never written, so its vectors wait with their beats in the FIFO
    before = [vector(case, link, 0, tone) for tone in range(3)]
    held = [vector(case, spare, 1, tone) for tone in range(2)]
    after = [vector(case, link, 0, tone) for tone in range(3, 6)]
    items = before + held + after
    send_vectors(case, items)
    send_beats(case, items)
    records, model = run(case)
    assert statuses(records) == [OK] * 3 + [HOLD, NOCHAN] + [OK] * 3
    assert kinds(model) == ["T 0"] * 8
    assert model.contexts[1].failed and model.contexts[1].failed_gen == 0


def test_expiry_with_mismatched_beat_fails_the_generation():
    case, (link,) = setup("expiry_mismatch", [8], hold_limit=32)
    spare = CASES.Link(case, 1, [CASES.QPSK], 12.0, 8)
    held = [vector(case, spare, 1, tone) for tone in range(3)]
    after = [vector(case, link, 0, tone) for tone in range(3)]
    items = held[:2] + after + held[2:]
    send_vectors(case, items)
    send_beats(case, [wrong_gen(held[0])] + held[1:2] + after + held[2:])
    records, model = run(case)
    # the expired vector refuses the wrong beat: a PRIOR record in place of
    # HOLD, and the generation fails all the same. The next vector consumes
    # the refused beat, and its own beat is late.
    assert statuses(records) == [PRIOR, PRIOR, OK, OK, OK, NOCHAN]
    assert kinds(model) == ["K 0", "M 1", "T 0", "T 0", "T 0", "T 0"]
    assert model.contexts[1].failed
    assert model.counters["hold"] == 0 and model.counters["prior"] == 2


# ----------------------------------------------------------------------------
# Repeat marks and weak entries
# ----------------------------------------------------------------------------
def ready_model():
    model = top.Model()
    for c in model.contexts:
        c.state = top.READY
    return model


def offer_beat(model, beat_tag, data):
    assert model.prior_beat(top.make_tuser(*beat_tag), 0, data)


def offer_vector(model, vector_tag):
    tuser = top.make_tuser(*vector_tag, prior=True)
    assert model.vec_decision(tuser) == OK
    model.admit(tuser, 0, 0, OK)
    return model.records[-1]


def expire(model, vector_tag):
    """A vector that expires without a beat."""
    tuser = top.make_tuser(*vector_tag, prior=True)
    assert model.vec_decision(tuser) == "held"
    model.admit(tuser, 0, 0, OK, beat=False)


def test_repeat_mark_compares_tag_and_data():
    model = ready_model()
    offer_beat(model, (0, 1, 0), 7)
    offer_beat(model, (0, 1, 0), 7)
    offer_beat(model, (0, 1, 0), 8)
    offer_beat(model, (1, 1, 0), 8)
    # only the copy of the beat accepted last before it repeats
    assert [beat[3] for beat in model.prior_fifo] == [False, True, False, False]


def test_repeat_mark_spans_a_consumed_beat():
    model = ready_model()
    offer_beat(model, (0, 1, 0), 7)
    offer_vector(model, (0, 1, 0))
    offer_beat(model, (0, 1, 0), 7)
    # the copy repeats although its original has left the FIFO
    assert model.prior_fifo[0][3] and model.head_suspect()


def test_reset_clears_the_last_beat():
    # without a reset the copy is suspect, so vector 1 consumes it with a
    # PRIOR record and beat 1 is late
    model = ready_model()
    offer_beat(model, (0, 0, 0), 7)
    offer_vector(model, (0, 0, 0))
    offer_beat(model, (0, 0, 0), 7)
    offer_beat(model, (0, 1, 0), 8)
    assert offer_vector(model, (0, 1, 0)).status == PRIOR
    assert [kind for kind, _ in model.pairing] == ["T", "M"]
    assert model.prior_fifo == [] and not model.refused

    # after a reset the same beat is the first and does not repeat, so
    # vector 1 refuses it and vector 0 of the next round consumes it
    model.reset()
    assert model.last_beat is None
    for c in model.contexts:
        c.state = top.READY
    offer_beat(model, (0, 0, 0), 7)
    assert not model.prior_fifo[0][3] and not model.head_suspect()
    assert offer_vector(model, (0, 1, 0)).status == PRIOR
    assert model.refused and len(model.prior_fifo) == 1
    assert offer_vector(model, (0, 0, 0)).status == OK
    assert [kind for kind, _ in model.pairing] == ["K", "T"]


def test_suspect_repeat_is_consumed_not_refused():
    model = ready_model()
    for tone in range(3):
        offer_beat(model, (0, tone, 0), tone)
    offer_beat(model, (0, 2, 0), 2)
    for tone in range(3):
        offer_vector(model, (0, tone, 0))
    assert model.head_suspect() and not model.late

    # vector 3 meets the copy of beat 2: consumed with a PRIOR record, never
    # left refused, and its own beat is late when it arrives
    assert offer_vector(model, (0, 3, 0)).status == PRIOR
    assert not model.refused and model.prior_fifo == []
    assert model.late == [((0, 3, 0), False)]
    offer_beat(model, (0, 3, 0), 3)
    offer_beat(model, (0, 4, 0), 4)
    assert model.late == [] and len(model.prior_fifo) == 1
    assert offer_vector(model, (0, 4, 0)).status == OK
    assert model.pairing == [["T", 0]] * 3 + [["M", 1], ["T", 0]]


def test_suspect_weak_entry_is_consumed_not_refused():
    model = ready_model()
    # beat X carries the tag of vector 4 and stands before beat 3
    for tone in range(3):
        offer_beat(model, (0, tone, 0), tone)
    offer_beat(model, (0, 4, 0), 99)
    for tone in range(3):
        offer_vector(model, (0, tone, 0))

    # vector 3 refuses X, and vector 4 consumes it as its own
    assert offer_vector(model, (0, 3, 0)).status == PRIOR
    assert model.refused and model.late == [((0, 3, 0), False)]
    record = offer_vector(model, (0, 4, 0))
    assert record.status == OK
    assert np.array_equal(record.prior, top.prior_llrs(99, top.DEFAULT))
    assert model.late == [((0, 3, 0), True), ((0, 4, 0), False)]

    # beat 3 equals the oldest entry, a weak one: suspect, so vector 5
    # consumes it, the entry leaves and the rest turns firm
    offer_beat(model, (0, 3, 0), 3)
    assert model.head_suspect()
    assert offer_vector(model, (0, 5, 0)).status == PRIOR
    assert not model.refused and model.prior_fifo == []
    assert model.late == [((0, 4, 0), False), ((0, 5, 0), False)]

    # beats 4 and 5 are late
    offer_beat(model, (0, 4, 0), 4)
    assert model.late == [((0, 5, 0), False)]
    offer_beat(model, (0, 5, 0), 5)
    offer_beat(model, (0, 6, 0), 6)
    assert model.late == [] and len(model.prior_fifo) == 1
    assert offer_vector(model, (0, 6, 0)).status == OK
    assert [kind for kind, _ in model.pairing] == ["T"] * 3 + ["K", "T", "M", "T"]
    assert model.pairing[5] == ["M", 2]


def test_weak_entry_is_not_late():
    model = ready_model()
    offer_beat(model, (0, 5, 0), 50)
    assert offer_vector(model, (0, 0, 0)).status == PRIOR
    assert offer_vector(model, (0, 5, 0)).status == OK
    assert model.late == [((0, 0, 0), True), ((0, 5, 0), False)]
    # a beat equal to the weak entry stays at the head and a vector of its
    # tag consumes it as its own. The entry leaves, the other turns weak and
    # the vector joins as a weak entry.
    offer_beat(model, (0, 0, 0), 0)
    assert len(model.prior_fifo) == 1 and model.head_suspect()
    assert offer_vector(model, (0, 0, 0)).status == OK
    assert model.late == [((0, 5, 0), True), ((0, 0, 0), True)]


def test_expiries_push_out_weak_entries_without_owing():
    model = ready_model()
    offer_beat(model, (0, 1, 0), 10)
    offer_vector(model, (0, 0, 0))
    offer_vector(model, (0, 1, 0))
    # each beat equals the oldest entry, a weak one, so the list keeps the
    # last two vectors as weak entries
    for tone in (0, 1, 0, 1):
        offer_beat(model, (0, tone, 0), 100 + len(model.pairing))
        assert offer_vector(model, (0, tone, 0)).status == OK
    assert model.late == [((0, 0, 0), True), ((0, 1, 0), True)]
    assert [kind for kind, _ in model.pairing] == ["K"] + ["T"] * 5

    # five expiries: the third and fourth push out the weak entries and owe
    # nothing, and the fifth pushes out a firm entry and owes a beat
    for tone in range(2, 7):
        expire(model, (0, tone, 0))
        assert model.owed == (tone == 6)
    assert model.late == [((0, tone, 0), False) for tone in range(3, 7)]


def test_matching_repeat_empties_the_list():
    model = ready_model()
    offer_beat(model, (0, 0, 0), 3)
    offer_beat(model, (0, 0, 0), 3)
    # a copy that meets a vector of its own tag is its beat, and the list stays empty
    assert offer_vector(model, (0, 0, 0)).status == OK
    assert offer_vector(model, (0, 0, 0)).status == OK
    assert model.pairing == [["T", 0], ["T", 0]] and model.late == []


def test_drop_takes_the_oldest_equal_firm_entry():
    model = ready_model()
    offer_beat(model, (0, 5, 0), 50)
    offer_vector(model, (0, 0, 0))
    offer_vector(model, (0, 5, 0))
    expire(model, (0, 0, 0))
    assert model.late == [((0, 0, 0), True), ((0, 5, 0), False), ((0, 0, 0), False)]
    # a beat of tone 0 is late on the firm entry, which goes with every older
    # entry, the weak one of its tag included
    offer_beat(model, (0, 0, 0), 1)
    assert model.prior_fifo == [] and model.late == []
    assert model.pairing[-1] == ["N", 1]
    # so the next beat of tone 0 waits for its vector
    offer_beat(model, (0, 0, 0), 2)
    assert len(model.prior_fifo) == 1 and model.late == []


def alternation_after_a_lost_beat():
    """Vector 0 refuses the beat of vector 1, and tones 1, 0, 1 follow with their own beats."""
    model = ready_model()
    offer_beat(model, (0, 1, 0), 10)
    offer_vector(model, (0, 0, 0))
    offer_vector(model, (0, 1, 0))
    assert model.late == [((0, 0, 0), True), ((0, 1, 0), False)]
    offer_beat(model, (0, 0, 0), 20)
    offer_vector(model, (0, 0, 0))
    offer_beat(model, (0, 1, 0), 21)
    offer_vector(model, (0, 1, 0))
    assert model.late == [((0, 0, 0), True), ((0, 1, 0), True)]
    return model


def test_suspect_mismatch_turns_the_rest_of_the_list_firm():
    model = alternation_after_a_lost_beat()
    # a beat of tone 0 equals the oldest entry, a weak one, and a vector of
    # tone 3 consumes it. The entry leaves, the rest turns firm and the
    # vector joins as a firm entry.
    offer_beat(model, (0, 0, 0), 22)
    assert model.head_suspect()
    assert offer_vector(model, (0, 3, 0)).status == PRIOR
    assert model.late == [((0, 1, 0), False), ((0, 3, 0), False)]

    # the beats of tones 1 and 3 are late, and vector 4 consumes its own
    offer_beat(model, (0, 1, 0), 23)
    assert model.late == [((0, 3, 0), False)]
    offer_beat(model, (0, 3, 0), 30)
    offer_beat(model, (0, 4, 0), 40)
    assert model.late == [] and len(model.prior_fifo) == 1
    assert offer_vector(model, (0, 4, 0)).status == OK
    assert [kind for kind, _ in model.pairing] == ["K"] + ["T"] * 3 + ["M", "T"]
    assert model.pairing[4] == ["M", 2]


def test_repeat_mismatch_removes_the_weak_entries():
    model = alternation_after_a_lost_beat()
    # the copy of the last beat repeats, and a vector of tone 0 consumes it
    # with a PRIOR record. The beat fits neither reading, so the weak entries
    # leave and the vector joins as a firm entry.
    offer_beat(model, (0, 1, 0), 21)
    assert model.prior_fifo[0][3]
    assert offer_vector(model, (0, 0, 0)).status == PRIOR
    assert model.late == [((0, 0, 0), False)]

    # the own beat of that vector is late
    offer_beat(model, (0, 0, 0), 24)
    assert model.late == [] and model.prior_fifo == []
    assert model.pairing[-1] == ["M", 1]


def test_refusal_removes_the_weak_entries():
    model = ready_model()
    offer_beat(model, (0, 1, 0), 10)
    offer_vector(model, (0, 0, 0))
    offer_vector(model, (0, 1, 0))
    assert model.late == [((0, 0, 0), True), ((0, 1, 0), False)]
    # a beat of tone 5 fits no entry and vector 2 refuses it. The weak entry
    # leaves, the firm one stays and vector 2 joins as a firm entry.
    offer_beat(model, (0, 5, 0), 50)
    assert not model.head_suspect()
    assert offer_vector(model, (0, 2, 0)).status == PRIOR
    assert model.refused and model.late == [((0, 1, 0), False), ((0, 2, 0), False)]

    # vector 3 consumes the refused beat, and a later beat of tone 1 is
    # dropped as late on the firm entry
    assert offer_vector(model, (0, 3, 0)).status == PRIOR
    offer_beat(model, (0, 1, 0), 11)
    assert model.late == [((0, 2, 0), False), ((0, 3, 0), False)] and model.prior_fifo == []
    assert model.pairing[-1] == ["M", 1]


def test_refused_match_keeps_only_the_refusing_entry():
    model = ready_model()
    offer_beat(model, (0, 9, 0), 90)
    assert offer_vector(model, (0, 0, 0)).status == PRIOR
    assert offer_vector(model, (0, 1, 0)).status == PRIOR
    assert model.late == [((0, 0, 0), False), ((0, 1, 0), False)]
    # vector 2 refuses the beat of vector 3 and joins the two firm entries
    offer_beat(model, (0, 3, 0), 30)
    assert offer_vector(model, (0, 2, 0)).status == PRIOR
    assert model.late == [((0, 0, 0), False), ((0, 1, 0), False), ((0, 2, 0), False)]
    # vector 3 consumes it as its own: the list keeps only the entry of
    # vector 2, weak, and vector 3 joins as a firm entry
    assert offer_vector(model, (0, 3, 0)).status == OK
    assert model.late == [((0, 2, 0), True), ((0, 3, 0), False)]
    assert [kind for kind, _ in model.pairing] == ["K", "M", "K", "T"]


# ----------------------------------------------------------------------------
# Recovery in traffic of few tags
# ----------------------------------------------------------------------------
def setup_at(name, specs, hold_limit=RECOVERY_HOLD_LIMIT):
    """Contexts of NSS 1, QPSK, K 1, M 0 with the ``(LENGTH, BASE)`` of ``specs``, all READY."""
    case = CASES.Case(name)
    links = [CASES.Link(case, 1, [CASES.QPSK], 12.0, length) for length, _ in specs]

    def program(ctx, spec, _):
        case.program(ctx, spec[0], k=1, m=0, base=specs[ctx][1], arm_gen=0)

    CASES.write_ready(case, [(link, 1, 0) for link in links], program, hold_limit)
    return case, links


def with_copy(items, index):
    """The beats of ``items`` with PRIOR set, that of ``index`` sent twice in a row."""
    beats = [item for item in items if item["prior"]]
    return beats[: index + 1] + beats[index:]


def prior_kinds(model, items):
    """Pairing lines of the vectors with PRIOR set."""
    return [line for line, item in zip(kinds(model), items) if item["prior"]]


def test_repeat_in_two_tone_traffic():
    case, (link,) = setup_at("recover_two_tones", [(2, 0)])
    items = [vector(case, link, 0, i % 2, tlast=i % 2 == 1) for i in range(RECOVERY_VECTORS)]
    send_vectors(case, items)
    send_beats(case, with_copy(items, 7))
    records, model = run(case)
    # vector 8 consumes the copy with a PRIOR record and beat 8 is late
    expect(records, items, {8})
    assert kinds(model) == ["T 0"] * 8 + ["M 1"] + ["T 0"] * 71


def test_repeat_in_two_contexts_by_turns():
    case, links = setup_at("recover_two_contexts", [(8, 0), (8, 16)])
    items = [vector(case, links[i % 2], i % 2, 5, tlast=True) for i in range(RECOVERY_VECTORS)]
    send_vectors(case, items)
    send_beats(case, with_copy(items, 7))
    records, model = run(case)
    expect(records, items, {8})
    assert kinds(model) == ["T 0"] * 8 + ["M 1"] + ["T 0"] * 71


def test_repeat_with_prior_on_half_the_tones():
    case, (link,) = setup_at("recover_half_prior", [(4, 0)])
    items = [vector(case, link, 0, i % 4, tlast=i % 4 == 3, prior=i % 2 == 0) for i in range(RECOVERY_VECTORS)]
    send_vectors(case, items)
    send_beats(case, with_copy(items, 7))
    records, model = run(case)
    # vector 8 with PRIOR set is vector 16 of the stream
    assert items[16]["prior"] and items[16]["tone"] == 0
    expect(records, items, {16})
    assert prior_kinds(model, items) == ["T 0"] * 8 + ["M 1"] + ["T 0"] * 31
    assert kinds(model).count("-") == 40


def test_repeat_in_packets_of_two_orders():
    case, (link,) = setup_at("recover_two_orders", [(4, 0)])
    orders = ([0, 1, 2, 3], [1, 3, 0, 2])
    items = [vector(case, link, 0, orders[(i // 4) % 2][i % 4], tlast=i % 4 == 3) for i in range(RECOVERY_VECTORS)]
    send_vectors(case, items)
    send_beats(case, with_copy(items, 6))
    records, model = run(case)
    assert items[6]["tone"] == 0 and items[7]["tone"] == 2
    expect(records, items, {7})
    assert kinds(model) == ["T 0"] * 7 + ["M 1"] + ["T 0"] * 72


def test_beat_of_a_prior_clear_vector_in_three_tone_packets():
    case, (link,) = setup_at("recover_clear_beat", [(3, 0)])
    items = [vector(case, link, 0, i % 3, tlast=i % 3 == 2) for i in range(RECOVERY_VECTORS - 1)]
    clear = vector(case, link, 0, 1, prior=False)
    stream = items[:3] + [clear] + items[3:]
    send_vectors(case, stream)
    send_beats(case, items[:3] + [clear] + items[3:])
    records, model = run(case)
    # vector 3 refuses the extra beat and vector 4 consumes it as its own.
    # Beat 3 then equals a weak entry and vector 5 consumes it with a PRIOR
    # record, and beats 4 and 5 are late.
    expect(records, stream, {4, 6}, taken={5: clear["llrs"]})
    assert kinds(model) == ["T 0"] * 3 + ["-", "K 0", "T 0", "M 2"] + ["T 0"] * 73


def test_lost_beat_in_alternating_traffic():
    case, (link,) = setup_at("lost_alternating", [(2, 0)])
    items = [vector(case, link, 0, i % 2) for i in range(24)]
    send_vectors(case, items)
    send_beats(case, items[:3] + items[4:])
    records, model = run(case)
    # vector 3 refuses beat 4 and vector 4 consumes it. Each later beat
    # equals the oldest entry, a weak one, so the list keeps the last two
    # vectors as weak entries.
    expect(records, items, {3})
    assert kinds(model) == ["T 0"] * 3 + ["K 0"] + ["T 0"] * 20
    assert model.late == [(tag(item), True) for item in items[-2:]]


def test_expiry_after_a_lost_beat_in_two_tone_traffic():
    case, (link,) = setup_at("lost_then_expiry_two_tones", [(2, 0)])
    items = [vector(case, link, 0, i % 2, tlast=i % 2 == 1) for i in range(RECOVERY_VECTORS)]
    send_vectors(case, items[:21])
    case.vec_post("expired")
    send_vectors(case, items[21:])
    send_beats(case, items[:5] + items[6:20])
    case.prior_wait("expired")
    send_beats(case, items[20:])
    records, model = run(case)
    # Vector 5 refuses beat 6 and vector 6 consumes it. Each later beat
    # equals the oldest entry, a weak one, so vector 19 leaves 18 and 19 as
    # weak entries. Vector 20 expires and joins as a firm entry. Beat 20 is
    # late on it and takes the whole list, so vector 21 consumes its own beat.
    expect(records, items, {5, 20})
    assert kinds(model) == ["T 0"] * 5 + ["K 0"] + ["T 0"] * 14 + ["N 1"] + ["T 0"] * 59
    assert not model.late and not model.owed and not model.prior_fifo
    assert not model.contexts[0].failed


def test_equal_neighbours_take_their_own_equal_beats():
    case, (link,) = setup_at("equal_neighbours", [(4, 0)])
    items = [vector(case, link, 0, i // 2) for i in range(8)]
    for first, second in zip(items[::2], items[1::2]):
        second["llrs"] = first["llrs"].copy()
    send_vectors(case, items)
    send_beats(case, items)
    records, model = run(case)
    # every second beat repeats and meets a vector of its own tag
    expect(records, items, set())
    assert kinds(model) == ["T 0"] * 8 and model.late == []


def test_two_contexts_repeated_ninth_beat():
    case, items = two_contexts("two_ctx_repeated")
    send_vectors(case, items)
    send_beats(case, items[:9] + items[8:])
    records, model = run(case, orders=1)
    expect(records, items, {9})
    assert kinds(model)[7:11] == ["T 0", "T 0", "M 1", "T 0"]


# ----------------------------------------------------------------------------
# Traffic that the rules cannot tell from another fault
# ----------------------------------------------------------------------------
def test_lost_beat_between_equal_beats_gives_two_prior_records():
    case, (link,) = setup("lost_between_equal", [16])
    items = [vector(case, link, 0, tone) for tone in (0, 1, 2, 1, 3, 4, 5, 6)]
    items[3]["llrs"] = items[1]["llrs"].copy()
    send_vectors(case, items)
    send_beats(case, items[:2] + items[3:])
    records, model = run(case)
    # beat 2 is lost, and beat 3 equals beat 1 in tag and LLRs: vector 2
    # consumes it for a copy, vector 3 refuses beat 4 and vector 4 consumes
    # it, and vector 5 on take their own beats
    expect(records, items, {2, 3})
    assert kinds(model) == ["T 0", "T 0", "M 0", "K 0", "T 0", "T 0", "T 0", "T 0"]


def clear_beat_in_alternation(name, carried):
    """Tones 0, 1 by turns from vector 1 to 5, an extra beat of tone ``carried``
    ahead of beat 1, and a vector of tone 2 that breaks the alternation."""
    case, (link,) = setup(name, [16])
    items = [vector(case, link, 0, tone) for tone in (3, 0, 1, 0, 1, 0, 2, 4, 5)]
    extra = vector(case, link, 0, carried, prior=False)
    stream = items[:1] + [extra] + items[1:]
    send_vectors(case, stream)
    send_beats(case, items[:1] + [extra] + items[1:])
    records, model = run(case)
    return records, model, stream


def test_clear_beat_with_the_tag_of_v_in_alternation():
    records, model, stream = clear_beat_in_alternation("clear_beat_tag_v", 0)
    # v (vector 2) takes the extra beat, v + 1 refuses beat v, and from v + 2
    # each vector takes the beat of the vector two before it until v + 5
    # breaks the alternation with a PRIOR record
    taken = {2: stream[1]["llrs"], 4: stream[2]["llrs"], 5: stream[3]["llrs"], 6: stream[4]["llrs"]}
    expect(records, stream, {3, 7}, taken=taken)
    assert kinds(model) == ["T 0", "-", "T 0", "K 0", "T 0", "T 0", "T 0", "M 2", "T 0", "T 0"]
    assert model.late == []


def test_clear_beat_with_the_tag_of_v_plus_one_in_alternation():
    records, model, stream = clear_beat_in_alternation("clear_beat_tag_v1", 1)
    taken = {3: stream[1]["llrs"], 4: stream[2]["llrs"], 5: stream[3]["llrs"], 6: stream[4]["llrs"]}
    expect(records, stream, {2, 7}, taken=taken)
    assert kinds(model) == ["T 0", "-", "K 0", "T 0", "T 0", "T 0", "T 0", "M 2", "T 0", "T 0"]
    assert model.late == []


# ----------------------------------------------------------------------------
# Cycle-level agreement
# ----------------------------------------------------------------------------
def random_streams(rng):
    """Vectors ``(tag, prior)`` over two contexts and their beats ``(tag, data)``, with a few faults.

    Every beat of the fault-free stream has its own data, so only a fault
    repeats a beat.
    """
    if rng.random() < 0.5:
        vectors = [((rng.randrange(2), i % 5, 0), rng.random() < 0.85) for i in range(60)]
    else:
        # few tags, so neighbours alternate or share a tag
        pool = [(ctx, tone, 0) for ctx in range(2) for tone in range(2)][: rng.randrange(2, 5)]
        vectors = [(rng.choice(pool), rng.random() < 0.85) for _ in range(60)]
    beats = [(tag, index) for index, (tag, prior) in enumerate(vectors) if prior]
    stray = len(vectors)
    for _ in range(rng.randrange(1, 4)):
        kind = rng.choice(["lost", "repeat", "wrong", "next", "twin", "extra", "extra2"])
        at = rng.randrange(len(beats) - 1)
        if kind == "lost":
            del beats[at]
        elif kind == "repeat":
            beats.insert(at, beats[at])
        elif kind == "wrong":
            beats[at] = (beats[at][0][:2] + (1,), beats[at][1])
        elif kind == "next":
            beats[at] = (beats[at + 1][0], beats[at][1])
        elif kind == "twin":
            # the beat is lost and the next one sent twice in its place
            beats[at] = beats[at + 1]
        else:
            # two stray beats, the second a copy of the first or not
            count = 2 if kind == "extra2" else 1
            data = [stray, stray if rng.random() < 0.5 else stray + 1][:count]
            beats[at:at] = [((3, 7, 0), value) for value in data]
            stray += 2
    return vectors, beats


def cycle_stream(vectors, beats, rng, vector_chance, beat_chance, limit, stall=None, taken=None):
    """Section 5.4 cycle by cycle, every context READY.

    With ``stall`` given as ``(beat, count)``, beats from index ``beat`` on
    are offered only once ``count`` vectors have been accepted. Returns the
    pairing, the cycles of beat acceptance, of beats leaving the FIFO and of
    vector acceptance, and counts of events. Drops in the cycle of an expiry
    count against the vector with PRIOR set before it, as in the model. With
    ``taken`` given, the index and data of each matching beat consumed are
    appended to it.
    """
    fifo, late, pairing = [], [], []
    accepts, leaves, admitted = [], [], []
    seen = {"owed drops": 0, "entry drops": 0, "weak entry drops": 0, "drops past an equal weak entry": 0,
            "owing push-outs": 0, "weak push-outs": 0, "refused matches": 0, "oldest weak matches": 0,
            "oldest weak mismatches": 0, "weak entries removed": 0, "weak entries refused": 0,
            "suspect mismatches": 0, "repeat matches": 0}
    last = None
    refused = False
    refuser = None
    owed = 0
    owner = None
    hold = 0
    cycle = 0
    last_event = 0
    # a vector that waits for good ends the stream once nothing has moved for a while
    while (len(admitted) < len(vectors) and cycle <= last_event + 1000) or cycle <= last_event + 50:
        held = sum(a < cycle for a in accepts) - sum(leave < cycle - 1 for leave in leaves)
        firm = [entry for entry, weak in late if not weak]
        head = fifo[0] if fifo and fifo[0]["cycle"] <= cycle - 2 else None
        drop = head if head is not None and (head["tag"] in firm or owed) else None
        oldest_weak = head is not None and late[:1] == [(head["tag"], True)]
        if drop is not None:
            pairing[owner][1] += 1
        kind = vector_tag = None
        if len(admitted) < len(vectors) and rng.random() < vector_chance:
            vector_tag, prior = vectors[len(admitted)]
            if not prior:
                kind = "-"
            elif head is not None and drop is None:
                suspect = head["repeat"] or oldest_weak
                kind = "T" if head["tag"] == vector_tag else "M" if refused or suspect else "K"
                if kind == "M" and suspect:
                    seen["suspect mismatches"] += 1
                if kind == "T" and head["repeat"]:
                    seen["repeat matches"] += 1
            else:
                hold += 1
                kind = "N" if limit and hold >= limit else None
            if kind is not None:
                pairing.append([kind, 0])
                admitted.append(cycle)
                hold = 0
                if kind != "-":
                    owner = len(pairing) - 1

        # the changes of a drop come before those of the vector
        if drop is not None:
            fifo.pop(0)
            leaves.append(cycle)
            if owed:
                owed -= 1
                seen["owed drops"] += 1
            else:
                # oldest firm entry of the tag, with every entry older than it
                oldest = late.index((drop["tag"], False))
                seen["weak entry drops"] += any(weak for _, weak in late[:oldest])
                seen["drops past an equal weak entry"] += (drop["tag"], True) in late[:oldest]
                del late[: oldest + 1]
                seen["entry drops"] += 1
        if kind in ("T", "M"):
            fifo.pop(0)
            leaves.append(cycle)
            # a beat is taken only while nothing is owed
            assert owed == 0
        if kind == "T" and taken is not None:
            taken.append((len(admitted) - 1, head["data"]))
        joins = kind in ("K", "M", "N")
        joins_weak = False
        if kind in ("T", "M") and oldest_weak:
            seen["oldest weak matches" if kind == "T" else "oldest weak mismatches"] += 1
            late = [(entry, kind == "T") for entry, _ in late[1:]]
            joins, joins_weak = True, kind == "T"
        elif kind == "T" and refused:
            # only the entry of the refusing vector stays, weak
            seen["refused matches"] += 1
            assert late[-1] == (refuser, False)
            late = [(refuser, True)]
            joins = True
        elif kind == "T":
            late.clear()
        elif kind in ("K", "M"):
            seen["weak entries removed" if kind == "M" else "weak entries refused"] += any(weak for _, weak in late)
            late = [(entry, weak) for entry, weak in late if not weak]
        if kind == "K":
            refuser = vector_tag
        if joins:
            if len(late) == top.LATE_DEPTH:
                _, pushed_weak = late.pop(0)
                if kind == "N" and pushed_weak:
                    seen["weak push-outs"] += 1
                elif kind == "N":
                    owed = min(top.OWED_MAX, owed + 1)
                    seen["owing push-outs"] += 1
            late.append((vector_tag, joins_weak))
        # every weak entry is older than every firm entry
        assert [weak for _, weak in late] == sorted((weak for _, weak in late), reverse=True)
        if kind in ("T", "K", "M"):
            refused = kind == "K"

        open_ = stall is None or len(accepts) < stall[0] or len(admitted) >= stall[1]
        if len(accepts) < len(beats) and held < top.PRIOR_DEPTH and open_ and rng.random() < beat_chance:
            beat = beats[len(accepts)]
            fifo.append({"tag": beat[0], "data": beat[1], "cycle": cycle, "repeat": beat == last})
            last = beat
            accepts.append(cycle)
        if kind is not None or drop is not None or accepts[-1:] == [cycle]:
            last_event = cycle
        cycle += 1
    return pairing, accepts, leaves, admitted, seen


def departures_from_lines(pairing, accepts, admitted):
    """Cycles in which beats leave the FIFO, from pairing lines alone, as the testbench finds them.

    A beat is at the head from two cycles after its acceptance and from the
    cycle after the beat ahead left. A consumed beat leaves with its vector
    and a late one as soon as it is at the head. A vector that meets a beat
    must find it at the head, and one that expires must find no beat there
    other than the late beats already listed.
    """
    leaves = []

    def head(index):
        return max(accepts[index] + 2, leaves[index - 1] + 1 if index else 0)

    for (kind, drops), cycle in zip(pairing, admitted):
        if kind == "-":
            continue
        beat = len(leaves)
        at_head = beat < len(accepts) and head(beat) <= cycle
        assert at_head == (kind != "N")
        if kind in ("T", "M"):
            leaves.append(cycle)
        for _ in range(drops):
            leaves.append(head(len(leaves)))
    return leaves


def model_pairing(vectors, beats, stall=None, expire=False):
    """The transaction model's pairing of the streams, or None when a vector waits for good.

    With ``expire`` a vector that waits expires without a beat, which the
    model reaches only when the stall holds back the beats or none is left.
    """
    model = top.Model()
    for c in model.contexts:
        c.state = top.READY
    sent = 0

    def offer():
        nonlocal sent
        while sent < len(beats) and (stall is None or sent < stall[0] or len(model.pairing) >= stall[1]):
            tag, data = beats[sent]
            if not model.prior_beat(top.make_tuser(*tag), 0, data):
                return
            sent += 1

    for vector_tag, prior in vectors:
        offer()
        tuser = top.make_tuser(*vector_tag, prior)
        if model.vec_decision(tuser) != "held":
            model.admit(tuser, 0, 0, OK)
        elif expire:
            model.admit(tuser, 0, 0, OK, beat=False)
        else:
            return None
    offer()
    return model.pairing


def test_cycle_level_pairing_agrees_with_the_model():
    rng = random.Random("prior_cycle_agreement")
    seen = {}
    compared = 0
    for _ in range(300):
        vectors, beats = random_streams(rng)
        expected = model_pairing(vectors, beats)
        for vector_chance, beat_chance in ((1.0, 1.0), (0.3, 0.6), (0.7, 0.2)):
            pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, vector_chance,
                                                                      beat_chance, 0)
            if expected is None:
                assert len(admitted) < len(vectors)
                continue
            assert pairing == expected
            assert departures_from_lines(pairing, accepts, admitted) == leaves
            compared += 1
            for name, count in counts.items():
                seen[name] = seen.get(name, 0) + count
    assert compared >= 300
    assert seen["suspect mismatches"] >= 50 and seen["oldest weak matches"] >= 50 and seen["refused matches"] >= 50
    assert seen["oldest weak mismatches"] >= 20 and seen["weak entries refused"] >= 5
    assert seen["repeat matches"] >= 10 and seen["weak entry drops"] >= 10


def test_cycle_level_stalls_agree_with_the_model():
    rng = random.Random("prior_cycle_stall")
    seen = {}
    compared = 0
    for _ in range(60):
        vectors, beats = random_streams(rng)
        first = rng.randrange(5, 40)
        stall = (first, first + rng.randrange(4, 14))
        expected = model_pairing(vectors, beats, stall, expire=True)
        for vector_chance, beat_chance in ((1.0, 1.0), (0.5, 0.6)):
            pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, vector_chance,
                                                                      beat_chance, 64, stall)
            assert pairing == expected
            assert departures_from_lines(pairing, accepts, admitted) == leaves
            compared += 1
            for name, count in counts.items():
                seen[name] = seen.get(name, 0) + count
    assert compared == 120
    assert seen["owed drops"] >= 20 and seen["owing push-outs"] >= 20 and seen["refused matches"] >= 10
    assert seen["suspect mismatches"] >= 10 and seen["oldest weak matches"] >= 10


def alternating_streams(rng):
    """Two tags by turns with one lost beat, and a stall a few beats later.

    The lost beat leaves weak entries on the list for as long as the tags
    alternate, so the expiries of the stall push weak entries out and the
    late beats pass the weak entries of their tags.
    """
    tags = rng.sample([(ctx, tone, 0) for ctx in range(2) for tone in range(2)], 2)
    vectors = [(tags[i % 2], True) for i in range(48)]
    beats = [(tag, index) for index, (tag, _) in enumerate(vectors)]
    at = rng.randrange(2, 12)
    del beats[at]
    first = at + rng.randrange(2, 14)
    return vectors, beats, (first, first + 1 + rng.randrange(1, 8))


def test_cycle_level_stalls_in_alternating_traffic_agree_with_the_model():
    rng = random.Random("prior_cycle_alternating_stall")
    seen = {}
    for _ in range(40):
        vectors, beats, stall = alternating_streams(rng)
        expected = model_pairing(vectors, beats, stall, expire=True)
        for vector_chance, beat_chance in ((1.0, 1.0), (0.5, 0.6)):
            pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, vector_chance,
                                                                      beat_chance, 64, stall)
            assert pairing == expected
            assert departures_from_lines(pairing, accepts, admitted) == leaves
            for name, count in counts.items():
                seen[name] = seen.get(name, 0) + count
    assert seen["weak push-outs"] >= 100 and seen["owing push-outs"] >= 50
    assert seen["drops past an equal weak entry"] >= 10


def test_cycle_level_long_stall_agrees_with_the_model():
    rng = random.Random("prior_cycle_long_stall")
    vectors = [((0, i % LONG_STALL_PERIOD, 0), True) for i in range(74)]
    beats = [(tag, index) for index, (tag, _) in enumerate(vectors)]
    stall = (2, 42)
    expected = model_pairing(vectors, beats, stall, expire=True)
    assert expected == [["T", 0]] * 2 + [["N", 0]] * 39 + [["N", 40]] + [["T", 0]] * 32
    for vector_chance, beat_chance in ((1.0, 1.0), (0.5, 0.6)):
        pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, vector_chance,
                                                                  beat_chance, 64, stall)
        assert pairing == expected
        assert departures_from_lines(pairing, accepts, admitted) == leaves
        assert counts["owed drops"] == 36 and counts["entry drops"] == 4


def rotating_streams(lost):
    """Context 0 in packets of three tones in the orders 0 1 2, 1 2 0 and 2 0 1 by turns, 81
    vectors with PRIOR set, and their beats but those of the vectors ``lost``."""
    orders = ((0, 1, 2), (1, 2, 0), (2, 0, 1))
    vectors = [((0, orders[(i // 3) % 3][i % 3], 0), True) for i in range(81)]
    beats = [(tag, index) for index, (tag, _) in enumerate(vectors) if index not in lost]
    return vectors, beats


def test_cycle_level_two_lost_beats_in_rotating_packets():
    # The beats of vectors 4 and 8 are lost. Vector 4 refuses beat 5 and
    # vector 5 consumes it. Vectors 6 and 7 consume their own beats, each
    # equal to the oldest weak entry, and vector 8 refuses beat 9, which
    # equals only the newer weak entry. Every other vector takes its own beat.
    rng = random.Random("prior_cycle_rotating_lost")
    vectors, beats = rotating_streams({4, 8})
    assert [tag[1] for tag, _ in vectors[:12]] == [0, 1, 2, 1, 2, 0, 2, 0, 1, 0, 1, 2]
    expected = [["T", 0]] * 4 + [["K", 0]] + [["T", 0]] * 3 + [["K", 0]] + [["T", 0]] * 72
    assert model_pairing(vectors, beats) == expected
    for vector_chance, beat_chance in ((1.0, 1.0), (0.3, 0.6), (0.7, 0.2), (1.0, 0.5)):
        taken = []
        pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, vector_chance,
                                                                  beat_chance, RECOVERY_HOLD_LIMIT, taken=taken)
        assert pairing == expected
        assert departures_from_lines(pairing, accepts, admitted) == leaves
        assert all(index == data for index, data in taken) and len(taken) == 79
        assert counts["refused matches"] == 2 and counts["oldest weak matches"] == 3


def test_cycle_level_two_stray_beats_in_a_row():
    # Two beats of tags of no vector stand before beat 4, in two-tone and in
    # distinct-tone traffic. Vectors 4 to 7 take them with PRIOR records and
    # the beats of 4 to 7 are dropped as late.
    rng = random.Random("prior_cycle_two_strays")
    expected = [["T", 0]] * 4 + [["K", 0], ["M", 0], ["K", 0], ["M", 4]] + [["T", 0]] * 16
    for period in (2, 24):
        vectors = [((0, i % period, 0), True) for i in range(24)]
        beats = [(tag, index) for index, (tag, _) in enumerate(vectors)]
        beats[4:4] = [((1, 30, 0), 100), ((1, 31, 0), 101)]
        assert model_pairing(vectors, beats) == expected
        for vector_chance, beat_chance in ((1.0, 1.0), (0.3, 0.6), (0.7, 0.2)):
            taken = []
            pairing, accepts, leaves, admitted, _ = cycle_stream(vectors, beats, rng, vector_chance, beat_chance, 0,
                                                                 taken=taken)
            assert pairing == expected
            assert departures_from_lines(pairing, accepts, admitted) == leaves
            assert [index for index, _ in taken] == [0, 1, 2, 3] + list(range(8, 24))
            assert all(index == data for index, data in taken)


def test_cycle_level_repeat_in_an_alternation_removes_the_weak_entries():
    # A lost beat leaves the tags of an alternation as weak entries, and a
    # copy sent later fits neither reading of the refused beat
    rng = random.Random("prior_cycle_alternation_repeat")
    seen = {}
    for _ in range(20):
        tags = rng.sample([(ctx, tone, 0) for ctx in range(2) for tone in range(2)], 2)
        vectors = [(tags[i % 2], True) for i in range(40)]
        beats = [(tag, index) for index, (tag, _) in enumerate(vectors)]
        lost = rng.randrange(2, 10)
        copy = lost + rng.randrange(4, 20)
        beats = beats[:lost] + beats[lost + 1 : copy] + [beats[copy - 1]] + beats[copy:]
        expected = model_pairing(vectors, beats)
        for vector_chance, beat_chance in ((1.0, 1.0), (0.5, 0.6)):
            pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, vector_chance,
                                                                      beat_chance, 0)
            assert pairing == expected
            assert departures_from_lines(pairing, accepts, admitted) == leaves
            for name, count in counts.items():
                seen[name] = seen.get(name, 0) + count
    assert seen["weak entries removed"] == 40 and seen["suspect mismatches"] == 40


def test_departures_follow_pairing_lines_with_expiries():
    rng = random.Random("prior_cycle_expiry")
    seen = {"N": 0, "late after N": 0, "owed drops": 0, "owing push-outs": 0}
    for _ in range(150):
        vectors, beats = random_streams(rng)
        del beats[rng.randrange(len(beats))]
        limit = rng.choice([3, 8, 20])
        pairing, accepts, leaves, admitted, counts = cycle_stream(vectors, beats, rng, rng.choice([0.3, 1.0]),
                                                                  rng.choice([0.2, 1.0]), limit)
        assert len(admitted) == len(vectors)
        assert departures_from_lines(pairing, accepts, admitted) == leaves
        seen["N"] += sum(kind == "N" for kind, _ in pairing)
        seen["late after N"] += sum(drops for kind, drops in pairing if kind == "N")
        seen["owed drops"] += counts["owed drops"]
        seen["owing push-outs"] += counts["owing push-outs"]
    assert seen["N"] >= 50 and seen["late after N"] >= 20
    assert seen["owed drops"] >= 20 and seen["owing push-outs"] >= 20


# ----------------------------------------------------------------------------
# Reset and pairing.txt
# ----------------------------------------------------------------------------
def test_reset_clears_refused_mark_late_list_and_owed_count():
    case, _, items = packets("reset_clears", 2)
    send_vectors(case, items[:4])
    send_beats(case, items[:3] + items[4:5])
    _, model = run(case)
    assert model.refused and model.late == [(tag(items[3]), False)] and len(model.prior_fifo) == 1
    model.reset()
    assert not model.refused and model.late == [] and model.prior_fifo == []

    case, items = stall("reset_owed", range(8), range(2, 8))
    _, model = run(case)
    assert model.late == [(tag(item), False) for item in items[4:]] and model.owed == 2
    model.reset()
    assert model.late == [] and model.owed == 0


def test_pairing_is_written_for_every_vector(tmp_path):
    case, _, items = packets("pairing_lines", 4)
    items[9]["prior"] = False
    send_vectors(case, items)
    send_beats(case, [item for item in items[:4] + items[3:] if item["prior"]])
    make_case.write_case(case, tmp_path)
    lines = [line for line in (tmp_path / "pairing.txt").read_text().splitlines() if not line.startswith("#")]
    vectors = [line for line in (tmp_path / "vec.txt").read_text().splitlines()
               if line and line.split()[0] not in ("#", "A", "B", "G", "P")]
    assert len(lines) == len(vectors) == 16
    assert all(re.fullmatch(r"-|[TKMN] \d+", line) for line in lines)
    assert lines[3:8] == ["T 0", "M 1", "T 0", "T 0", "T 0"]
    assert lines[9] == "-"
    beats = [line.split() for line in (tmp_path / "prior.txt").read_text().splitlines()
             if line and line.split()[0] not in ("#", "A", "B", "G", "P")]
    assert all(len(words[2]) == case.build.prior_data_w // 4 for words in beats)


# ----------------------------------------------------------------------------
# Equal records
# ----------------------------------------------------------------------------
def test_zero_priors_equal_prior_clear():
    case, records, _ = run_case("prior_zero_equals_clear")
    words = [top.record_words(r, case.build)[2] for r in records]
    count = len(words) // 4
    for copy in range(1, 4):
        assert words[copy * count : (copy + 1) * count] == words[:count]


def test_hard_decisions_equal_in_both_modes():
    _, records, _ = run_case("prior_ext_and_app")
    for start in range(0, len(records), 60):
        app, ext = records[start : start + 30], records[start + 30 : start + 60]
        for a, e in zip(app, ext):
            assert np.array_equal(a.hard, e.hard)


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
def test_prior_gain_of_reset_mode_and_limits():
    assert top.prior_gain(256, 16) == 0x1000
    assert top.prior_gain(1 << 31, 0) == top.GAIN_MAX
    model = top.Model()
    assert model.apb_read(top.CTX_BASE + top.R_PRIOR_GAIN) == (0x1000, False)
    assert not model.apb_write(top.CTX_BASE + top.R_LLR, 0x1FFFF)
    assert model.apb_read(top.CTX_BASE + top.R_LLR)[0] == 0x17FFF
    assert model.apb_read(top.CTX_BASE + top.R_PRIOR_GAIN)[0] == top.prior_gain(256, 255)
    assert model.apb_read(0x04C) == (0, False)
    model.status = 0x7F
    model.apb_write(top.STATUS, top.ST_PRIOR)
    assert model.apb_read(top.STATUS)[0] == 0x3F


def test_prior_beat_round_trip():
    llrs = np.arange(-128, -128 + 48).reshape(4, 12)
    assert np.array_equal(top.prior_llrs(top.prior_word(llrs, top.DEFAULT), top.DEFAULT), llrs)
