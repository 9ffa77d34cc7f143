# ----------------------------------------------------------------------------
# mix_soak.py: seeded soak of priors, bins and rewrites
# ----------------------------------------------------------------------------
"""Seeded random soak of the antenna counts, a priori input and adaptive bins.

The soak runs the rounds of the antenna soak on the Soak class of
cases.py, and each write also draws its ADAPT bit, thresholds and bins,
its EXT bit and the share of its vectors that set PRIOR. The prior beats are written once the vector
stream is complete, so that the source knows which vectors take a beat.

cases.py runs this file with its own module bound to ``cases`` before the
first line, so every helper of the other scenarios is reached through it.
"""

import dataclasses
import os

import numpy as np

from dmd_model import gen
from dmd_model import top

# ----------------------------------------------------------------------------
# Draw chances
# ----------------------------------------------------------------------------
MIX_ADAPT_CHANCE = 0.6
MIX_SORTED_CHANCE = 0.3
MIX_JUNK_BINS_CHANCE = 0.3
MIX_BAD_ARM_CHANCE = 0.2
MIX_EXT_CHANCE = 0.5
MIX_LOUD_CHANCE = 0.1
MIX_LOUD_GAIN = (3.0, 10.0)
MIX_PRIOR_CONTEXT_CHANCE = 0.75
MIX_PRIOR_ROUND_CHANCE = 0.7
MIX_ZERO_LIMIT_CHANCE = 0.3
MIX_TLAST_CHANCE = 0.1
MIX_BAD_BEAT_CHANCE = 0.03
MIX_EXTRA_BEAT_CHANCE = 0.01
MIX_BAD_TLAST_CHANCE = 0.3
MIX_CLEAN_PRIORS = 4
MIX_QUIET_CHANCE = 0.4
MIX_PRIOR_EXPIRY_CHANCE = 0.4
MIX_SLOT_RUN_MAX = 40
MIX_QUIET_READ_CHANCE = 0.6
MIX_CLEAR_CHANCE = 0.4

# threshold kinds and their weights
MIX_THRESHOLD_KINDS = ["metric", "above", "below", "share", "zero", "top", "any"]
MIX_THRESHOLD_WEIGHTS = [0.40, 0.10, 0.05, 0.20, 0.05, 0.05, 0.15]
MIX_PRIOR_KINDS = ["true", "random", "strongest", "contrary", "zero"]
MIX_PRIOR_WEIGHTS = [0.45, 0.25, 0.1, 0.1, 0.1]
MIX_BAD_BEATS = ["wrong", "wrong", "wrong", "lost", "repeat"]
MIX_WRONG_FIELDS = ["ctx", "tone", "gen"]


# ----------------------------------------------------------------------------
# Draws of one write
# ----------------------------------------------------------------------------
class MixContext(cases.SoakContext):
    """What the scripts of the soak know of one context, priors and bins included."""

    def __init__(self, gen_):
        super().__init__(gen_)
        self.prior_share = 0.0
        self.prior_kind = "true"
        self.active_range = None
        self.setting = None


def mix_threshold(rng, metrics):
    """One threshold, often exactly at a tone metric of the model's QR."""
    kind = rng.choice(MIX_THRESHOLD_KINDS, p=MIX_THRESHOLD_WEIGHTS)
    metric = int(rng.choice(metrics))
    if kind == "metric":
        return metric
    if kind == "above":
        return min(metric + 1, cases.THRESH_FIELD)
    if kind == "below":
        return max(metric - 1, 0)
    if kind == "share":
        return cases.spread_thresholds(metrics, (float(rng.uniform(0.0, 1.0)),))[0]
    if kind == "zero":
        return 0
    if kind == "top":
        return cases.THRESH_FIELD
    return int(rng.integers(0, min(2 * int(np.max(metrics)) + 2, cases.THRESH_FIELD + 1)))


def mix_bins(rng, build, nss):
    """K and M of bins 1 to 3, each valid for the mode."""
    return [(int(rng.integers(1, build.k_max + 1)), int(rng.integers(0, 2 * nss + 1))) for _ in range(3)]


def mix_bad_bins(rng, build, nss):
    """Bins with exactly one field that the commit check refuses while ADAPT is set."""
    bins = mix_bins(rng, build, nss)
    b = int(rng.integers(0, 3))
    k, m = bins[b]
    kind = int(rng.integers(0, 3))
    if kind == 0:
        k = 0
    elif kind == 1:
        k = int(rng.integers(build.k_max + 1, 32))
    else:
        m = int(rng.integers(2 * nss + 1, 16))
    bins[b] = (k, m)
    return bins


def mix_adaptive(case, link, settings, refused):
    """The adaptive setting of a write, with ADAPT set and a bad bin when the write is ``refused``."""
    rng = case.rng
    build = case.build
    nss = link.nss
    if not refused and rng.random() >= MIX_ADAPT_CHANCE:
        if rng.random() < MIX_JUNK_BINS_CHANCE:
            # unchecked while ADAPT is clear
            thresh = [int(t) for t in rng.integers(0, cases.THRESH_FIELD + 1, 3)]
            return cases.Adaptive(settings["k"], settings["m"], thresh, mix_bad_bins(rng, build, nss), on=False)
        return cases.Adaptive(settings["k"], settings["m"], [0, 0, 0], [(0, 0)] * 3, on=False)
    metrics = cases.tone_metrics(case, link)
    thresh = [mix_threshold(rng, metrics) for _ in range(3)]
    if rng.random() < MIX_SORTED_CHANCE:
        thresh.sort()
    bins = mix_bad_bins(rng, build, nss) if refused else mix_bins(rng, build, nss)
    return cases.Adaptive(settings["k"], settings["m"], thresh, bins)


def mix_write(case, ctx, previous_nrx, valid, taken):
    """Link, register settings, adaptive setting and NRX of one random write.

    A refused write has an invalid NRX, a valid NRX and ADAPT set with an
    invalid bin, or a store range that overlaps one of ``taken``, the
    active ranges ``(base, length)`` of the other contexts that are not
    EMPTY.
    """
    rng = case.rng
    reasons = ["nrx", "bins"] + (["range"] if taken else [])
    reason = None if valid else str(rng.choice(reasons))
    link, settings, rows = cases.soak_write(case, ctx, previous_nrx, reason != "nrx")
    settings["ext"] = int(rng.random() < MIX_EXT_CHANCE)
    if rng.random() < MIX_LOUD_CHANCE:
        # a channel near full scale, often saturated, gives metrics in the top bits of the thresholds
        link.h = link.h * float(rng.uniform(*MIX_LOUD_GAIN))
        link.h_int = gen.quantize(link.h)
    if reason == "range":
        base, length = taken[int(rng.integers(0, len(taken)))]
        low = max(0, base - link.length + 1)
        high = min(case.build.tones - link.length, base + length - 1)
        settings["base"] = int(rng.integers(low, high + 1))
    return link, settings, mix_adaptive(case, link, settings, reason == "bins"), rows


def mix_prior_draw(case, state):
    """Share of PRIOR vectors and the kind of their LLRs for a context's new write."""
    rng = case.rng
    state.prior_share = float(rng.uniform(0.3, 1.0)) if rng.random() < MIX_PRIOR_CONTEXT_CHANCE else 0.0
    state.prior_kind = str(rng.choice(MIX_PRIOR_KINDS, p=MIX_PRIOR_WEIGHTS))


def mix_limit(rng, build, priors):
    """HOLD_LIMIT of a round, and whether a round may wait for it to expire.

    A round whose vectors set PRIOR takes 0 or a limit that no prior wait
    reaches, because a vector waiting for its beat counts towards the limit
    in any state of its context.
    """
    if not priors:
        return cases.soak_hold_limit(rng, build)
    if rng.random() < MIX_ZERO_LIMIT_CHANCE:
        return 0, False
    return int(rng.integers(16 * build.latency, cases.SOAK_HOLD_FIELD + 1)), False


# ----------------------------------------------------------------------------
# Prior beats
# ----------------------------------------------------------------------------
def beat_lasts(vectors, priors):
    """tlast of each beat: the last PRIOR vector of each packet of each context."""
    lasts = {}
    open_prior = {}
    for index, op in vectors:
        ctx = top.tuser_fields(op[1])[0]
        if index in priors:
            lasts[index] = False
            open_prior[ctx] = index
        if op[2] and ctx in open_prior:
            lasts[open_prior.pop(ctx)] = True
    return lasts


def wrong_beat(case, natural, length, avoid):
    """A beat of another context, tone or generation in place of ``natural``, matching no tag of ``avoid``."""
    rng = case.rng
    while True:
        ctx, tone, gen_, llrs, tlast = natural
        kind = str(rng.choice(MIX_WRONG_FIELDS))
        if kind == "ctx":
            ctx = (natural[0] + int(rng.integers(1, top.NCTX))) % top.NCTX
        elif kind == "gen":
            gen_ = (natural[2] + int(rng.integers(1, 4))) & 3
        else:
            tone = (natural[1] + int(rng.integers(1, length + 1))) % (1 << 11)
        if (ctx, tone, gen_) not in avoid:
            return [ctx, tone, gen_, llrs, bool(rng.random() < MIX_BAD_TLAST_CHANCE) or tlast]


def random_llrs(case):
    low, high = cases.llr_range(case.build)
    return case.rng.integers(low, high + 1, (case.build.nss_max, top.LABEL_BITS))


def repeats(beat, before):
    """Whether ``beat`` repeats ``before``, equal in context, tone, generation and LLRs."""
    return before is not None and list(beat[:3]) == list(before[:3]) and np.array_equal(beat[3], before[3])


def write_prior_beats(case, priors, expiries, lengths):
    """The prior stream of a complete vector stream.

    ``priors`` maps the index of every vector in ``case.vec`` that takes a
    beat to its LLRs, and ``expiries`` the index of every PRIOR vector that
    must expire without one to the barrier posted behind it. The source
    sends one beat per vector of ``priors``, in order, and the model pairs
    them. Now and then it injects a fault: a lost beat, a beat sent twice,
    a beat of another context, tone or generation in place of the right
    one, or a beat for a vector with PRIOR clear.

    A fault reaches the next few vectors with PRIOR set, so it is placed
    only where MIX_CLEAN_PRIORS of them follow before the next expiry or
    the end of the stream and their tags differ from each other and from
    the fault's. By the third of them the late list is empty and every late
    beat is gone, also after a lost beat, whose next vector consumes the
    refused beat and joins the list until the vector after it takes its
    own beat. An expiring vector then finds no late beat and an empty list,
    and the pairing rules close the offset. Faults are also at least
    MIX_CLEAN_PRIORS vectors with PRIOR set apart, counted from the last
    fault or expiry, so the first vector with PRIOR set after an expiry
    takes its own beat and empties the list. A lost, wrong or extra beat
    is not placed where the beat that it brings to the head repeats the
    beat sent before it, as zero priors on one tag can, because the pairing
    rules take that beat for the copy of a repeated one.

    Returns the positions among the vectors of those that the pairing rules
    answer PRIOR: the vector of a lost beat, the two vectors that meet a
    wrong beat or a beat for a vector with PRIOR clear, the vector that
    meets the copy of a repeated beat, and every expiring vector.
    """
    rng = case.rng
    vectors = [(index, op) for index, op in enumerate(case.vec) if op[0] == "T"]
    lasts = beat_lasts(vectors, priors)
    tags = [tuple(top.tuser_fields(op[1])) for _, op in vectors]
    takers = [position for position, (index, _) in enumerate(vectors) if index in priors]
    stops = [position for position, (index, _) in enumerate(vectors) if index in expiries] + [len(vectors)]
    hold_back = None
    clean = 0
    answered = []
    last_beat = None
    for position, (index, op) in enumerate(vectors):
        ctx, tone, gen_ = tags[position]
        if index in expiries:
            hold_back = expiries[index]
            clean = 0
            answered.append(position)
            continue
        stop = next(at for at in stops if at > position)
        ahead = [at for at in takers if position < at < stop][:MIX_CLEAN_PRIORS]
        window = [tags[position]] + [tags[at] for at in ahead[: MIX_CLEAN_PRIORS - 1]]
        room = clean >= MIX_CLEAN_PRIORS and len(ahead) == MIX_CLEAN_PRIORS and len(set(window)) == len(window)
        beats = []
        if index in priors:
            natural = [ctx, tone, gen_, priors[index], lasts[index]]
            beats = [natural]
            clean += 1
            if room and rng.random() < MIX_BAD_BEAT_CHANCE:
                kind = str(rng.choice(MIX_BAD_BEATS))
                if kind == "lost":
                    following = vectors[ahead[0]][0]
                    fault, head, taken = [], [*tags[ahead[0]], priors[following], lasts[following]], [position]
                elif kind == "repeat":
                    fault, head, taken = [natural, list(natural)], None, ahead[:1]
                else:
                    head = wrong_beat(case, natural, lengths[ctx], window)
                    fault, taken = [head], [position, ahead[0]]
                if head is None or not repeats(head, last_beat):
                    beats = fault
                    answered += taken
                    clean = 0
        elif room and rng.random() < MIX_EXTRA_BEAT_CHANCE:
            # a beat for a vector with PRIOR clear, which the next two with PRIOR set meet
            extra = [ctx, tone, gen_, random_llrs(case), bool(rng.random() < MIX_BAD_TLAST_CHANCE)]
            if not repeats(extra, last_beat):
                beats = [extra]
                answered += ahead[:2]
                clean = 0
        if beats and hold_back is not None:
            case.prior_wait(hold_back)
            hold_back = None
        for beat in beats:
            case.prior_beat(*beat)
        if beats:
            last_beat = beats[-1]
    return answered


# ----------------------------------------------------------------------------
# Soak
# ----------------------------------------------------------------------------
class MixSoak(cases.Soak):
    """The shared soak scripts, with PRIOR vectors and the adaptive settings of each write."""

    tlast_chance = MIX_TLAST_CHANCE
    context_class = MixContext

    def __init__(self, name, build, chunk):
        super().__init__(name, build, chunk)
        self.priors = {}
        self.expiries = {}
        self.lengths = [1] * top.NCTX
        self.prior_on = True
        self.expired_tags = []

    def vector(self, ctx, gen_, link, tone, tlast=False, prior=None):
        """One vector, with PRIOR drawn from the context's share unless ``prior`` is given.

        The tags of PRIOR expiries since the last vector that takes a beat
        are still on the late list, so a drawn vector with one of those tags
        keeps PRIOR clear, because its beat would be dropped as late.
        """
        case = self.case
        state = self.contexts[ctx]
        if prior is None:
            prior = self.prior_on and self.rng.random() < state.prior_share
            if prior and (ctx, tone, gen_) in self.expired_tags:
                prior = False
            if prior:
                self.expired_tags = []
        _, y, sent = link.draw_bits(1, [tone % link.length])
        if prior:
            self.priors[len(case.vec)] = cases.priors_of(case, sent, state.prior_kind)[0]
        case.vec_raw(ctx, tone, gen_, y[0], tlast, lanes=link.rows, prior=prior)
        self.counter["vectors"] += 1

    def expiry(self, ctx, gen_, link, mark, limit):
        """The head vector of a generation with no write expires, and any behind it answer NOCHAN.

        A head vector with PRIOR set finds no beat, because the prior source
        waits for ``mark``, so it expires as a PRIOR record alone and the
        generation does not fail. It joins the late list, so such an expiry
        is drawn only while the list has room, because one that pushes out
        an entry would raise the owed count and drop a later vector's beat.
        """
        case = self.case
        with_prior = self.rng.random() < MIX_PRIOR_EXPIRY_CHANCE and len(self.expired_tags) < top.LATE_DEPTH
        count = 1 if with_prior else int(self.rng.integers(1, 4))
        self.expiry_run(ctx, gen_, link, limit, count, prior=with_prior)
        if with_prior:
            index = len(case.vec) - 1
            del self.priors[index]
            self.expiries[index] = mark
            self.expired_tags.append(tuple(top.tuser_fields(case.vec[index][1])))
        case.vec_post(mark)
        case.extra_cycles += limit + 4 * count

    def adopt(self, state, link, settings, setting=None):
        state.link, state.active_link = link, link
        state.k = max([settings["k"]] + ([k for k, _ in setting.bins] if setting.on else []))
        state.active_nrx = settings["nrx"]
        state.active_range = (settings["base"], link.length)
        state.setting = setting
        self.lengths[self.contexts.index(state)] = link.length
        mix_prior_draw(self.case, state)


def mix_soak(name, build=top.DEFAULT, rounds=8, chunk=60):
    """Random antenna counts, modes, bins, priors, rewrites and hold limits on four contexts.

    Each round rewrites one context behind its tlast vector while the others
    keep streaming, as in the antenna soak, so the context drains and the
    write changes its NRX, bins and LLR output mode. About one write in
    seven is refused, for its NRX, for a bin while ADAPT is set or for a
    store range that overlaps another context's, and some rounds first write
    an ARM that is refused for its generation. The thresholds sit at tone
    metrics of the model's QR, one LSB off them, at 0, at the field's top or
    anywhere, mostly unordered, and one channel in ten is near full scale.

    A round either lets its vectors set PRIOR, with a hold limit of 0 or one
    that no wait reaches, or sets a limit that its holds may reach and keeps
    PRIOR clear. The host writes a reachable limit only once every PRIOR
    vector is in, and the vectors of the next PRIOR round wait for the
    limit that replaces it.
    """
    soak = MixSoak(name, build, chunk)
    case, rng, contexts = soak.case, soak.rng, soak.contexts

    def quiet(index):
        """A point with every record out and every live context READY.

        A run of vectors back to back then checks the slots of each tone
        against its bin's K, and the host may read and clear the counts.
        The vector source waits for the host, so the counts stay settled.
        """
        after, go, done, resume = (f"quiet{index}_{step}" for step in ("after", "go", "done", "resume"))
        ctxs = soak.live()
        soak.drained(after, ctxs)
        case.apb_post(go)
        case.vec_wait(go)
        slot_run(index, ctxs)
        soak.drained(done, [])
        if rng.random() < MIX_QUIET_READ_CHANCE:
            quiet_reads()
        case.apb_post(resume)
        case.vec_wait(resume)

    def slot_run(index, ctxs):
        """Vectors with PRIOR clear accepted in as many cycles as they take slots.

        The output buffer is empty and no context is held, so only the slot
        count that each vector's tone left in the slot table spaces them. A
        count left by an older write of the context shows as a bubble too
        many or too few.
        """
        first, last = f"slots{index}_first", f"slots{index}_last"
        tone_k = {c: contexts[c].setting.tone_modes(cases.tone_metrics(case, contexts[c].link))[1] for c in ctxs}
        slots = []
        for i in range(int(rng.integers(8, MIX_SLOT_RUN_MAX + 1))):
            ctx = int(rng.choice(ctxs))
            state = contexts[ctx]
            if rng.random() < cases.SOAK_RANGE_CHANCE * 2:
                tone = int(rng.integers(state.link.length, 1 << 11))
                slots.append(1)
            else:
                tone = int(rng.integers(0, state.link.length))
                slots.append(2 if tone_k[ctx][tone] > cases.ONE_SLOT_K else 1)
            soak.vector(ctx, state.gen, state.link, tone, rng.random() < MIX_TLAST_CHANCE, prior=False)
            if i == 0:
                case.vec_post(first)
        case.vec_post(last)
        span = sum(slots[:-1])
        case.cycles(first, last, span, span)

    def credit_stall(index):
        """Every credit taken with the sink stalled, from an empty output buffer."""
        mark = f"credit{index}"
        ctxs = soak.live()
        quiet(index)
        case.sink_stall(mark, soak.credit_cycles(ctxs), soak.d_out)
        soak.credit_burst(mark, ctxs)

    def quiet_reads():
        """Counters, bin counts and STATUS while no vector is in flight and no write is open.

        Every live context is READY and every record is out, so the counts
        are settled. CNT_CLEAR and a STATUS clear then restart them.
        """
        case.read_counters()
        cases.read_bin_counts(case)
        if rng.random() < MIX_CLEAR_CHANCE:
            case.write(top.CTRL, 1)
            case.read(cases.CNT_RECORDS, 0)
            cases.read_bin_counts(case)
        if rng.random() < MIX_CLEAR_CHANCE:
            case.write(top.STATUS, int(rng.integers(1, 0x80)))
            case.read(top.STATUS)

    def read_actives(ctx):
        """Active mode, NRX and adaptive copies, as the model holds them."""
        case.read(cases.ctx_addr(ctx, top.R_ACTIVE_MODE))
        case.read(cases.ctx_addr(ctx, cases.R_ACTIVE_NRX))
        for offset in (cases.A_ACTIVE_ADAPT,) + cases.A_ACTIVE_THRESH + (cases.A_ACTIVE_BINS,):
            case.read(cases.adapt_addr(ctx, offset))

    def program(ctx, link, settings, setting, gen_):
        case.program(ctx, link, **settings)
        cases.write_adaptive(case, ctx, setting)
        case.arm(ctx, gen_)
        case.read(cases.ctx_addr(ctx, cases.R_NRX), settings["nrx"] & cases.NRX_FIELD)
        case.read(cases.ctx_addr(ctx, top.R_PRIOR_GAIN))
        case.read(cases.adapt_addr(ctx, cases.A_ADAPT), int(setting.on))
        case.read(cases.adapt_addr(ctx, cases.A_BINS), cases.bins_value(setting.bins))

    # first write of each context
    for ctx, state in enumerate(contexts):
        link, settings, setting, rows = mix_write(case, ctx, None, True, [])
        program(ctx, link, settings, setting, state.gen)
        soak.first_write(ctx, state, link, rows)
        soak.adopt(state, link, settings, setting)
    soak.traffic(chunk)

    # The first vectors may wait for an empty context, so the limit is set
    # only once every context is stored.
    for ctx, state in enumerate(contexts):
        soak.settled(ctx, state)
        read_actives(ctx)
    expired = None

    # at least one refused write
    refused = int(rng.integers(rounds // 2, rounds))
    for index in range(rounds):
        ctx, state, valid, kind = soak.draw_round(index, refused)
        was_prior = soak.prior_on
        prior_round = rng.random() < MIX_PRIOR_ROUND_CHANCE
        limit, reachable = mix_limit(rng, build, prior_round)
        expire = reachable and rng.random() < cases.SOAK_EXPIRY_CHANCE
        new_gen = (state.gen + (2 if kind == "cut" else 1)) & 3
        previous_nrx = state.link.nrx if state.link is not None else None
        taken = [contexts[c].active_range for c in range(top.NCTX) if c != ctx and contexts[c].valid]
        link, settings, setting, rows = mix_write(case, ctx, previous_nrx, valid, taken)
        no_prior, limited = f"noprior{index}", f"limit{index}"

        # A reachable limit waits for every PRIOR vector before it, and PRIOR
        # vectors wait for the limit that replaces a reachable one.
        if not prior_round:
            case.vec_post(no_prior)
            case.apb_wait(no_prior)
        if expired is not None:
            case.apb_wait(expired)
        case.write(top.HOLD_LIMIT, limit)
        case.read(top.HOLD_LIMIT, limit)
        case.apb_post(limited)
        if prior_round and not was_prior:
            case.vec_wait(limited)
        soak.prior_on = prior_round

        # host settles the last write and arms the next, two generations
        # ahead past a cut
        soak.settled(ctx, state)
        case.read(cases.ctx_addr(ctx, top.R_ARM), 0)
        read_actives(ctx)
        if rng.random() < 0.5:
            case.write(top.IRQ_ENABLE, int(rng.integers(0, 0x80)))
        if rng.random() < 0.3:
            case.idle(int(rng.integers(1, 300)))
        if rng.random() < MIX_BAD_ARM_CHANCE:
            # not ahead of the last write's generation, so refused
            case.write_error(cases.ctx_addr(ctx, top.R_ARM), 1 | ((state.gen + int(rng.choice([0, 3]))) & 3) << 4)
            case.read(cases.ctx_addr(ctx, top.R_ARM), 0)
        program(ctx, link, settings, setting, new_gen)
        case.apb_post(f"armed{index}")

        link, expired = soak.rewrite(index, ctx, state, kind, link, rows, limit, expire)
        soak.rewritten(index, ctx, state, valid, link, settings, setting)
        if rng.random() < cases.SOAK_CREDIT_STALL_CHANCE and soak.live():
            credit_stall(index)
        elif rng.random() < MIX_QUIET_CHANCE and soak.live():
            quiet(index)

    # closing packets and final reads
    soak.close()
    for ctx, state in enumerate(contexts):
        soak.settled(ctx, state)
        read_actives(ctx)
    case.read(top.HOLD_LIMIT)
    case.read(top.STATUS)
    case.read_counters()
    cases.read_bin_counts(case)
    cases.check_prior_records(case, write_prior_beats(case, soak.priors, soak.expiries, soak.lengths))
    return case


# ----------------------------------------------------------------------------
# Seeds
# ----------------------------------------------------------------------------
# The short seeds run in the suite on the default and reduced builds. Long
# seeds run by hand and are registered only when named in
# DMD_MIX_SOAK_SEEDS, with DMD_MIX_SOAK_ROUNDS rounds each, because the
# model tests replay every registered scenario.
MIX_SOAK_SEEDS = ["heath", "iris"]
MIX_SOAK_ROUNDS = 6
MIX_SOAK_LONG_SEEDS = os.environ.get("DMD_MIX_SOAK_SEEDS", "").split()
MIX_SOAK_LONG_ROUNDS = int(os.environ.get("DMD_MIX_SOAK_ROUNDS", "60"))
MIX_SOAK_BUILDS = {
    "": top.DEFAULT,
    "reduced_": cases.REDUCED,
    "k8_": dataclasses.replace(cases.REDUCED, k_max=8),
    "ss4_rx5_": top.ANTENNA_BUILDS["ss4_rx5"],
    "ss1_rx8_": top.ANTENNA_BUILDS["ss1_rx8"],
}
MIX_SOAK_CI_BUILDS = ("", "reduced_")


def mix_scenario(build, rounds):
    return lambda name: mix_soak(name, build, rounds)


SCENARIOS = {
    f"{prefix}mix_soak_{kind}seed_{word}": mix_scenario(build, rounds)
    for prefix, build in MIX_SOAK_BUILDS.items()
    for kind, words, rounds in [("", MIX_SOAK_SEEDS if prefix in MIX_SOAK_CI_BUILDS else [], MIX_SOAK_ROUNDS),
                                ("long_", MIX_SOAK_LONG_SEEDS, MIX_SOAK_LONG_ROUNDS)]
    for word in words
}
