# ----------------------------------------------------------------------------
# cases.py: named top-level test scenarios
# ----------------------------------------------------------------------------
"""Scenarios of the top-level test cases.

Each scenario builds the APB program and the two input streams of one case.
The seed of every random draw is derived from the scenario name. Every case
is written so that its records do not depend on cycle timing: a stream that
needs a state reached by another one waits on a barrier, and the channel
stream starts a context's next write only after the vector stream has posted
that the last vector of the current generation was accepted.
"""

import importlib.util
import os
import sys

import numpy as np

import loop_sweep
from dmd_model import adapt
from dmd_model import constellation as cst
from dmd_model import fixed_det as fd
from dmd_model import fixed_qrd as fq
from dmd_model import gen
from dmd_model import loop
from dmd_model import top

MASK32 = 0xFFFFFFFF
STATE_MASK = 0x7F
QPSK, QAM16, QAM64, QAM256, QAM1024, QAM4096 = range(6)

# receive antenna registers of a context, and one antenna's lane of a beat
R_NRX, R_ACTIVE_NRX = 0x34, 0x38
NRX_FIELD = 0xF
LANE_BITS = 32


def ctx_addr(ctx, offset):
    return top.CTX_BASE + top.CTX_STRIDE * ctx + offset


def lane_word(samples):
    """Beat of ``(rows, 2)`` signed samples, antenna r in lane r."""
    word = 0
    for r, (re, im) in enumerate(np.asarray(samples, dtype=np.int64)):
        word |= (int(re) & 0xFFFF) << (LANE_BITS * r) | (int(im) & 0xFFFF) << (LANE_BITS * r + 16)
    return word


def mode_value(nss, mods, k, m):
    """MODE register of a setting (``mods`` of up to four streams)."""
    value = nss | k << 20 | m << 25
    for i, code in enumerate(list(mods)[:4]):
        value |= code << (4 + 4 * i)
    return value


def fit_mode(build, nss, mods, k, m):
    """A mode cut down to a smaller build: streams first, then K and M.

    A mode that fits is returned as it is, so a case written for the default
    build can also run on the reduced one.
    """
    if nss > build.nss_max:
        nss = build.nss_max
        mods = list(mods)[:nss]
        m = min(m, 2 * nss)
    return nss, list(mods), min(k, build.k_max), m


def fit_mode_value(build, value):
    """MODE register value through ``fit_mode``; an invalid mode is kept."""
    nss, k, m = value & 7, value >> 20 & 0x1F, value >> 25 & 0xF
    if not (1 <= nss <= 4 and 1 <= k <= 16 and m <= 2 * nss) or value & ~0x1FF77777:
        return value
    mods = [value >> (4 + 4 * i) & 7 for i in range(4)]
    return mode_value(*fit_mode(build, nss, mods, k, m))


# ----------------------------------------------------------------------------
# Links: one channel write and the vectors sent over it
# ----------------------------------------------------------------------------
class Link:
    """Channel of ``length`` tones with its mode, and vector generation.

    ``nrx`` is the NRX the write is committed with, written to the context
    only when given, so the reset value NRX_MAX holds otherwise. The channel
    has ``rows`` antennas with data, ``nrx`` by default, or four when no NRX
    is given (the four-antenna cases), and every lane from ``rows`` up to
    ``nrx`` is zero.
    """

    def __init__(self, case, nss, mods, snr_db, length, channel="iid", h=None, rank=1, nrx=None,
                 rows=None):
        self.case = case
        nrx_max = case.build.nrx_max
        self.nrx_written = nrx is not None
        self.nrx = nrx_max if nrx is None else nrx
        if rows is None:
            rows = h.shape[1] if h is not None else nrx if nrx is not None else min(4, nrx_max)
        self.rows = rows
        nss, mods, _, _ = fit_mode(case.build, nss, mods, 1, 0)
        self.nss = nss
        self.mods = list(mods) + [0] * (4 - len(mods))
        self.length = length
        self.n0 = gen.n0_of_snr(snr_db)
        self.n0_int = max(16, int(gen.quantize_n0(self.n0)))
        rng = case.rng
        nss_max = case.build.nss_max
        if h is None:
            if channel == "iid":
                h = gen.iid_channel(rng, length, nrx=rows)
            elif channel == "nearsing":
                h = gen.near_singular_channel(rng, length, nss, nrx=rows)
            elif channel == "rank":
                h = gen.rank_deficient_channel(rng, length, nss, rank, nrx=rows)
            else:
                raise ValueError(channel)
            h = h[:, :, :nss_max]
        self.h = h
        self.h_int = gen.quantize(h)

    def beats(self, ctx, gen_, tones=None):
        """Channel beats ``[(tone, column, tdata)]`` of the write."""
        out = []
        for tone in range(self.length) if tones is None else tones:
            for column in range(self.case.build.nss_max):
                out.append((tone, column, lane_word(self.h_int[tone, :, column])))
        return out

    def draw(self, count, tones=None):
        """``(tones, y_int)`` of ``count`` noisy vectors."""
        return self.draw_bits(count, tones)[:2]

    def draw_bits(self, count, tones=None):
        """``(tones, y_int, bits)``, with the sent natural bits ``(count, NSS_MAX, 12)``."""
        rng = self.case.rng
        if tones is None:
            tones = rng.integers(0, self.length, count)
        bits = [m + 1 for m in self.mods[: self.nss]]
        levels = gen.random_levels(rng, count, self.nss, bits)
        x = gen.symbols_of(levels, self.nss, bits)[:, : self.case.build.nss_max]
        y = np.einsum("nrs,ns->nr", self.h[tones][:, :, : x.shape[1]] * (np.arange(x.shape[1]) < self.nss), x)
        y = y + gen.complex_normal(rng, (count, self.rows), self.n0)
        sent = np.zeros((count, self.case.build.nss_max, top.LABEL_BITS), dtype=np.int64)
        for s in range(min(self.nss, self.case.build.nss_max)):
            b = bits[s]
            sent[:, s, : 2 * b] = cst.stream_bits(levels[:, s, 0], levels[:, s, 1], b)
        return np.asarray(tones), gen.quantize(y), sent

    def place(self, tones, targets):
        """Noise-free y whose father terms sit near ``targets`` in level units.

        ``targets`` is ``(count, nss, 2)`` per stream and axis. The columns
        must be orthogonal, so that each father term is the stream's own
        level scaled by the MMSE shrink ``|h|^2 / (|h|^2 + N0)``.
        """
        tones = np.asarray(tones)
        h = self.h[tones][:, :, : self.nss]
        power = np.sum(np.abs(h) ** 2, axis=1)
        shrink = power / (power + self.n0_int / float(1 << gen.N0_FRAC_BITS))
        targets = np.asarray(targets, dtype=np.float64)
        step = np.array([cst.step(m + 1) for m in self.mods[: self.nss]])
        x = step * (targets[..., 0] + 1j * targets[..., 1]) / shrink
        return gen.quantize(np.einsum("nrs,ns->nr", h, x))


# ----------------------------------------------------------------------------
# Case builder
# ----------------------------------------------------------------------------
class Case:
    """Scripts and settings of one test case."""

    def __init__(self, name, build=top.DEFAULT):
        self.name = name
        self.build = build
        self.rng = np.random.default_rng(gen.seed_of(name))
        self.apb = []
        self.chan = []
        self.vec = []
        self.prior = []
        self.prior_gaps = 0
        self.phases = []
        self.check_latency = False
        self.min_rate = None
        self.orders = 2
        self.extra_cycles = 0
        self.sink_stalls = []
        self.reset_after = None
        self.spans = []
        self.reset_at = None
        self.ignored_lanes = "zero"

    # APB program
    def write(self, addr, data):
        self.apb.append(("W", addr, data & MASK32))

    def write_error(self, addr, data):
        self.apb.append(("E", addr, data & MASK32))

    def read(self, addr, data=None, mask=MASK32):
        """Read, with an expected MODE value fitted to the build."""
        in_ctx = top.CTX_BASE <= addr < top.CTX_BASE + top.NCTX * top.CTX_STRIDE
        offset = (addr - top.CTX_BASE) % top.CTX_STRIDE
        if data is not None and in_ctx and offset in (top.R_MODE, top.R_ACTIVE_MODE):
            data = fit_mode_value(self.build, data)
        self.apb.append(("R", addr, data, mask))

    def poll(self, addr, data, mask):
        self.apb.append(("P", addr, data, mask))

    def idle(self, cycles):
        self.apb.append(("D", cycles))

    def apb_post(self, name):
        self.apb.append(("B", name))

    def apb_wait(self, name):
        self.apb.append(("A", name))

    def apb_count(self, stream, count):
        self.apb.append(("C", stream, count))

    def apb_model_order(self, name):
        self.apb.append(("O", name))

    def chan_model_order(self, name):
        self.chan.append(("O", name))

    def program(self, ctx, link=None, *, nss=None, mods=None, k=2, m=0, n0=None, base=0, length=None,
                llr_scale=16, clip=127, label_map=None, label_inv=0, arm_gen=None, nrx=None, ext=0):
        """Shadow registers of a context, then ARM when ``arm_gen`` is given.

        NRX is written when ``nrx`` or the link's NRX is given.
        """
        nss = link.nss if nss is None else nss
        mods = (link.mods if mods is None else list(mods) + [0] * 4)[:4]
        nss, mods, k, m = fit_mode(self.build, nss, mods, k, m)
        n0 = link.n0_int if n0 is None else n0
        length = link.length if length is None else length
        label_map = list(range(12)) if label_map is None else label_map
        mode = mode_value(nss, mods, k, m)
        label0 = sum(label_map[i] << (4 * i) for i in range(8))
        label1 = sum(label_map[8 + i] << (4 * i) for i in range(4)) | label_inv << 16
        self.write(ctx_addr(ctx, top.R_MODE), mode)
        self.write(ctx_addr(ctx, top.R_N0), n0)
        self.write(ctx_addr(ctx, top.R_LLR), llr_scale | clip << 8 | ext << 16)
        self.write(ctx_addr(ctx, top.R_LABEL0), label0)
        self.write(ctx_addr(ctx, top.R_LABEL1), label1)
        self.write(ctx_addr(ctx, top.R_STORE), base | length << 16)
        if nrx is None and link is not None and link.nrx_written:
            nrx = link.nrx
        if nrx is not None:
            self.write(ctx_addr(ctx, R_NRX), nrx)
        if arm_gen is not None:
            self.arm(ctx, arm_gen)

    def arm(self, ctx, gen_):
        self.write(ctx_addr(ctx, top.R_ARM), 1 | gen_ << 4)

    def wait_ready(self, ctx, gen_):
        """Poll until the context is READY with generation ``gen_``."""
        self.poll(ctx_addr(ctx, top.R_STATE), top.READY | gen_ << 4, STATE_MASK)

    def read_counters(self):
        for addr in top.COUNTERS:
            self.read(addr)
        self.read(top.STATUS)
        for ctx in range(top.NCTX):
            self.read(ctx_addr(ctx, top.R_STATE), mask=0x3FF)
            self.read(ctx_addr(ctx, top.R_CNT_CTX))

    # Channel stream
    def chan_beats(self, ctx, gen_, beats, last_index=None, tlast=True, lanes=None):
        """Send ``beats`` of ``Link.beats``, tlast on the final one.

        ``lanes`` is the NRX of the write, below which the beats carry their
        data and from which the testbench fills the lanes as the case asks.
        """
        for i, (tone, _, data) in enumerate(beats):
            final = i == len(beats) - 1 if last_index is None else i == last_index
            self.chan.append(("T", top.make_tuser(ctx, tone, gen_), int(final and tlast), data, lanes))

    def chan_write(self, ctx, gen_, link):
        self.chan_beats(ctx, gen_, link.beats(ctx, gen_), lanes=link.nrx)

    def chan_post(self, name):
        self.chan.append(("B", name))

    def chan_wait(self, name):
        self.chan.append(("A", name))

    def chan_pace(self, wait):
        """Wait of the next beat: cycles offered with chan_tready low."""
        self.chan.append(("P", wait, wait))

    # Vector stream
    def vectors(self, ctx, gen_, link, count, last="end", tones=None):
        """``count`` vectors of a link; ``last`` is "end", "none" or a period."""
        tones, y = link.draw(count, tones)
        for i in range(count):
            if last == "end":
                tlast = i == count - 1
            elif last == "none":
                tlast = False
            else:
                tlast = (i + 1) % last == 0 or i == count - 1
            self.vec_raw(ctx, int(tones[i]), gen_, y[i], tlast, lanes=link.nrx)

    def vec_raw(self, ctx, tone, gen_, y, tlast=False, lanes=None, prior=False):
        """One vector; ``lanes`` as in ``chan_beats``, for the write it is detected against."""
        self.vec.append(("T", top.make_tuser(ctx, tone, gen_, prior), int(tlast), lane_word(y), lanes))

    def vec_post(self, name):
        self.vec.append(("B", name))

    def vec_wait(self, name):
        self.vec.append(("A", name))

    def vec_gap(self, cycles):
        self.vec.append(("G", cycles))

    def vec_pace(self, low, high=None):
        """Wait of the next vector: cycles offered with vec_tready low."""
        self.vec.append(("P", low, low if high is None else high))

    # Prior stream
    def prior_beat(self, ctx, tone, gen_, llrs, tlast=False):
        """One prior beat of ``(NSS_MAX, 12)`` a priori LLRs in the record's layout."""
        self.prior.append(("T", top.make_tuser(ctx, tone, gen_), int(tlast), top.prior_word(llrs, self.build)))

    def prior_post(self, name):
        self.prior.append(("B", name))

    def prior_wait(self, name):
        self.prior.append(("A", name))

    def prior_gap(self, cycles):
        self.prior.append(("G", cycles))

    def sink_stall(self, name, cycles, vectors):
        """Sink ready low for ``cycles`` from barrier ``name``, with ``vectors`` accepted meanwhile."""
        self.sink_stalls.append((name, cycles, vectors))
        self.extra_cycles += cycles

    def cycles(self, first, last, low, high):
        """Barrier ``last`` is posted ``low`` to ``high`` cycles after ``first``, in this phase."""
        self.spans.append((len(self.phases), first, last, low, high))

    def next_phase(self):
        """Close the scripts of this phase; a reset separates it from the next."""
        self.phases.append((self.apb, self.chan, self.vec, self.prior))
        self.apb, self.chan, self.vec, self.prior = [], [], [], []

    def vector_count(self):
        """Vectors of the current phase."""
        return sum(1 for op in self.vec if op[0] == "T")

    def timeout_cycles(self):
        scripts = self.phases + [(self.apb, self.chan, self.vec, self.prior)]
        beats = sum(len(chan) + len(vec) + len(prior) for _, chan, vec, prior in scripts)
        lines = sum(len(apb) for apb, _, _, _ in scripts)
        waits = sum(op[1] for apb, _, _, _ in scripts for op in apb if op[0] == "D")
        return 20000 * len(scripts) + 8 * beats + 4 * lines + waits + self.extra_cycles


# ----------------------------------------------------------------------------
# Common shapes
# ----------------------------------------------------------------------------
def single_context(name, nss, mods, k, m, snr_db, length, count, last="end", channel="iid", rank=1, ctx=0,
                   build=top.DEFAULT):
    """One context, one write, ``count`` vectors, counters read at the end."""
    case = Case(name, build)
    link = Link(case, nss, mods, snr_db, length, channel=channel, rank=rank)
    case.program(ctx, link, k=k, m=m, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    case.vectors(ctx, 0, link, count, last=last)
    case.apb_count("REC", count)
    case.read_counters()
    return case


def multi_context(name, specs, count, last=50, build=top.DEFAULT):
    """Several contexts written once, vectors spread over them at random.

    ``specs`` holds ``(nss, mods, k, m, snr_db, length, channel)`` per
    context, placed at consecutive store ranges, and optionally the NRX of
    the context last.
    """
    case = Case(name, build)
    links = []
    base = 0
    for ctx, (nss, mods, k, m, snr_db, length, channel, *nrx) in enumerate(specs):
        link = Link(case, nss, mods, snr_db, length, channel=channel, nrx=nrx[0] if nrx else None)
        case.program(ctx, link, k=k, m=m, base=base, arm_gen=0)
        links.append(link)
        base += length
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    for ctx in range(len(links)):
        case.wait_ready(ctx, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    choice = case.rng.integers(0, len(links), count)
    draws = [link.draw(int(np.sum(choice == ctx))) for ctx, link in enumerate(links)]
    used = [0] * len(links)
    remaining = [int(np.sum(choice == ctx)) for ctx in range(len(links))]
    for ctx in choice:
        ctx = int(ctx)
        i = used[ctx]
        used[ctx] += 1
        remaining[ctx] -= 1
        tlast = remaining[ctx] == 0 or (last and used[ctx] % last == 0)
        case.vec_raw(ctx, int(draws[ctx][0][i]), 0, draws[ctx][1][i], tlast, lanes=links[ctx].nrx)
    case.apb_count("REC", count)
    case.read_counters()
    return case


# ----------------------------------------------------------------------------
# Datapath scenarios
# ----------------------------------------------------------------------------
def qpsk_1ss_smoke(name):
    return single_context(name, 1, [QPSK], k=2, m=0, snr_db=10.0, length=8, count=16)


def paper_4ss_16qam_k6_m3(name):
    return single_context(name, 4, [QAM16] * 4, k=6, m=3, snr_db=16.0, length=64, count=300, last=100)


def full_coverage_1ss(name):
    specs = [
        (1, [QAM64], 8, 0, 18.0, 32, "iid"),
        (1, [QAM16], 4, 0, 12.0, 32, "iid"),
        (1, [QAM256], 16, 0, 24.0, 32, "iid"),
        (1, [QPSK], 2, 0, 4.0, 32, "iid"),
    ]
    return multi_context(name, specs, 400)


def qpsk_2ss_k16(name):
    return single_context(name, 2, [QPSK, QPSK], k=16, m=0, snr_db=6.0, length=32, count=200, last=50)


def mixed_mod_2ss_swap(name):
    case = Case(name)
    length = 64
    h = gen.iid_channel(case.rng, length)
    # alternate the strong column from tone to tone so the sort order swaps
    scale = np.ones((length, 1, 4))
    scale[0::2, :, 0] = 2.0
    scale[1::2, :, 1] = 2.0
    links = [
        Link(case, 2, [QAM256, QPSK], 26.0, length, h=h * scale),
        Link(case, 2, [QPSK, QAM64], 22.0, length, h=gen.iid_channel(case.rng, length) * scale[:, :, ::-1]),
    ]
    case.program(0, links[0], k=8, m=1, base=0, arm_gen=0)
    case.program(1, links[1], k=5, m=2, base=length, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.chan_write(1, 0, links[1])
    case.vec_wait("configured")
    case.vectors(0, 0, links[0], 200, last=100)
    case.vectors(1, 0, links[1], 200, last=100)
    case.apb_count("REC", 400)
    case.read_counters()
    return case


def m_full_depth(name):
    specs = [
        (4, [QAM16] * 4, 4, 8, 20.0, 32, "iid"),
        (2, [QAM64, QAM16], 16, 4, 24.0, 32, "iid"),
        (1, [QPSK], 2, 2, 8.0, 32, "iid"),
    ]
    return multi_context(name, specs, 300)


def m_zero(name):
    specs = [
        (3, [QAM64] * 3, 8, 0, 24.0, 32, "iid"),
        (4, [QPSK] * 4, 16, 0, 10.0, 32, "iid"),
        (2, [QAM256, QAM256], 12, 0, 30.0, 32, "iid"),
    ]
    return multi_context(name, specs, 300)


def m_odd_1ss(name):
    specs = [
        (1, [QAM256], 4, 1, 26.0, 32, "iid"),
        (1, [QPSK], 2, 1, 6.0, 32, "iid"),
        (3, [QAM16] * 3, 5, 3, 16.0, 32, "iid"),
        (1, [QAM4096], 16, 1, 40.0, 32, "iid"),
    ]
    return multi_context(name, specs, 300)


def equal_peds(name):
    case = Case(name)
    length = 8
    # real, orthogonal columns of equal gain: father terms of y = 0 sit midway
    h = np.zeros((length, 4, 4), dtype=complex)
    for j in range(4):
        h[:, j, j] = 0.5
    h[4:] *= 1j
    links = [
        Link(case, 2, [QAM16, QAM16], 6.0, length, h=h),
        Link(case, 1, [QPSK], 3.0, length, h=h),
        Link(case, 4, [QAM64] * 4, 0.0, length, h=h),
    ]
    settings = [(6, 0), (2, 1), (16, 2)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * length, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    count = 0
    for ctx, link in enumerate(links):
        for tone in range(length):
            grid = case.rng.integers(-1, 2, (6, 4, 2))
            for y in [np.zeros((4, 2), dtype=np.int64)] + list(grid):
                case.vec_raw(ctx, tone, 0, y)
                count += 1
        case.vectors(ctx, 0, link, 20)
        count += 20
    case.apb_count("REC", count)
    case.read_counters()
    return case


def fullscale_4096qam(name):
    case = Case(name)
    length = 16
    top_value = (1 << 15) - 1
    signs = case.rng.choice([-1.0, 1.0], (length, 4, 4, 2))
    h_full = (signs[..., 0] + 1j * signs[..., 1]) * (top_value / 4096.0)
    links = [
        Link(case, 2, [QAM4096, QAM4096], 40.0, length, h=h_full),
        Link(case, 2, [QAM16, QAM16], 20.0, length, h=h_full[:, :, ::-1].copy()),
        Link(case, 2, [QAM4096, QAM1024], 45.0, length),
    ]
    settings = [(16, 2), (8, 0), (16, 1)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * length, clip=100, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    count = 0
    for ctx, link in enumerate(links):
        for tone in range(length):
            extremes = case.rng.choice([-(1 << 15), top_value], (4, 2))
            case.vec_raw(ctx, tone, 0, extremes)
            case.vec_raw(ctx, tone, 0, np.full((4, 2), -(1 << 15)))
            count += 2
        case.vectors(ctx, 0, link, 40)
        count += 40
    case.apb_count("REC", count)
    case.read_counters()
    return case


def near_singular_floor_n0(name):
    case = Case(name)
    links = [
        Link(case, 4, [QAM16] * 4, 60.0, 32, channel="nearsing"),
        Link(case, 2, [QAM64] * 2, 60.0, 32, channel="nearsing"),
    ]
    settings = [(8, 2), (8, 0)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, n0=16, base=ctx * 32, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        case.vectors(ctx, 0, link, 150)
    case.apb_count("REC", 300)
    case.read(top.CTX_BASE + top.R_SIGMA, 64)
    case.read_counters()
    return case


def rank_deficient(name):
    case = Case(name)
    links = [
        Link(case, 2, [QAM16] * 2, 30.0, 32, channel="rank", rank=1),
        Link(case, 4, [QPSK] * 4, 20.0, 32, channel="rank", rank=2),
        Link(case, 3, [QAM64] * 3, 30.0, 32, channel="rank", rank=1),
    ]
    settings = [(8, 1), (16, 2), (8, 0)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * 32, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        case.vectors(ctx, 0, link, 100)
    case.apb_count("REC", 300)
    case.read_counters()
    return case


def nss_below_max_unused_cols(name):
    specs = [
        (2, [QAM64, QAM64], 8, 1, 24.0, 32, "iid"),
        (1, [QAM16], 4, 0, 14.0, 32, "iid"),
        (3, [QPSK, QAM16, QPSK], 6, 2, 16.0, 32, "iid"),
    ]
    return multi_context(name, specs, 300)


def hiqam_4ss_positions(name):
    case = Case(name)
    length = 16
    # rotate column gains over the tones, so each stream takes every sorted position
    gains = np.array([0.4, 0.7, 1.0, 1.4])
    scale = np.ones((length, 1, 4))
    for tone in range(length):
        scale[tone, 0, :] = np.roll(gains, tone)
    h = gen.iid_channel(case.rng, length) * scale
    link = Link(case, 4, [QAM256, QAM1024, QAM4096, QAM256], 40.0, length, h=h)
    case.program(0, link, k=4, m=2, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.vec_wait("configured")
    case.vectors(0, 0, link, 4 * length, last=32, tones=np.arange(4 * length) % length)
    case.vectors(0, 0, link, 96, last=48)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    return case


def orthogonal_channel(rng, length, gains):
    """Channels with orthogonal columns of the given gains."""
    q, _ = np.linalg.qr(gen.complex_normal(rng, (length, 4, 4)))
    return q * np.asarray(gains, dtype=np.float64)[None, None, :]


# father-term targets in level units: the outer levels, inside and past them, and near zero
OUTER_TARGETS = [63.0, 62.4, 63.8, 66.0, 90.0]
ZERO_TARGETS = [0.0, 0.4, -0.6, 1.5]


def zf_4096qam_outer_levels(name):
    case = Case(name)
    length = 8
    gains = [0.9, 1.0, 1.1, 0.8]
    links = [
        Link(case, 1, [QAM4096], 25.0, length, h=orthogonal_channel(case.rng, length, gains)),
        Link(case, 2, [QAM4096, QAM4096], 30.0, length, h=orthogonal_channel(case.rng, length, gains)),
        Link(case, 2, [QAM4096, QAM4096], 28.0, length, h=orthogonal_channel(case.rng, length, gains)),
        Link(case, 4, [QAM4096] * 4, 50.0, length, h=orthogonal_channel(case.rng, length, [0.5, 0.6, 0.7, 0.8])),
    ]
    settings = [(1, 2), (16, 2), (4, 3), (8, 8)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * length, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")

    corners = [(a, b) for a in (63.0, -63.0) for b in (63.0, -63.0)]
    mixed = [(63.8, -62.4), (-66.0, 63.0), (90.0, -90.0), (63.0, 0.4), (-0.6, -63.0), (1.5, 63.8)]
    values = OUTER_TARGETS + [-v for v in OUTER_TARGETS] + ZERO_TARGETS
    count = 0
    for ctx, link in enumerate(links):
        for tone in range(length):
            # every corner and mix on every stream, then random picks
            pairs = corners + mixed
            targets = np.array([[pair] * link.nss for pair in pairs], dtype=np.float64)
            picks = case.rng.choice(values, (4, link.nss, 2))
            targets = np.concatenate([targets, picks])
            y = link.place(np.full(len(targets), tone), targets)
            case.vec_raw(ctx, tone, 0, np.zeros((4, 2), dtype=np.int64))
            for row in y:
                case.vec_raw(ctx, tone, 0, row)
            count += len(targets) + 1
        case.vec_raw(ctx, 0, 0, np.zeros((4, 2), dtype=np.int64), True)
        count += 1
    case.apb_count("REC", count)
    case.read_counters()
    return case


# ----------------------------------------------------------------------------
# Rate scenarios
# ----------------------------------------------------------------------------
def four_ctx_throughput(name):
    specs = [
        (4, [QAM16] * 4, 8, 2, 18.0, 64, "iid"),
        (2, [QAM64, QPSK], 4, 1, 20.0, 64, "iid"),
        (1, [QAM256], 2, 0, 26.0, 64, "iid"),
        (3, [QPSK] * 3, 6, 0, 10.0, 64, "iid"),
    ]
    case = multi_context(name, specs, 10000, last=100)
    case.check_latency = True
    case.min_rate = (1, 1)
    case.orders = 1
    return case


def two_slot_throughput(name):
    specs = [
        (4, [QAM16] * 4, 16, 2, 18.0, 64, "iid"),
        (2, [QAM64] * 2, 12, 0, 22.0, 64, "iid"),
        (1, [QAM256], 9, 0, 26.0, 64, "iid"),
    ]
    case = multi_context(name, specs, 3000, last=100)
    case.check_latency = True
    case.min_rate = (1, 2)
    case.orders = 1
    return case


def every_mode(build):
    """Modes ``(nss, mods, k, m)`` over every NSS, K slot count and M extreme.

    Modulations are dealt round the streams so that every one appears at every
    NSS. One-slot K runs 1 to 8 and two-slot K 9 to 16.
    """
    modes = []
    deal = 0
    one_slot = [1, 8, 5, 3, 2, 7]
    two_slot = [16, 9, 12, 14]
    for nss in range(1, build.nss_max + 1):
        count = max(4, -(-6 // nss))
        for i in range(count):
            mods = [(deal + s) % 6 for s in range(nss)]
            deal += nss
            k = one_slot[(nss + i) % len(one_slot)] if i % 2 == 0 else two_slot[(nss + i) % len(two_slot)]
            m = 0 if (i // 2) % 2 == 0 else 2 * nss
            modes.append((nss, mods, min(k, build.k_max), m))
    return modes


def latency_every_mode(name):
    case = Case(name)
    length = 16
    per_mode = 24
    modes = every_mode(case.build)
    rounds = [modes[i : i + top.NCTX] for i in range(0, len(modes), top.NCTX)]
    snr = {QPSK: 10.0, QAM16: 16.0, QAM64: 22.0, QAM256: 28.0, QAM1024: 34.0, QAM4096: 40.0}
    for index, settings in enumerate(rounds):
        gen_ = index % 4
        links = []
        if index:
            case.apb_wait(f"ready{index - 1}")
        for ctx, (nss, mods, k, m) in enumerate(settings):
            link = Link(case, nss, mods, max(snr[code] for code in mods), length)
            links.append(link)
            case.program(ctx, link, k=k, m=m, base=ctx * length, arm_gen=gen_)
        case.apb_post(f"armed{index}")
        for ctx in range(len(settings)):
            case.wait_ready(ctx, gen_)
        case.apb_post(f"ready{index}")

        case.chan_wait(f"armed{index}")
        if index:
            case.chan_wait(f"sent{index - 1}")
        for ctx, link in enumerate(links):
            case.chan_write(ctx, gen_, link)

        # vectors of the round's contexts interleaved, tlast on each one's last
        case.vec_wait(f"ready{index}")
        draws = [link.draw(per_mode) for link in links]
        order = case.rng.permutation(np.repeat(np.arange(len(links)), per_mode))
        used = [0] * len(links)
        for ctx in order:
            ctx = int(ctx)
            i = used[ctx]
            used[ctx] += 1
            case.vec_raw(ctx, int(draws[ctx][0][i]), gen_, draws[ctx][1][i], used[ctx] == per_mode)
        case.vec_post(f"sent{index}")
    case.apb_count("REC", case.vector_count())
    case.read(top.LATENCY, case.build.latency)
    case.read_counters()
    case.check_latency = True
    return case


# ----------------------------------------------------------------------------
# Reduced-build scenarios
# ----------------------------------------------------------------------------
REDUCED = top.Build(2, 4, 128, 8)


def reduced_qpsk_2ss(name):
    return single_context(name, 2, [QPSK, QPSK], k=4, m=0, snr_db=8.0, length=32, count=200, last=50,
                          ctx=1, build=REDUCED)


def reduced_16qam_k4_m1(name):
    specs = [
        (2, [QAM16, QAM16], 4, 1, 18.0, 64, "iid"),
        (1, [QAM16], 4, 1, 12.0, 32, "iid"),
        (2, [QAM16, QPSK], 4, 1, 16.0, 32, "nearsing"),
    ]
    return multi_context(name, specs, 400, build=REDUCED)


def reduced_throughput(name):
    specs = [
        (2, [QAM16, QAM16], 4, 1, 18.0, 32, "iid"),
        (1, [QAM256], 3, 2, 26.0, 32, "iid"),
        (2, [QAM64, QPSK], 2, 0, 22.0, 32, "iid"),
        (2, [QAM4096, QAM1024], 4, 4, 45.0, 32, "iid"),
    ]
    case = multi_context(name, specs, 4000, last=100, build=REDUCED)
    case.check_latency = True
    case.min_rate = (1, 1)
    case.orders = 1
    return case


# ----------------------------------------------------------------------------
# Context and error scenarios
# ----------------------------------------------------------------------------
def ctx_rewrite_drain(name):
    case = Case(name)
    old = Link(case, 2, [QAM16, QAM16], 18.0, 32)
    new = Link(case, 3, [QPSK, QAM64, QPSK], 20.0, 48)
    other = Link(case, 1, [QAM64], 20.0, 32)
    case.program(0, old, k=4, m=0, base=0, arm_gen=0)
    case.program(1, other, k=8, m=1, base=64, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.program(0, new, k=8, m=1, base=0, arm_gen=1)
    case.apb_post("rearmed")

    case.chan_wait("configured")
    case.chan_write(0, 0, old)
    case.chan_write(1, 0, other)
    case.chan_wait("drained")
    case.chan_wait("rearmed")
    case.chan_write(0, 1, new)

    # the old packet ends while context 1 keeps streaming
    case.vec_wait("configured")
    old_tones, old_y = old.draw(150)
    other_tones, other_y = other.draw(300)
    new_tones, new_y = new.draw(150)
    j = 0
    for i in range(150):
        case.vec_raw(0, int(old_tones[i]), 0, old_y[i], i == 149)
        if i % 2:
            case.vec_raw(1, int(other_tones[j]), 0, other_y[j], False)
            j += 1
    case.vec_post("drained")
    for i in range(150):
        case.vec_raw(0, int(new_tones[i]), 1, new_y[i], i == 149)
        if i % 2:
            case.vec_raw(1, int(other_tones[j]), 0, other_y[j], j == 299)
            j += 1
    while j < 300:
        case.vec_raw(1, int(other_tones[j]), 0, other_y[j], j == 299)
        j += 1
    case.apb_count("REC", 600)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE))
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read_counters()
    return case


def drain_commit_cross_ctx(name, build=top.DEFAULT):
    case = Case(name, build)
    first = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    second = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    third = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    other = Link(case, 1, [QAM64], 20.0, 16)
    case.program(0, first, k=4, m=1, base=0, arm_gen=0)
    case.program(1, other, k=4, m=0, base=16, arm_gen=0)
    case.apb_post("configured")

    case.chan_wait("configured")
    case.chan_write(0, 0, first)
    case.chan_write(1, 0, other)
    case.chan_wait("gen0_done")
    case.chan_write(0, 1, second)
    case.chan_wait("gen1_done")
    case.chan_write(0, 2, third)

    # the first vector of generation 1 arrives while context 0 drains, and is
    # held until its write is stored
    case.vec_wait("configured")
    case.vectors(0, 0, first, 30)
    case.vec_post("gen0_done")
    case.vec_gap(4)
    case.vectors(0, 1, second, 30)
    case.vec_post("gen1_done")

    # context 1 streams through the drain and the commit of generation 2
    case.vectors(1, 0, other, 200, last="none")
    case.vectors(0, 2, third, 30)
    case.vectors(1, 0, other, 10)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_STATE), top.READY | 2 << 4, STATE_MASK)
    case.read_counters()
    return case


def stale_and_hold(name, build=top.DEFAULT):
    case = Case(name, build)
    link0 = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    link1 = Link(case, 1, [QAM64], 20.0, 16)
    case.program(0, link0, k=4, m=1, base=0, arm_gen=1)
    case.program(1, link1, k=8, m=0, base=16, arm_gen=2)
    case.write(top.HOLD_LIMIT, 300)
    case.write(top.IRQ_ENABLE, 0x3F)
    case.apb_post("configured")
    case.wait_ready(0, 1)
    case.apb_post("ctx0_ready")
    case.apb_wait("held_done")
    case.wait_ready(1, 2)
    case.apb_post("ctx1_ready")

    case.chan_wait("configured")
    case.chan_write(0, 1, link0)
    case.chan_wait("held_done")
    case.chan_write(1, 2, link1)

    case.vec_wait("ctx0_ready")
    case.vectors(0, 1, link0, 10, last="none")
    _, y = link0.draw(8)
    for i, stale_gen in enumerate([3, 0, 3, 0]):
        case.vec_raw(0, i, stale_gen, y[i])
    case.vec_raw(0, 16, 1, y[4])
    case.vec_raw(0, 300, 1, y[5])
    case.vectors(0, 1, link0, 10)
    # context 1 has no channel: the first vector expires, the rest are NOCHAN
    _, y1 = link1.draw(6)
    for i in range(6):
        case.vec_raw(1, i, 2, y1[i], i == 5)
    case.vec_post("held_done")
    case.vec_wait("ctx1_ready")
    case.vectors(1, 2, link1, 20)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, 0x0F)
    case.write(top.STATUS, 0x05)
    case.read(top.STATUS, 0x0A)
    case.read_counters()
    return case


def source_rule_cross_ctx(name, build=top.DEFAULT):
    case = Case(name, build)
    old = Link(case, 2, [QAM16, QAM64], 20.0, 16)
    new = Link(case, 2, [QAM64, QAM16], 22.0, 16)
    other = Link(case, 1, [QAM256], 26.0, 16)
    later = Link(case, 3, [QPSK, QAM16, QPSK], 14.0, 16)
    case.program(0, old, k=4, m=1, base=0, arm_gen=0)
    case.program(1, other, k=8, m=0, base=16, arm_gen=0)
    case.program(2, later, k=6, m=2, base=32, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.program(0, new, k=12, m=2, base=0, arm_gen=1)
    case.apb_post("rearmed")

    # Context 0's next write waits for its tlast vector, which is queued
    # behind held vectors of contexts 1 and 2, so their writes pass it
    case.chan_wait("configured")
    case.chan_write(0, 0, old)
    case.chan_post("ctx0_written")
    case.chan_wait("ctx1_at_head")
    case.chan_write(1, 0, other)
    case.chan_write(2, 0, later)
    case.chan_wait("ctx0_tlast_sent")
    case.chan_wait("rearmed")
    case.chan_write(0, 1, new)

    case.vec_wait("ctx0_written")
    case.vectors(0, 0, old, 30, last="none")
    case.vec_post("ctx1_at_head")
    case.vectors(1, 0, other, 12, last="none")
    case.vectors(2, 0, later, 12, last="none")
    _, y = old.draw(1)
    case.vec_raw(0, 5, 0, y[0], True)
    case.vec_post("ctx0_tlast_sent")
    case.vectors(0, 1, new, 30)
    case.vectors(1, 0, other, 8)
    case.vectors(2, 0, later, 8)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_ACTIVE_MODE))
    case.read_counters()
    return case


def empty_ctx_hold(name, build=top.DEFAULT):
    case = Case(name, build)
    link0 = Link(case, 2, [QAM64, QPSK], 22.0, 16)
    link2 = Link(case, 1, [QAM16], 14.0, 16)
    # vectors arrive before any programming and wait for the first commit
    case.vectors(0, 0, link0, 30, last=10)
    case.vectors(2, 0, link2, 20)
    case.vectors(0, 0, link0, 10)
    case.idle(200)
    case.program(0, link0, k=6, m=1, base=0, arm_gen=0)
    case.program(2, link2, k=3, m=0, base=16, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(2, 0, link2)
    case.chan_write(0, 0, link0)
    case.apb_count("REC", 60)
    case.read_counters()
    return case


def missing_tlast_next_gen(name):
    case = Case(name)
    bad = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    good = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    case.program(0, bad, k=4, m=2, base=0, arm_gen=0)
    case.apb_post("configured")

    case.chan_wait("configured")
    case.chan_beats(0, 0, bad.beats(0, 0), tlast=False)
    case.chan_wait("gen0_done")
    case.chan_write(0, 1, good)

    case.vec_wait("configured")
    case.vectors(0, 0, bad, 10)
    case.vec_post("gen0_done")
    case.vectors(0, 1, good, 40, last=20)
    case.apb_count("REC", 50)
    case.read(ctx_addr(0, top.R_STATE), top.READY | 1 << 4, STATE_MASK)
    case.read_counters()
    return case


def malformed_writes(name):
    case = Case(name)
    length = 8
    links = {key: Link(case, 2, [QAM16, QPSK], 18.0, length) for key in "abcdefgh"}
    good = {key: Link(case, 2, [QAM16, QPSK], 18.0, length) for key in "abcdefgh"}
    bases = [0, 8, 16, 24]
    for ctx in range(4):
        case.program(ctx, links["a"], k=4, m=1, base=bases[ctx], arm_gen=0)
    case.apb_post("configured")

    # first beat is not tone 0
    case.chan_wait("configured")
    beats = links["a"].beats(0, 0)[4:]
    case.chan_beats(0, 0, beats)
    # a tone is skipped
    beats = links["b"].beats(1, 0)
    case.chan_beats(1, 0, beats[:12] + beats[16:])
    # tlast on tone 3 of 8
    beats = links["c"].beats(2, 0)
    case.chan_beats(2, 0, beats, last_index=15)
    # the tone changes inside a tone
    beats = links["d"].beats(3, 0)
    case.chan_beats(3, 0, beats[:6] + beats[8:])

    case.vec_wait("configured")
    for ctx, key in enumerate("abcd"):
        case.vectors(ctx, 0, links[key], 3)
    case.vec_post("bad0_done")

    # next generation of every context is good, armed again for it
    case.apb_wait("bad0_done")
    for ctx in range(4):
        case.arm(ctx, 1)
    case.apb_post("rearmed1")
    case.chan_wait("bad0_done")
    case.chan_wait("rearmed1")
    for ctx, key in enumerate("abcd"):
        case.chan_write(ctx, 1, good[key])
    case.vec_wait("good1_ready")
    for ctx, key in enumerate("abcd"):
        case.vectors(ctx, 1, good[key], 5)
    case.vec_post("good1_done")
    for ctx in range(4):
        case.wait_ready(ctx, 1)
    case.apb_post("good1_ready")

    # context 0 is cut by a beat of context 1
    case.chan_wait("good1_done")
    case.chan_beats(0, 2, links["e"].beats(0, 2)[:9], tlast=False)
    case.chan_write(1, 2, good["e"])
    case.vec_wait("good1_done")
    case.vectors(0, 2, links["e"], 3)
    case.vec_wait("cut_ready")
    case.vectors(1, 2, good["e"], 4)
    case.vec_post("cut_done")
    case.apb_wait("good1_done")
    case.wait_ready(1, 2)
    case.apb_post("cut_ready")

    # context 2 is cut by a full write of context 0, so its generation 2
    # fails and the tlast vector of that generation is answered NOCHAN. The
    # vector waits for the cut so that no hold count can start.
    case.chan_wait("cut_done")
    case.chan_beats(2, 2, links["f"].beats(2, 2)[:6], tlast=False)
    case.chan_write(0, 3, good["a"])
    case.chan_post("gen2_cut")
    case.chan_wait("gen2_closed")
    case.chan_wait("gen2_checked")
    case.chan_write(2, 3, good["f"])
    case.vec_wait("gen2_cut")
    _, y = links["f"].draw(1)
    case.vec_raw(2, 0, 2, y[0], True)
    case.vec_post("gen2_closed")
    case.vectors(0, 3, good["a"], 3)
    case.apb_wait("gen2_cut")
    case.read(ctx_addr(2, top.R_STATE), 1 << 6 | 2 << 8 | 2 << 4, 0x3F3)
    case.apb_post("gen2_checked")
    case.wait_ready(2, 3)
    case.apb_post("gen3_ready")
    case.vec_wait("gen3_ready")
    case.vectors(2, 3, good["f"], 4)
    case.vec_post("gen3_done")

    # context 3: invalid K, then a range overlapping context 1, then good
    case.apb_wait("gen3_done")
    case.program(3, good["g"], k=0, m=1, base=24, arm_gen=2)
    case.apb_post("bad_k_armed")
    case.chan_wait("bad_k_armed")
    case.chan_write(3, 2, links["g"])
    case.vec_wait("gen3_done")
    case.vec_wait("bad_k_armed")
    case.vectors(3, 2, links["g"], 3)
    case.vec_post("bad_k_done")
    case.apb_wait("bad_k_done")
    case.read(ctx_addr(3, top.R_ARM), 0)
    case.read(ctx_addr(3, top.R_STATE), 1 << 6 | 2 << 8, 0x3C3)
    case.program(3, good["g"], k=4, m=1, base=10, arm_gen=3)
    case.apb_post("overlap_armed")
    case.chan_wait("overlap_armed")
    case.chan_write(3, 3, links["h"])
    case.vec_wait("overlap_armed")
    case.vectors(3, 3, links["h"], 3)
    case.vec_post("overlap_done")
    case.apb_wait("overlap_done")
    case.read(ctx_addr(3, top.R_ARM), 0)
    case.program(3, good["h"], k=4, m=1, base=40, arm_gen=0)
    case.apb_post("good3_armed")
    case.chan_wait("good3_armed")
    case.chan_write(3, 0, good["h"])
    case.vec_wait("good3_armed")
    case.vectors(3, 0, good["h"], 6)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(3, top.R_ARM), 0)
    case.read_counters()
    return case


def reset_mid_traffic(name):
    case = Case(name)
    link0 = Link(case, 2, [QAM16, QAM16], 18.0, 32)
    link1 = Link(case, 1, [QAM64], 20.0, 16)
    next1 = Link(case, 1, [QAM64], 20.0, 16)
    plain = Link(case, 1, [QPSK], 10.0, 64)

    # phase 1: two contexts, an open packet, an error and an open write
    case.program(0, link0, k=4, m=1, base=0, arm_gen=0)
    case.program(1, link1, k=8, m=0, base=32, arm_gen=0)
    case.program(2, link1, k=3, m=1, base=64, arm_gen=1)
    case.write(top.HOLD_LIMIT, 500)
    case.write(top.IRQ_ENABLE, 0x3F)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link0)
    case.chan_write(1, 0, link1)
    case.chan_wait("ctx1_done")
    case.chan_beats(1, 1, next1.beats(1, 1)[:5], tlast=False)
    case.chan_post("ctx1_open")
    case.vec_wait("configured")
    case.vectors(0, 0, link0, 60, last="none")
    case.vectors(1, 0, link1, 30)
    _, y = link0.draw(1)
    case.vec_raw(0, 3, 2, y[0])
    case.vec_post("ctx1_done")
    case.apb_count("REC", case.vector_count())
    case.apb_wait("ctx1_open")
    case.read(ctx_addr(1, top.R_STATE), top.WRITE | 1 << 4, 0x3FF)
    case.read(top.STATUS, top.ST_STALE)
    case.read(ctx_addr(2, top.R_ARM), 0x11)
    case.read_counters()
    case.next_phase()

    # phase 2: context 0 is written at once with the reset mode, and its
    # vectors are held until the write is stored
    case.chan_write(0, 0, plain)
    case.vectors(0, 0, plain, 40, last=20)
    case.read(top.HOLD_LIMIT, 0)
    case.read(top.IRQ_ENABLE, 0)
    case.read(top.STATUS, 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), top.SHADOW_RESET[top.R_MODE])
    case.read(ctx_addr(0, top.R_ACTIVE_N0), top.SHADOW_RESET[top.R_N0])
    for ctx in (1, 2):
        case.read(ctx_addr(ctx, top.R_STATE), 0, 0x3FF)
        case.read(ctx_addr(ctx, top.R_ARM), 0)
        case.read(ctx_addr(ctx, top.R_CNT_CTX), 0)
        for offset, value in top.SHADOW_RESET.items():
            case.read(ctx_addr(ctx, offset), value)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_STATE), top.READY, 0x3FF)
    case.read_counters()
    return case


def arm_gen_mismatch(name, build=top.DEFAULT):
    case = Case(name, build)
    first = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    second = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    third = Link(case, 3, [QPSK, QAM64, QAM16], 22.0, 24)
    case.program(0, first, k=4, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    # armed for generation 2, so the commit of generation 1 keeps the mode
    case.program(0, third, k=8, m=2, base=32, clip=64, label_inv=0x0F0, arm_gen=2)
    case.apb_post("armed2")
    case.wait_ready(0, 1)
    case.read(ctx_addr(0, top.R_ARM), 0x21)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(2, [QAM16, QAM16], 4, 0))
    case.apb_post("gen1_checked")
    case.wait_ready(0, 2)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(3, [QPSK, QAM64, QAM16], 8, 2))

    case.chan_wait("configured")
    case.chan_write(0, 0, first)
    case.chan_wait("gen0_done")
    case.chan_wait("armed2")
    case.chan_write(0, 1, second)
    case.chan_wait("gen1_done")
    case.chan_wait("gen1_checked")
    case.chan_write(0, 2, third)

    case.vec_wait("configured")
    case.vectors(0, 0, first, 20)
    case.vec_post("gen0_done")
    case.vectors(0, 1, second, 20)
    case.vec_post("gen1_done")
    case.vectors(0, 2, third, 20)
    case.apb_count("REC", 60)
    case.read_counters()
    return case


def arm_late_and_pending(name, build=top.DEFAULT):
    case = Case(name, build)
    first = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    second = Link(case, 3, [QAM64, QPSK, QAM16], 22.0, 16)
    third = Link(case, 1, [QAM256], 26.0, 16)
    case.program(0, first, k=4, m=0, base=0, arm_gen=0)
    case.apb_post("configured")

    # ARM for generation 1 while its first beat waits for generation 0 to drain
    case.wait_ready(0, 0)
    case.program(0, second, k=6, m=2, base=0)
    case.apb_post("programmed1")
    case.apb_wait("gen0_tlast_sent")
    case.idle(8)
    case.arm(0, 1)
    case.apb_post("armed1")
    case.wait_ready(0, 1)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(3, [QAM64, QPSK, QAM16], 6, 2))

    # late ARMs name the last write's generation or the one before it
    case.program(0, third, k=8, m=1, base=0)
    case.write_error(ctx_addr(0, top.R_ARM), 1 | 1 << 4)
    case.write_error(ctx_addr(0, top.R_ARM), 1 | 0 << 4)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.arm(0, 3)
    case.read(ctx_addr(0, top.R_ARM), 0x31)
    case.write(ctx_addr(0, top.R_ARM), 2 << 4)
    case.read(ctx_addr(0, top.R_ARM), 0x20)
    case.arm(0, 2)
    case.apb_post("armed2")
    case.wait_ready(0, 2)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(1, [QAM256], 8, 1))

    case.chan_wait("configured")
    case.chan_write(0, 0, first)
    # the drain holds this commit long after the ARM lands, which the model
    # is told as an order
    case.chan_wait("gen0_tlast_sent")
    case.chan_model_order("armed1")
    case.chan_write(0, 1, second)
    case.chan_wait("gen1_tlast_sent")
    case.chan_wait("armed2")
    case.chan_write(0, 2, third)

    # a burst just before the tlast vector keeps the drain long, and starts
    # once the next mode is written, so that only the ARM remains
    case.vec_wait("configured")
    case.vec_wait("programmed1")
    case.vectors(0, 0, first, 40)
    case.vec_post("gen0_tlast_sent")
    case.vectors(0, 1, second, 30)
    case.vec_post("gen1_tlast_sent")
    case.vectors(0, 2, third, 30)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    return case


def arm_commit_race(name, build=top.DEFAULT):
    case = Case(name, build)
    first = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    writes = [
        Link(case, 2, [QAM64, QAM16], 22.0, 8),
        Link(case, 1, [QAM256], 26.0, 8),
        Link(case, 3, [QPSK, QAM16, QAM64], 22.0, 8),
        Link(case, 2, [QAM1024, QPSK], 32.0, 8),
    ]
    case.program(0, first, k=4, m=1, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, first)
    case.vec_wait("configured")
    case.vectors(0, 0, first, 10)
    case.apb_count("REC", case.vector_count())

    # Each write below starts on the host's barrier, and the ARM two cycles
    # after it. A gap of one cycle puts the first beat's handshake two cycles
    # before the ARM's first access cycle, so the commit, three cycles after
    # the handshake, falls in the ARM's second access cycle. A gap of two puts
    # the ARM's second access cycle in the decision cycle, one cycle ahead of
    # the commit, which the ARM then defers and is taken by.
    def race(gen_, link, arm_gen, gap, before_commit):
        beats = link.beats(0, gen_)
        case.chan_wait(f"go{gen_}")
        case.chan.append(("G", gap))
        if before_commit:
            case.chan_model_order(f"armed{gen_}")
        case.chan_beats(0, gen_, beats[:1], tlast=False)
        case.chan_post(f"commit{gen_}")
        case.chan_beats(0, gen_, beats[1:])
        case.apb_post(f"go{gen_}")
        case.idle(2)
        if not before_commit:
            case.apb_model_order(f"commit{gen_}")
        if arm_gen == gen_ and not before_commit:
            case.write_error(ctx_addr(0, top.R_ARM), 1 | arm_gen << 4)
        else:
            case.arm(0, arm_gen)
        case.apb_post(f"armed{gen_}")
        case.wait_ready(0, gen_)

    # ARM for the committing generation in the commit cycle: refused
    case.program(0, writes[0], k=6, m=2, base=0)
    race(1, writes[0], 1, 1, False)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(2, [QAM16, QAM16], 4, 1))
    case.vec_wait("armed1")
    case.vectors(0, 1, writes[0], 10)
    case.apb_count("REC", case.vector_count())

    # the same ARM one cycle earlier, in the decision cycle: taken by the
    # commit that it defers
    case.program(0, writes[1], k=8, m=1, base=0)
    race(2, writes[1], 2, 2, True)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(1, [QAM256], 8, 1))
    case.vec_wait("armed2")
    case.vectors(0, 2, writes[1], 10)
    case.apb_count("REC", case.vector_count())

    # ARM for the next generation in the commit cycle: kept for that one
    case.program(0, writes[2], k=5, m=3, base=0)
    race(3, writes[1], 0, 1, False)
    case.read(ctx_addr(0, top.R_ARM), 0x01)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(1, [QAM256], 8, 1))
    case.apb_post("gen3_checked")
    case.vec_wait("gen3_checked")
    case.vectors(0, 3, writes[1], 10)
    case.vec_post("gen3_tlast_sent")
    case.chan_wait("gen3_tlast_sent")
    case.chan_write(0, 0, writes[2])
    case.wait_ready(0, 0)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(3, [QPSK, QAM16, QAM64], 5, 3))
    case.apb_post("gen0_ready")
    case.vec_wait("gen0_ready")
    case.vectors(0, 0, writes[2], 10)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    return case


def vec_in_commit_cycle(name, build=top.DEFAULT):
    case = Case(name, build)
    links = [Link(case, 2, [QAM16, QAM64], 20.0, 8) for _ in range(4)]
    case.program(0, links[0], k=4, m=1, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.vec_wait("configured")
    case.vectors(0, 0, links[0], 10)
    case.apb_count("REC", case.vector_count())

    # An old-generation vector offered in the first beat's handshake cycle is
    # admitted before the pending flag is set. Offered one cycle later, with
    # the flag set, or three cycles later, in the commit cycle, it is held and
    # then meets the new generation (stale).
    for gen_, gap in ((1, 0), (2, 1), (3, 3)):
        beats = links[gen_].beats(0, gen_)
        _, y = links[gen_ - 1].draw(1)
        case.apb_post(f"go{gen_}")
        case.chan_wait(f"go{gen_}")
        if not gap:
            case.chan_model_order(f"offered{gen_}")
        case.chan_beats(0, gen_, beats[:1], tlast=False)
        case.chan_post(f"commit{gen_}")
        case.chan_beats(0, gen_, beats[1:])
        case.vec_wait(f"go{gen_}")
        if gap:
            case.vec_gap(gap)
            case.vec.append(("O", f"commit{gen_}"))
        case.vec_raw(0, 3, gen_ - 1, y[0], True)
        case.vec_post(f"offered{gen_}")
        case.wait_ready(0, gen_)
        case.apb_post(f"ready{gen_}")
        case.vec_wait(f"ready{gen_}")
        case.vectors(0, gen_, links[gen_], 10)
        case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_STALE)
    case.read_counters()
    return case


# ----------------------------------------------------------------------------
# Commit and admission sweep
# ----------------------------------------------------------------------------
IDLE_STATE_MASK = 0xFF007F


def sweep_offsets(latency):
    """Offsets of the first beat from the start of a burst, in cycles.

    Every cycle is taken around the start of the burst and around one latency
    into it, where the first vectors of the burst stop being in flight.
    """
    dense = set(range(-4, 9)) | set(range(latency - 4, latency + 5))
    return sorted(dense | set(range(8, latency - 4, 8)))


def commit_offset_sweep(name, build=top.DEFAULT):
    case = Case(name, build)
    length = 8
    modes = [(2, [QAM16, QAM16], 4, 1, 18.0), (1, [QAM64], 3, 0, 22.0)]
    nss, mods, k, m, snr = modes[0]
    old = Link(case, nss, mods, snr, length)
    other = Link(case, 2, [QAM16, QPSK], 18.0, length)
    case.program(0, old, k=k, m=m, base=0, arm_gen=0)
    case.program(1, other, k=4, m=0, base=16, arm_gen=0)
    case.write(top.HOLD_LIMIT, 16)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.wait_ready(1, 0)
    case.apb_post("ready")

    case.chan_wait("configured")
    case.chan_write(0, 0, old)
    case.chan_write(1, 0, other)

    # context 0 closes its first packet, so its next write may start
    case.vec_wait("ready")
    case.vectors(0, 0, old, 4)
    case.vectors(1, 0, other, 4, last="none")
    case.vec_post("sent")

    for index, offset in enumerate(sweep_offsets(case.build.latency)):
        old_gen, new_gen = index % 4, (index + 1) % 4
        nss, mods, k, m, snr = modes[(index + 1) % 2]
        new = Link(case, nss, mods, snr, length)

        # next mode armed, context 0 idle with nothing in flight
        case.apb_wait("sent" if index == 0 else f"sent{index - 1}")
        case.program(0, new, k=k, m=m, base=0, arm_gen=new_gen)
        case.poll(ctx_addr(0, top.R_STATE), top.READY | old_gen << 4, IDLE_STATE_MASK)
        case.apb_post(f"go{index}")

        # From offset 0 on, the first beat's handshake falls in the burst, so
        # every old vector of context 0 is admitted and the commit waits for
        # them. Before that, the first old vector is offered in the commit
        # cycle or later and is held, then stale.
        beats = new.beats(0, new_gen)
        case.chan_wait(f"go{index}")
        if offset >= 0:
            case.chan_model_order(f"burst{index}")
            if offset:
                case.chan.append(("G", offset))
        case.chan_beats(0, new_gen, beats[:1], tlast=False)
        case.chan_post(f"commit{index}")
        case.chan_beats(0, new_gen, beats[1:])

        # burst of old vectors of context 0 and vectors of context 1, one
        # every cycle, running past the first beat
        burst = max(offset, 0) + 12
        old_tones, old_y = old.draw(burst // 2)
        other_tones, other_y = other.draw(burst // 2 + 4)
        case.vec_wait(f"go{index}")
        if offset < 0:
            case.vec.append(("O", f"commit{index}"))
            case.vec_gap(-offset)
        for i in range(burst // 2):
            case.vec_raw(0, int(old_tones[i]), old_gen, old_y[i])
            case.vec_raw(1, int(other_tones[i]), 0, other_y[i])
        case.vec_post(f"burst{index}")

        # the new packet is held through the drain and the write
        for i in range(burst // 2, burst // 2 + 2):
            case.vec_raw(1, int(other_tones[i]), 0, other_y[i])
        case.vectors(0, new_gen, new, 4)
        for i in range(burst // 2 + 2, burst // 2 + 4):
            case.vec_raw(1, int(other_tones[i]), 0, other_y[i], i == burst // 2 + 3)
        case.vec_post(f"sent{index}")
        old = new

    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_STALE)
    case.read_counters()
    case.next_phase()

    # after reset, a write and its vectors from the first cycle, with the
    # reset mode
    plain = Link(case, 1, [QPSK], 10.0, 64)
    case.chan_write(0, 0, plain)
    case.vectors(0, 0, plain, 20)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_STATE), top.READY, 0xFF03FF)
    case.read_counters()
    return case


def apb_errors(name):
    case = Case(name)
    build = case.build
    # reset values
    case.read(top.ID, top.ID_VALUE)
    case.read(top.BUILD, build.build_register())
    case.read(top.LATENCY, build.latency)
    case.read(top.STATUS, 0)
    case.read(top.IRQ_ENABLE, 0)
    case.read(top.HOLD_LIMIT, 0)
    for ctx in range(4):
        for offset, value in top.SHADOW_RESET.items():
            case.read(ctx_addr(ctx, offset), value)
            if offset in (top.R_MODE, top.R_N0):
                active = top.R_ACTIVE_MODE if offset == top.R_MODE else top.R_ACTIVE_N0
                case.read(ctx_addr(ctx, active), value)
        case.read(ctx_addr(ctx, top.R_ARM), 0)
        case.read(ctx_addr(ctx, top.R_STATE), 0, 0x3FF)
        case.read(ctx_addr(ctx, top.R_SIGMA), 256)
        case.read(ctx_addr(ctx, top.R_DERIVED), 4 | 65536 << 8)
        case.read(ctx_addr(ctx, top.R_CNT_CTX), 0)
        case.read(ctx_addr(ctx, R_NRX), build.nrx_max)
        case.read(ctx_addr(ctx, R_ACTIVE_NRX), build.nrx_max)
        case.read(ctx_addr(ctx, top.R_PRIOR_GAIN), PRIOR_GAIN_RESET)
    for addr in top.COUNTERS:
        case.read(addr, 0)

    # refused writes
    for addr in [top.ID, top.BUILD, top.LATENCY, 0x020, 0x048, 0x01C, 0x04C, 0x0FC, 0x23C, 0x300, 0xFFC]:
        case.write_error(addr, 0xFFFFFFFF)
    for offset in [top.R_STATE, top.R_SIGMA, top.R_DERIVED, top.R_ACTIVE_MODE, top.R_ACTIVE_N0, top.R_CNT_CTX,
                   R_ACTIVE_NRX, top.R_PRIOR_GAIN]:
        case.write_error(ctx_addr(2, offset), 0x12345678)
    case.read(top.ID, top.ID_VALUE)
    case.read(ctx_addr(2, top.R_STATE), 0, 0x3FF)

    # N0 floor and derived terms
    for value in [0, 1, 15]:
        case.write_error(ctx_addr(1, top.R_N0), value)
    case.read(ctx_addr(1, top.R_N0), 0x100)
    case.write(ctx_addr(1, top.R_N0), 16)
    case.read(ctx_addr(1, top.R_SIGMA), 64)
    case.read(ctx_addr(1, top.R_DERIVED), 0 | 65536 << 8)
    case.write(ctx_addr(1, top.R_N0), 1000)
    case.read(ctx_addr(1, top.R_SIGMA), 505)
    case.read(ctx_addr(1, top.R_DERIVED), 5 | 33554 << 8)
    case.read(ctx_addr(1, top.R_PRIOR_GAIN))
    case.write(ctx_addr(1, top.R_N0), 0xFFFFFFFF)
    case.read(ctx_addr(1, top.R_DERIVED), 27 | 32768 << 8)
    case.read(ctx_addr(1, top.R_PRIOR_GAIN))
    case.read(ctx_addr(1, top.R_ACTIVE_N0), 0x100)

    # field masks
    case.write(ctx_addr(1, top.R_MODE), 0xFFFFFFFF)
    case.read(ctx_addr(1, top.R_MODE), 0x1FF77777)
    case.write(ctx_addr(1, top.R_LLR), 0xFFFFFFFF)
    case.read(ctx_addr(1, top.R_LLR), 0x17FFF)
    case.read(ctx_addr(1, top.R_PRIOR_GAIN))
    case.write(ctx_addr(1, top.R_LABEL1), 0xFFFFFFFF)
    case.read(ctx_addr(1, top.R_LABEL1), 0x0FFFFFFF)
    case.write(ctx_addr(1, top.R_STORE), 0xFFFFFFFF)
    case.read(ctx_addr(1, top.R_STORE), 0x0FFF07FF)
    case.write(ctx_addr(1, R_NRX), 0xFFFFFFFF)
    case.read(ctx_addr(1, R_NRX), NRX_FIELD)
    case.read(ctx_addr(1, R_ACTIVE_NRX), build.nrx_max)
    case.write(ctx_addr(1, top.R_ARM), 0xFFFFFFFE)
    case.read(ctx_addr(1, top.R_ARM), 0x30)
    case.write(ctx_addr(1, top.R_ARM), 0)
    case.write(top.HOLD_LIMIT, 0xFFFFFFFF)
    case.read(top.HOLD_LIMIT, 0xFFFFFF)
    case.write(top.HOLD_LIMIT, 0)
    case.write(top.IRQ_ENABLE, 0xFFFFFFFF)
    case.read(top.IRQ_ENABLE, top.ST_FIELDS)
    case.write(top.IRQ_ENABLE, 0)
    case.read(ctx_addr(1, top.R_ACTIVE_MODE), 0x00100001)

    # a little traffic on context 0 with its reset mode, then the counters
    link = Link(case, 1, [QPSK], 8.0, 64)
    case.write(ctx_addr(0, top.R_N0), link.n0_int)
    case.arm(0, 1)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 1, link)
    case.vec_wait("configured")
    case.vectors(0, 1, link, 6, last="none")
    _, y = link.draw(2)
    case.vec_raw(0, 64, 1, y[0])
    case.vec_raw(0, 3, 3, y[1], True)
    case.apb_count("REC", 8)
    case.read_counters()
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), 0x00100001)
    case.write(top.CTRL, 1)
    for addr in top.COUNTERS:
        case.read(addr, 0)
    case.read(ctx_addr(0, top.R_CNT_CTX), 0)
    case.read(top.STATUS, 0x06)
    case.write(top.STATUS, 0x3F)
    case.read(top.STATUS, 0)
    return case


# ----------------------------------------------------------------------------
# Vector port scenarios
# ----------------------------------------------------------------------------
class Paced:
    """Vector source that gives the wait of each vector it sends.

    A vector offered in the cycle after the one before it was accepted waits
    one cycle behind a two-slot vector and none behind a one-slot one. An
    error record takes one slot whatever the K of its context.
    """

    def __init__(self, case):
        self.case = case
        self.k = {}
        self.next_wait = None

    def set_k(self, ctx, link, k):
        self.k[ctx] = fit_mode(self.case.build, link.nss, link.mods, k, 0)[2]

    def two_slot(self, ctx):
        return self.k.get(ctx, 1) > self.case.build.par

    def pause(self):
        """The next vector follows a barrier or a gap, so its wait is not given."""
        self.next_wait = None

    def send(self, ctx, tone, gen_, y, tlast=False, wait="auto", ok=True):
        case = self.case
        if wait == "auto":
            wait = self.next_wait
        if wait == "credit":
            # accepted in the first cycle in which a credit is back
            case.vec.append(("P", "credit", "credit"))
        elif wait is not None:
            low, high = wait if isinstance(wait, tuple) else (wait, wait)
            case.vec_pace(low, high)
        case.vec_raw(ctx, tone, gen_, y, tlast)
        if self.two_slot(ctx):
            self.next_wait = 1 if ok else 0
        else:
            self.next_wait = 0


class Draws:
    """Vectors of each context's link, taken in order."""

    def __init__(self, links, count):
        self.draws = {ctx: link.draw(count) for ctx, link in links.items()}
        self.used = dict.fromkeys(links, 0)

    def take(self, ctx):
        i = self.used[ctx]
        self.used[ctx] += 1
        tones, y = self.draws[ctx]
        return int(tones[i]), y[i]


def send_mixed(case, pacer, draws, ctxs, count, gen_=0, last=50):
    """``count`` vectors over ``ctxs`` at random, back to back."""
    for ctx in case.rng.choice(ctxs, count):
        ctx = int(ctx)
        tone, y = draws.take(ctx)
        pacer.send(ctx, tone, gen_, y, tlast=draws.used[ctx] % last == 0)


def stall_after(case, after, name, cycles, vectors):
    """Sink stall ``name`` once the records of the vectors sent before ``after`` have left.

    The host posts the stall's barrier, so the stall begins with every credit
    free.
    """
    case.sink_stall(name, cycles, vectors)
    case.vec_post(after)
    case.apb_wait(after)
    case.idle(case.build.latency + 20)
    case.apb_post(name)
    case.vec_wait(name)


def qr_delay(build):
    """Cycles from a tone entering the QR unit to its store write, at least."""
    return qr_latency(build)


def latency_mixed_slots(name, build=top.DEFAULT):
    case = Case(name, build)
    hold = 48
    links = {
        0: Link(case, 4, [QAM16] * 4, 18.0, 32),
        1: Link(case, 2, [QAM64, QPSK], 22.0, 32),
        2: Link(case, 1, [QAM256], 26.0, 16),
    }
    settings = {0: (8, 2, 0), 1: (16, 0, 32), 2: (9, 1, 64)}
    pacer = Paced(case)
    for ctx, (k, m, base) in settings.items():
        case.program(ctx, links[ctx], k=k, m=m, base=base, arm_gen=0)
        pacer.set_k(ctx, links[ctx], k)
    case.write(top.HOLD_LIMIT, hold)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.wait_ready(1, 0)
    case.apb_post("ready")

    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.chan_write(1, 0, links[1])
    case.chan_wait("ctx2_at_head")
    case.chan_write(2, 0, links[2])

    # one- and two-slot contexts back to back
    draws = Draws(links, 900)
    case.vec_wait("ready")
    send_mixed(case, pacer, draws, [0, 1], 200)

    # context 2 holds the stream until its write is stored, with the hold
    # count stopped by the write
    case.vec_post("ctx2_at_head")
    tone, y = draws.take(2)
    pacer.send(2, tone, 0, y, wait=(qr_delay(build), 20 * qr_delay(build)))
    send_mixed(case, pacer, draws, [0, 1, 2], 300)

    # context 3 has no channel: the head vector expires, the next one finds
    # the failed generation only from the second cycle after the expiry
    _, y3 = links[0].draw(3)
    pacer.send(3, 5, 0, y3[0], wait=hold, ok=False)
    pacer.send(3, 6, 0, y3[1], wait=1, ok=False)
    pacer.send(3, 7, 0, y3[2], tlast=True, ok=False)
    send_mixed(case, pacer, draws, [0, 1, 2], 300)
    for ctx in links:
        tone, y = draws.take(ctx)
        pacer.send(ctx, tone, 0, y, tlast=True)

    case.apb_count("REC", case.vector_count())
    case.read(top.LATENCY, build.latency)
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_HOLD)
    case.read_counters()
    case.check_latency = True
    case.orders = 1
    return case


def credit_stall_recovery(name, build=top.DEFAULT):
    case = Case(name, build)
    d_out = build.latency + 4
    links = {
        0: Link(case, 2, [QAM16, QAM16], 18.0, 16),
        1: Link(case, 1, [QAM64], 22.0, 16),
    }
    new = Link(case, 2, [QAM64, QPSK], 22.0, 16)
    pacer = Paced(case)
    case.program(0, links[0], k=4, m=1, base=0, arm_gen=0)
    case.program(1, links[1], k=12, m=0, base=16, arm_gen=0)
    pacer.set_k(0, links[0], 4)
    pacer.set_k(1, links[1], 12)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.wait_ready(1, 0)
    case.apb_post("ready")
    case.program(0, new, k=6, m=2, base=0, arm_gen=1)
    case.apb_post("armed1")

    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.chan_write(1, 0, links[1])
    case.chan_wait("ctx0_closed")
    case.chan_wait("armed1")
    case.chan_write(0, 1, new)

    draws = Draws(links, 2 * d_out + 200)
    case.vec_wait("ready")
    send_mixed(case, pacer, draws, [0, 1], 20)

    # Every credit is taken with the sink stalled, one per vector whatever its
    # slots. The vector after the last credit waits for the first record to
    # leave, and the ones after it are accepted at full rate again.
    stalls = [("stall_one", 0, 40), ("stall_two", 1, 20)]
    for barrier, ctx, extra in stalls:
        per_vector = 2 if pacer.two_slot(ctx) else 1
        stall_after(case, barrier + "_after", barrier, per_vector * d_out + build.latency + 200, d_out)
        case.vec_gap(4)
        for i in range(d_out + extra):
            tone, y = draws.take(ctx)
            wait = 0 if i == 0 else "credit" if i == d_out else "auto"
            pacer.send(ctx, tone, 0, y, wait=wait)
        case.vec_gap(400)
        pacer.pause()
        send_mixed(case, pacer, draws, [0, 1], 20)

    # A vector stops being in flight once its record is in the output buffer,
    # so context 0 commits and admits its next generation while the sink is
    # stalled
    old_count, new_count, other_count = 20, 15, 5
    stall_three = old_count + build.latency + qr_delay(build) + 16 * 4 + 600
    stall_after(case, "stall_three_after", "stall_three", stall_three, old_count + new_count + other_count)
    case.vec_gap(4)
    pacer.pause()
    for i in range(old_count):
        tone, y = draws.take(0)
        pacer.send(0, tone, 0, y, tlast=i == old_count - 1, wait=0 if i == 0 else "auto")
    case.vec_post("ctx0_closed")
    new_tones, new_y = new.draw(new_count)
    pacer.pause()
    for i in range(new_count):
        pacer.send(0, int(new_tones[i]), 1, new_y[i], tlast=i == new_count - 1)
    for i in range(other_count):
        tone, y = draws.take(1)
        pacer.send(1, tone, 0, y, tlast=i == other_count - 1)
    case.vec_gap(stall_three + 200)
    pacer.pause()
    send_mixed(case, pacer, draws, [1], 10)
    tone, y = draws.take(1)
    pacer.send(1, tone, 0, y, tlast=True)

    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_STATE), top.READY | 1 << 4, STATE_MASK)
    case.read_counters()
    case.check_latency = True
    case.orders = 1
    return case


def reset_credits_holds(name, build=top.DEFAULT):
    case = Case(name, build)
    d_out = build.latency + 4
    hold = 30
    links = {
        0: Link(case, 2, [QAM16, QAM16], 18.0, 16),
        1: Link(case, 2, [QPSK, QPSK], 10.0, 16),
        2: Link(case, 1, [QAM64], 22.0, 16),
    }
    pacer = Paced(case)
    for ctx, (k, base) in {0: (4, 0), 1: (16, 16), 2: (6, 32)}.items():
        pacer.set_k(ctx, links[ctx], k)
        if ctx < 2:
            case.program(ctx, links[ctx], k=k, m=0, base=base, arm_gen=0)
    case.write(top.HOLD_LIMIT, hold)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.wait_ready(1, 0)
    case.apb_post("ready")

    # phase 1: context 3's generation 1 fails by expiry, then the sink stalls
    # until every credit is taken and context 2's vector holds the stream
    # with its hold count running. The reset falls in that stall.
    case.apb_wait("expired")
    case.write(top.HOLD_LIMIT, 0)
    case.apb_post("limit_off")

    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.chan_write(1, 0, links[1])
    case.chan_wait("late")
    case.chan_write(2, 0, links[2])

    draws = Draws(links, d_out + 100)
    case.vec_wait("ready")
    _, y3 = links[0].draw(2)
    pacer.send(3, 1, 1, y3[0], wait=hold, ok=False)
    pacer.send(3, 2, 1, y3[1], wait=1, ok=False)
    send_mixed(case, pacer, draws, [0, 1], 10)
    case.vec_post("expired")
    case.vec_wait("limit_off")
    stall_after(case, "stall_p1_after", "stall_p1", 4 * d_out + 400, d_out)
    case.reset_after = ("stall_p1", 3 * d_out)
    case.apb_wait("stall_p1")
    case.idle(20 * d_out)
    case.program(2, links[2], k=6, m=0, base=32, arm_gen=0)
    case.apb_post("late")
    case.vec_gap(4)
    pacer.pause()
    for i in range(d_out):
        tone, y = draws.take(0)
        pacer.send(0, tone, 0, y, wait=0 if i == 0 else "auto")
    tone, y = draws.take(2)
    case.vec_raw(2, tone, 0, y, True)
    case.next_phase()

    # phase 2: the first channel beat and the first vector are offered at
    # once. Every context is EMPTY with no failed generation, and the hold
    # count starts from zero, so the vector of the generation that failed
    # before the reset and the head vectors of contexts 1 and 2 each expire
    # exactly at the limit written just after the reset. Context 0 then takes
    # every credit again.
    plain = Link(case, 1, [QPSK], 10.0, 64)
    case.chan_write(0, 0, plain)
    case.write(top.HOLD_LIMIT, 24)
    case.wait_ready(0, 0)
    case.apb_post("ctx0_ready")

    pacer = Paced(case)
    pacer.set_k(0, plain, 1)
    _, y = plain.draw(3)
    # the first vector is offered from the last cycle of the internal reset,
    # one cycle before its hold count can start
    pacer.send(3, 4, 1, y[0], wait=1 + 24, ok=False)
    pacer.send(1, 3, 0, y[1], wait=24, ok=False)
    pacer.send(2, 5, 0, y[2], wait=24, ok=False, tlast=True)
    tones, y = plain.draw(10 + d_out + 20 + 20)
    index = iter(range(len(tones)))
    pacer.pause()
    for _ in range(10):
        i = next(index)
        pacer.send(0, int(tones[i]), 0, y[i])
    case.vec_wait("ctx0_ready")
    stall_after(case, "stall_p2_after", "stall_p2", d_out + build.latency + 200, d_out)
    case.vec_gap(4)
    pacer.pause()
    for j in range(d_out + 20):
        i = next(index)
        pacer.send(0, int(tones[i]), 0, y[i], wait=0 if j == 0 else None if j == d_out else "auto")
    case.vec_gap(d_out + build.latency + 600)
    pacer.pause()
    for j in range(20):
        i = next(index)
        pacer.send(0, int(tones[i]), 0, y[i], tlast=j == 19)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_HOLD)
    for ctx in (1, 2, 3):
        case.read(ctx_addr(ctx, top.R_STATE), 1 << 6 | (1 if ctx == 3 else 0) << 8, 0x3FF)
    case.read_counters()
    case.check_latency = True
    case.orders = 1
    return case


def gen_edges_ready_drain_write(name, build=top.DEFAULT):
    case = Case(name, build)
    hold = 40
    length = 16
    latency = build.latency
    links = {
        0: Link(case, 2, [QAM16, QAM16], 18.0, length),
        1: Link(case, 1, [QAM64], 22.0, length),
    }
    gen2 = Link(case, 2, [QAM64, QPSK], 22.0, length)
    gen3 = Link(case, 1, [QAM256], 26.0, length)
    pacer = Paced(case)
    case.program(0, links[0], k=10, m=1, base=0, arm_gen=1)
    case.program(1, links[1], k=12, m=0, base=16, arm_gen=0)
    pacer.set_k(0, links[0], 10)
    pacer.set_k(1, links[1], 12)
    case.write(top.HOLD_LIMIT, hold)
    case.apb_post("configured")
    case.wait_ready(0, 1)
    case.wait_ready(1, 0)
    case.apb_post("ready")
    case.program(0, gen2, k=6, m=2, base=0, arm_gen=2)
    case.apb_post("armed2")
    case.wait_ready(0, 2)
    case.program(0, gen3, k=3, m=0, base=0, arm_gen=3)
    case.apb_post("armed3")

    case.chan_wait("configured")
    case.chan_write(0, 1, links[0])
    case.chan_write(1, 0, links[1])

    # the next write's first beat lands in the burst, with context 0's
    # vectors in flight, so the burst meets DRAIN
    case.chan_wait("burst2")
    case.chan.append(("G", 4))
    case.chan_model_order("burst2_done")
    beats = gen2.beats(0, 2)
    case.chan_beats(0, 2, beats[:1], tlast=False)
    case.chan_post("first_beat2")
    case.chan_beats(0, 2, beats[1:])
    case.chan_wait("gen2_closed")
    case.chan_wait("armed3")
    beats = gen3.beats(0, 3)
    case.chan_beats(0, 3, beats[:1], tlast=False)
    case.chan_post("first_beat3")
    case.chan_beats(0, 3, beats[1:])

    draws = Draws({0: links[0], 1: links[1]}, 200)
    other = {2: gen2, 3: gen3}
    other_draws = {g: link.draw(40) for g, link in other.items()}
    other_used = dict.fromkeys(other, 0)

    def vector(ctx, gen_, tone=None, **kwargs):
        """One vector; ``kwargs`` go to the pacer."""
        if ctx == 0 and gen_ in other:
            i = other_used[gen_]
            other_used[gen_] += 1
            t, y = int(other_draws[gen_][0][i]), other_draws[gen_][1][i]
        else:
            t, y = draws.take(ctx)
        pacer.send(ctx, t if tone is None else tone, gen_, y, **kwargs)

    # READY, generation 1 at K 10: current, both stale ones and a tone out of
    # range, back to back with context 1
    case.vec_wait("ready")
    sequence = [(0, 1), (0, 3), (0, 1), (0, 0), (1, 0), (0, 3), (0, 0), (0, 1), (1, 0), (0, 1),
                (0, 0), (0, 1), (1, 0), (0, 0), (1, 0), (0, 1)]
    for ctx, gen_ in sequence:
        vector(ctx, gen_, ok=gen_ == (1 if ctx == 0 else 0))
    vector(0, 1, tone=length, ok=False)
    vector(0, 1, tlast=True)
    vector(1, 0)

    # DRAIN: the same mix while the write of generation 2 is pending
    case.vec_wait("armed2")
    case.vec_post("burst2")
    pacer.pause()
    for i in range(12):
        vector(0, 1, wait=0 if i == 0 else "auto")
        vector(1, 0)
        vector(0, 3, ok=False)
        vector(0, 0, ok=False)
        if i == 6:
            vector(0, 1, tone=length + i, ok=False)
    vector(0, 1)
    case.vec_post("burst2_done")

    # WRITE, generation 2: generation 1, current a moment ago, is now stale
    # like generation 0, and the current generation is held until READY
    case.vec_wait("first_beat2")
    case.vec_gap(latency + 20)
    pacer.set_k(0, gen2, 6)
    pacer.pause()
    for i in range(6):
        vector(0, 1, ok=False, wait=0 if i == 0 else "auto")
        vector(0, 0, ok=False)
        vector(1, 0)
    vector(0, 2, wait=(qr_delay(build), 20 * qr_delay(build)))
    for _ in range(5):
        vector(0, 2)
    # READY, generation 2: the next generation is held and expires
    vector(0, 3, wait=hold, ok=False)
    vector(0, 3, wait=1, ok=False)
    # the next write's first beat follows this tlast vector while it is in
    # flight, as the drain then holds the commit
    case.vec_wait("armed3")
    pacer.pause()
    vector(0, 2, tlast=True)
    case.vec_post("gen2_closed")

    # WRITE, generation 3: stale generations 1 and 2, then generation 0, the
    # next one, held through WRITE and READY until it expires
    case.vec_wait("first_beat3")
    case.vec_gap(latency + 20)
    pacer.set_k(0, gen3, 3)
    pacer.pause()
    for i in range(6):
        vector(0, 1, ok=False, wait=0 if i == 0 else "auto")
        vector(0, 2, ok=False)
        vector(1, 0)
    vector(0, 0, wait=(qr_delay(build) + hold, 20 * qr_delay(build)), ok=False)
    vector(0, 0, wait=1, ok=False)
    for i in range(6):
        vector(0, 3, tlast=i == 5)
    vector(1, 0, tlast=True)

    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_STALE | top.ST_RANGE | top.ST_HOLD)
    case.read(ctx_addr(0, top.R_STATE), top.READY | 3 << 4 | 1 << 6 | 0 << 8, 0x3FF)
    case.read_counters()
    case.check_latency = True
    case.orders = 1
    return case


# ----------------------------------------------------------------------------
# Channel port scenarios
# ----------------------------------------------------------------------------
# First beat's handshake to the commit cycle, when the commit waits for nothing
COMMIT_DELAY = 3
FRAME_WAIT_MAX = 3

# The store write is given from a tone's entry into the QR unit, and the
# interface does not tie that entry to the port. The checks let a tone enter
# one or two cycles after the handshake of its last beat.
ENTRY_DELAY_MIN = 1
ENTRY_DELAY_MAX = 2

# Handshake cycle of the first channel beat of a run, set by the testbench's
# power-up reset (four low edges, then the third edge after the release)
FIRST_BEAT_CYCLE = 7


def qr_latency(build):
    """Cycles from a tone's entry into the QR unit to its store write, without the frame wait."""
    elements = -(-build.nrx_max // 4)
    return 19 * build.nrx_max + 2 * elements + 40 * build.nss_max - 7


def write_span(build, length):
    """Cycles from a write's commit to its last beat: one beat a cycle, one tone per four cycles."""
    return length * build.nss_max - 2, build.nss_max - 2 + 4 * (length - 1)


def ready_bounds(build, length):
    """First READY cycle of a write, at least ``from_last`` after its last beat and at most
    ``from_commit`` after its commit.

    A build with fewer than four beats per tone may take a tone's beats ahead
    of the QR unit's frame, so its last tone is bounded from the commit.
    """
    from_last = ENTRY_DELAY_MIN + qr_latency(build) + 1
    from_commit = write_span(build, length)[1] + ENTRY_DELAY_MAX + qr_latency(build) + FRAME_WAIT_MAX + 1
    return from_last, from_commit


def timed_write(case, ctx, gen_, link, mark, after=None, waits=False):
    """A write with barriers on its first, second and last beats, and their cycle checks.

    The second beat is accepted in the commit cycle. ``after`` names the write
    whose last beat this one follows on the stream, with no gap. A write that
    waits for something (``waits``) has no check of its commit cycle.
    """
    build = case.build
    beats = link.beats(ctx, gen_)
    case.chan_beats(ctx, gen_, beats[:1], tlast=False)
    case.chan_post(f"{mark}_first")
    case.chan_beats(ctx, gen_, beats[1:2], tlast=False)
    case.chan_post(f"{mark}_commit")
    case.chan_beats(ctx, gen_, beats[2:])
    case.chan_post(f"{mark}_last")
    if not waits:
        case.cycles(f"{mark}_first", f"{mark}_commit", COMMIT_DELAY, COMMIT_DELAY)
    case.cycles(f"{mark}_commit", f"{mark}_last", *write_span(build, link.length))
    if after is not None:
        # no bubble between writes in the default build, and at most a tone's
        # frame in a build with fewer beats per tone
        case.cycles(f"{after}_last", f"{mark}_first", 1, 1 if build.nss_max == 4 else 4)


def ready_check(case, mark, event, length, shift=0):
    """Barrier ``event`` is posted in the first READY cycle of write ``mark``, or up to ``shift`` later.

    A vector that waits at the head of the stream is admitted in the first
    READY cycle, so the barrier after it times READY.
    """
    from_last, from_commit = ready_bounds(case.build, length)
    span_low = write_span(case.build, length)[0]
    case.cycles(f"{mark}_last", event, from_last, from_commit - span_low + shift)
    case.cycles(f"{mark}_commit", event, span_low + from_last, from_commit + shift)


def every_tone(case, ctx, gen_, link, vec_mark=None, last=False):
    """One vector per tone of a link, in tone order."""
    tones, y = link.draw(link.length, np.arange(link.length))
    for i in range(link.length):
        case.vec_raw(ctx, int(tones[i]), gen_, y[i], last and i == link.length - 1)
        if i == 0 and vec_mark is not None:
            case.vec_post(vec_mark)


def mixed_tail(case, links, count):
    """Vectors spread over several ``(ctx, gen, link)`` at random, tlast on each one's last."""
    choice = case.rng.integers(0, len(links), count)
    for index in range(len(links)):
        if not np.any(choice == index):
            choice[index] = index
    remaining = [int(np.sum(choice == index)) for index in range(len(links))]
    draws = [link.draw(remaining[index]) for index, (_, _, link) in enumerate(links)]
    used = [0] * len(links)
    for index in choice:
        index = int(index)
        ctx, gen_, _ = links[index]
        i = used[index]
        used[index] += 1
        case.vec_raw(ctx, int(draws[index][0][i]), gen_, draws[index][1][i], used[index] == remaining[index])


def chan_full_store_rate(name, build=top.DEFAULT, nrx=None):
    case = Case(name, build)
    length = build.tones
    link = Link(case, 4, [QAM16] * 4, 18.0, length, nrx=nrx)
    case.program(0, link, k=6, m=2, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    timed_write(case, 0, 0, link, "full")

    # every store entry read once, the first vector held at the head until READY
    case.vec_wait("configured")
    every_tone(case, 0, 0, link, "full_ready", last=True)
    ready_check(case, "full", "full_ready", length)
    from_last, from_commit = ready_bounds(build, length)
    case.cycles("full_first", "full_ready", COMMIT_DELAY + write_span(build, length)[0] + from_last,
                COMMIT_DELAY + from_commit)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    case.orders = 1
    case.check_latency = True
    return case


def chan_four_ctx_back_to_back(name, build=top.DEFAULT):
    case = Case(name, build)
    specs = [
        (4, [QAM16] * 4, 8, 2, 18.0, 16, 96),
        (2, [QAM64, QPSK], 4, 1, 20.0, 24, 72),
        (1, [QAM256], 2, 0, 26.0, 32, 40),
        (3, [QPSK, QAM16, QPSK], 12, 3, 14.0, 40, 0),
    ]
    links = []
    for ctx, (nss, mods, k, m, snr, length, base) in enumerate(specs):
        link = Link(case, nss, mods, snr, length)
        case.program(ctx, link, k=k, m=m, base=base, arm_gen=0)
        links.append(link)
    case.apb_post("configured")

    # four writes with no gap, in context order
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        timed_write(case, ctx, 0, link, f"ctx{ctx}", after=f"ctx{ctx - 1}" if ctx else None)

    # Each context's vectors wait at the head for its READY. A context's
    # vectors are fewer than the cycles of the next write, so the next
    # context's first vector reaches the head before its own READY.
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        every_tone(case, ctx, 0, link, f"ctx{ctx}_ready")
        ready_check(case, f"ctx{ctx}", f"ctx{ctx}_ready", link.length)
    mixed_tail(case, [(ctx, 0, link) for ctx, link in enumerate(links)], 160)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    case.check_latency = True
    return case


def chan_rewrite_qr_wait(name, build=top.DEFAULT):
    case = Case(name, build)
    live = Link(case, 1, [QAM64], 20.0, 64)
    first = Link(case, 2, [QAM16, QAM64], 20.0, 32)
    second = Link(case, 2, [QAM16, QAM64], 20.0, 32)
    case.program(1, live, k=4, m=0, base=64, arm_gen=0)
    case.program(0, first, k=4, m=1, base=0, arm_gen=0)
    case.apb_post("configured")

    # Context 0 is written twice with one generation, the second write right
    # behind the first. Its commit waits until the first write's last tone
    # has left the QR unit, and keeps the active mode.
    case.chan_wait("configured")
    timed_write(case, 1, 0, live, "live")
    timed_write(case, 0, 0, first, "first", after="live")
    timed_write(case, 0, 0, second, "second", after="first", waits=True)
    ready_check(case, "first", "second_commit", first.length, shift=1)

    # context 1 streams through the wait and the commit
    case.vec_wait("configured")
    tones, y = live.draw(300)
    for i in range(300):
        case.vec_raw(1, int(tones[i]), 0, y[i])
        if i == 0:
            case.vec_post("live_ready")
    ready_check(case, "live", "live_ready", live.length)
    case.vec_wait("second_first")
    every_tone(case, 0, 0, second, "second_ready")
    ready_check(case, "second", "second_ready", second.length)
    mixed_tail(case, [(0, 0, second), (1, 0, live)], 80)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_ACTIVE_MODE))
    case.read_counters()
    case.check_latency = True
    return case


def chan_store_edges(name, build=top.DEFAULT):
    case = Case(name, build)
    upper = Link(case, 2, [QAM64, QAM16], 22.0, 48)
    lower = Link(case, 3, [QPSK, QAM16, QAM64], 20.0, 40)
    upper_base = build.tones - upper.length

    # one entry past the end of the store: refused at the commit
    case.program(2, upper, k=5, m=1, base=upper_base + 1, arm_gen=0)
    case.program(3, lower, k=6, m=2, base=0, arm_gen=0)
    case.apb_post("configured")
    case.apb_wait("over_commit")
    case.write(ctx_addr(2, top.R_STORE), upper_base | upper.length << 16)
    case.arm(2, 1)
    case.apb_post("rearmed")

    case.chan_wait("configured")
    beats = upper.beats(2, 0)
    case.chan_beats(2, 0, beats[:1], tlast=False)
    case.chan_post("over_first")
    case.chan_beats(2, 0, beats[1:2], tlast=False)
    case.chan_post("over_commit")
    case.chan_beats(2, 0, beats[2:])
    case.cycles("over_first", "over_commit", COMMIT_DELAY, COMMIT_DELAY)

    # the range that ends at the last entry, then one from entry 0, with no gap
    case.chan_wait("rearmed")
    case.chan_wait("over_closed")
    timed_write(case, 2, 1, upper, "upper")
    timed_write(case, 3, 0, lower, "lower", after="upper")

    case.vec_wait("over_commit")
    _, y = upper.draw(1)
    case.vec_raw(2, 0, 0, y[0], True)
    case.vec_post("over_closed")
    every_tone(case, 2, 1, upper, "upper_ready")
    ready_check(case, "upper", "upper_ready", upper.length)
    every_tone(case, 3, 0, lower, "lower_ready")
    ready_check(case, "lower", "lower_ready", lower.length)
    mixed_tail(case, [(2, 1, upper), (3, 0, lower)], 60)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_MODE)
    case.read_counters()
    case.check_latency = True
    return case


def chan_reset_mid_write(name, build=top.DEFAULT):
    case = Case(name, build)
    plain = Link(case, 1, [QPSK], 10.0, 64)
    long_write = Link(case, 2, [QAM16, QAM16], 18.0, 64)

    # phase 1: context 0 with its reset mode from the first cycle, then
    # context 1 right behind it
    case.program(1, long_write, k=4, m=1, base=64, arm_gen=0)
    case.apb_post("configured")
    case.chan_write(0, 0, plain)
    case.chan_wait("configured")
    case.chan_write(1, 0, long_write)
    case.vectors(0, 0, plain, 8)
    case.apb_count("REC", case.vector_count())

    # The reset falls halfway through context 0's last tone in the QR unit,
    # while context 1 streams with its first tones in the unit
    commit_high = write_span(build, plain.length)[1]
    case.reset_at = FIRST_BEAT_CYCLE + COMMIT_DELAY + commit_high + qr_latency(build) // 2
    case.next_phase()

    # phase 2: the same writes from the first cycle after the reset, with no
    # wait for tones of the first phase
    plain = Link(case, 1, [QPSK], 10.0, 64)
    long_write = Link(case, 2, [QAM16, QAM16], 18.0, 64)
    case.apb_wait("plain_commit")
    case.program(1, long_write, k=4, m=1, base=64, arm_gen=0)
    case.apb_post("configured")
    timed_write(case, 0, 0, plain, "plain")
    case.chan_wait("configured")
    timed_write(case, 1, 0, long_write, "long", after="plain")
    every_tone(case, 0, 0, plain, "plain_ready")
    ready_check(case, "plain", "plain_ready", plain.length)
    every_tone(case, 1, 0, long_write, "long_ready")
    ready_check(case, "long", "long_ready", long_write.length)
    mixed_tail(case, [(0, 0, plain), (1, 0, long_write)], 40)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, 0)
    case.read_counters()
    case.check_latency = True
    return case


def framed_beats(link, ctx, gen_):
    """Beats ``(tone, tdata, tlast)`` of a link's write, tlast on the last."""
    beats = link.beats(ctx, gen_)
    return [(tone, data, i == len(beats) - 1) for i, (tone, _, data) in enumerate(beats)]


def send_beats(case, ctx, gen_, beats, marks):
    """Beats ``(tone, tdata, tlast)`` with a barrier after each index in ``marks``."""
    for index, (tone, data, tlast) in enumerate(beats):
        case.chan.append(("T", top.make_tuser(ctx, tone, gen_), int(tlast), data))
        if index in marks:
            case.chan_post(marks[index])


def settle_cycles(build):
    """Source gap after which no earlier tone is in the QR unit and no vector in flight."""
    return max(build.latency, qr_latency(build)) + 16


def nochan_close(case, link, ctx, gen_, start, failing, cycles, mark, settle=True):
    """A tlast vector of a failing write, offered after barrier ``start``.

    A write error takes effect in the cycle after the failing beat's
    handshake, so the vector, which waits at the head, is answered NOCHAN two
    cycles after that handshake (``cycles`` after barrier ``failing``). The
    next write waits for the vector and, when ``settle`` is set, for the
    tones and vectors before it to leave.
    """
    _, y = link.draw(1)
    case.vec_wait(start)
    case.vec_raw(ctx, 1, gen_, y[0], True)
    case.vec_post(f"{mark}_nochan")
    case.chan_wait(f"{mark}_nochan")
    if settle:
        case.chan.append(("G", settle_cycles(case.build)))
    case.cycles(failing, f"{mark}_nochan", cycles, cycles)


def chan_error_cycles(name, build=top.DEFAULT):
    case = Case(name, build)
    per_tone = build.nss_max
    good = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    bad = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    again = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    other = Link(case, 1, [QAM64], 20.0, 8)
    case.program(0, good, k=4, m=1, base=0, arm_gen=0)
    case.program(1, other, k=4, m=0, base=16, arm_gen=0)
    case.apb_post("configured")

    case.chan_wait("configured")
    timed_write(case, 0, 0, good, "good")
    case.vec_wait("configured")
    every_tone(case, 0, 0, good, "good_ready", last=True)
    ready_check(case, "good", "good_ready", good.length)
    case.vec_post("good_done")
    case.chan_wait("good_done")
    case.chan.append(("G", settle_cycles(build)))

    # tone 4 follows tone 2, and the rest is dropped up to tlast
    beats = framed_beats(bad, 0, 1)
    send_beats(case, 0, 1, beats[: 3 * per_tone] + beats[4 * per_tone :],
               {0: "skip_first", 1: "skip_commit", 3 * per_tone: "skip_bad"})
    case.cycles("skip_first", "skip_commit", COMMIT_DELAY, COMMIT_DELAY)
    nochan_close(case, bad, 0, 1, "skip_commit", "skip_bad", 2, "skip")

    # tlast on the last beat of tone 3, and the rest dropped up to the next tlast
    beats = framed_beats(bad, 0, 2)
    early = 4 * per_tone - 1
    beats[early] = beats[early][:2] + (True,)
    send_beats(case, 0, 2, beats, {0: "early_first", 1: "early_commit", early: "early_bad"})
    case.cycles("early_first", "early_commit", COMMIT_DELAY, COMMIT_DELAY)
    nochan_close(case, bad, 0, 2, "early_commit", "early_bad", 2, "early")

    # no tlast on the last beat, and the next write's generation ends the drop
    beats = framed_beats(bad, 0, 3)
    beats[-1] = beats[-1][:2] + (False,)
    send_beats(case, 0, 3, beats, {0: "missing_first", 1: "missing_commit", len(beats) - 1: "missing_bad"})
    case.cycles("missing_first", "missing_commit", COMMIT_DELAY, COMMIT_DELAY)
    nochan_close(case, bad, 0, 3, "missing_commit", "missing_bad", 2, "missing")

    # tlast on the first beat: the write commits, then fails in the next cycle
    send_beats(case, 0, 0, [framed_beats(bad, 0, 0)[0][:2] + (True,)], {0: "single_first"})
    nochan_close(case, bad, 0, 0, "single_first", "single_first", COMMIT_DELAY + 2, "single")

    # Context 1's first beat cuts context 0's write. That error takes effect
    # in the cycle before context 1's earliest decision cycle, so context 1
    # commits one cycle later than a write that waits for nothing.
    beats = framed_beats(bad, 0, 1)[: 2 * per_tone]
    send_beats(case, 0, 1, beats, {1: "cut_commit", len(beats) - 1: "cut_last"})
    timed_write(case, 1, 0, other, "cutter", after="cut", waits=True)
    case.cycles("cutter_first", "cutter_commit", COMMIT_DELAY + 1, COMMIT_DELAY + 1)
    nochan_close(case, bad, 0, 1, "cut_commit", "cutter_first", 2, "cut")
    every_tone(case, 1, 0, other, "cutter_ready")
    ready_check(case, "cutter", "cutter_ready", other.length)

    # context 0 written again with the mode it kept
    timed_write(case, 0, 2, again, "again")
    every_tone(case, 0, 2, again, "again_ready")
    ready_check(case, "again", "again_ready", again.length)
    mixed_tail(case, [(0, 2, again), (1, 0, other)], 40)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_CHAN)
    case.read(ctx_addr(0, top.R_STATE), top.READY | 2 << 4, 0x3FF)
    case.read_counters()
    case.check_latency = True
    return case


def chan_first_beat_not_tone0(name, build=top.DEFAULT):
    case = Case(name, build)
    per_tone = build.nss_max
    good = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    bad = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    again = Link(case, 2, [QAM16, QAM16], 18.0, 8)
    case.program(0, good, k=4, m=1, base=0, arm_gen=0)
    case.apb_post("configured")

    case.chan_wait("configured")
    timed_write(case, 0, 0, good, "good")
    case.vec_wait("configured")
    every_tone(case, 0, 0, good, "good_ready", last=True)
    case.vec_post("good_done")
    case.chan_wait("good_done")

    # A write whose first beat is tone 1 fails without a commit, at that beat,
    # so its vector is answered two cycles after the beat. Here the earlier
    # generation's vectors are still in flight.
    send_beats(case, 0, 1, framed_beats(bad, 0, 1)[per_tone:], {0: "drain_bad"})
    nochan_close(case, bad, 0, 1, "drain_bad", "drain_bad", 2, "drain")

    # with nothing in flight and no tone in the QR unit
    send_beats(case, 0, 2, framed_beats(bad, 0, 2)[per_tone:], {0: "idle_bad"})
    nochan_close(case, bad, 0, 2, "idle_bad", "idle_bad", 2, "idle")

    # right behind a write that failed at its last beat, whose tones are
    # still in the QR unit
    beats = framed_beats(bad, 0, 3)
    beats[-1] = beats[-1][:2] + (False,)
    send_beats(case, 0, 3, beats, {len(beats) - 1: "missing_bad"})
    nochan_close(case, bad, 0, 3, "missing_bad", "missing_bad", 2, "missing", settle=False)
    send_beats(case, 0, 0, framed_beats(bad, 0, 0)[per_tone:], {0: "busy_bad"})
    nochan_close(case, bad, 0, 0, "busy_bad", "busy_bad", 2, "busy")

    # the context is written again with the mode it kept
    timed_write(case, 0, 1, again, "again")
    every_tone(case, 0, 1, again, "again_ready", last=True)
    ready_check(case, "again", "again_ready", again.length)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_CHAN)
    case.read_counters()
    case.check_latency = True
    return case


# ----------------------------------------------------------------------------
# Receive antenna scenarios
# ----------------------------------------------------------------------------
def nrx_spread(build):
    """Four NRX values from NRX_MAX down to one (8, 4, 2 and 1 at eight antennas)."""
    nrx_max = build.nrx_max
    return [nrx_max, max(1, (nrx_max + 1) // 2), min(2, nrx_max), 1]


def nrx_specs(build, modes, length):
    """``multi_context`` specs of four contexts at the NRX of ``nrx_spread``, NSS fitted to NRX."""
    specs = []
    for (nss, mods, k, m, snr_db), nrx in zip(modes, nrx_spread(build)):
        nss = min(nss, nrx)
        specs.append((nss, list(mods)[:nss], k, min(m, 2 * nss), snr_db, length, "iid", nrx))
    return specs


NRX_ONE_SLOT = [
    (4, [QAM16] * 4, 8, 2, 18.0),
    (3, [QPSK, QAM64, QPSK], 6, 1, 20.0),
    (2, [QAM64, QAM16], 4, 0, 22.0),
    (1, [QAM256], 2, 0, 26.0),
]
NRX_TWO_SLOT = [
    (4, [QAM16] * 4, 16, 2, 18.0),
    (3, [QPSK, QAM64, QPSK], 12, 1, 20.0),
    (2, [QAM64, QAM16], 9, 0, 22.0),
    (1, [QAM256], 14, 0, 26.0),
]


def nrx_rate_case(name, build, modes, rate):
    count = 10000 if build == top.DEFAULT else 2000
    length = min(64, build.tones // 4)
    case = multi_context(name, nrx_specs(build, modes, length), count, last=100, build=build)
    case.check_latency = True
    case.min_rate = rate
    case.orders = 1
    return case


def nrx_four_ctx_throughput(name, build=top.DEFAULT):
    return nrx_rate_case(name, build, NRX_ONE_SLOT, (1, 1))


def nrx_two_slot_throughput(name, build=top.DEFAULT):
    return nrx_rate_case(name, build, NRX_TWO_SLOT, (1, 2))


def nrx_ignored_lanes(name, build=top.DEFAULT):
    nrx_max = build.nrx_max
    values = sorted({1, min(3, nrx_max), min(5, nrx_max), max(1, nrx_max - 1)})
    modes = [
        (2, [QAM16, QPSK], 6, 1, 18.0),
        (3, [QAM64, QPSK, QAM16], 4, 2, 22.0),
        (4, [QAM16] * 4, 8, 0, 18.0),
        (1, [QAM256], 3, 1, 26.0),
    ]
    length = min(32, build.tones // 4)
    specs = []
    for (nss, mods, k, m, snr_db), nrx in zip(modes, values):
        nss = min(nss, nrx)
        specs.append((nss, mods[:nss], k, min(m, 2 * nss), snr_db, length, "iid", nrx))
    case = multi_context(name, specs, 400, build=build)
    case.ignored_lanes = "random"
    case.check_latency = True
    return case


def nrx_unknown_lanes(name, build=top.DEFAULT):
    case = nrx_ignored_lanes(name, build)
    case.ignored_lanes = "unknown"
    return case


def nrx_drain_change(name, build=top.DEFAULT):
    """NRX from four to NRX_MAX at a rewrite behind a drain, and back, with the ignored lanes random.

    The wide write's first beat is taken before its commit, and its lanes
    from the narrow NRX up carry channel rows of the wide one.
    """
    case = Case(name, build)
    case.ignored_lanes = "random"
    high = build.nrx_max
    low = min(4, high - 1)
    nss = min(build.nss_max, low)
    old = Link(case, nss, [QAM16] * nss, 18.0, 32, nrx=low)
    wide = Link(case, nss, [QAM64] * nss, 22.0, 32, nrx=high)
    back = Link(case, nss, [QPSK] * nss, 12.0, 32, nrx=low)
    other = Link(case, 1, [QAM64], 20.0, 32, nrx=high)
    first = wide.beats(0, 1)[0][2]
    if any((first >> (LANE_BITS * r)) & MASK32 == 0 for r in range(low, high)):
        raise top.CaseError("the wide write's first beat has an empty lane")

    case.program(0, old, k=6, m=1, base=0, arm_gen=0)
    case.program(1, other, k=4, m=0, base=64, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.read(ctx_addr(0, R_ACTIVE_NRX), low)
    case.program(0, wide, k=6, m=1, base=0, arm_gen=1)
    case.apb_post("armed1")
    case.wait_ready(0, 1)
    case.read(ctx_addr(0, R_ACTIVE_NRX), high)
    case.program(0, back, k=6, m=1, base=0, arm_gen=2)
    case.apb_post("armed2")
    case.wait_ready(0, 2)
    case.read(ctx_addr(0, R_ACTIVE_NRX), low)

    # each rewrite follows its tlast vector at once, so the vectors before
    # it are still in flight and the context drains
    case.chan_wait("configured")
    case.chan_write(0, 0, old)
    case.chan_write(1, 0, other)
    case.chan_wait("armed1")
    case.chan_wait("drained0")
    case.chan_write(0, 1, wide)
    case.chan_wait("armed2")
    case.chan_wait("drained1")
    case.chan_write(0, 2, back)

    other_tones, other_y = other.draw(300)
    used = [0]

    def interleave(gen_, link, count, tlast):
        tones, y = link.draw(count)
        for i in range(count):
            case.vec_raw(0, int(tones[i]), gen_, y[i], tlast and i == count - 1, lanes=link.nrx)
            if i % 2 and used[0] < 299:
                case.vec_raw(1, int(other_tones[used[0]]), 0, other_y[used[0]], lanes=other.nrx)
                used[0] += 1

    case.vec_wait("configured")
    interleave(0, old, 100, False)
    case.vec_wait("armed1")
    interleave(0, old, 40, True)
    case.vec_post("drained0")
    interleave(1, wide, 60, False)
    case.vec_wait("armed2")
    interleave(1, wide, 30, True)
    case.vec_post("drained1")
    interleave(2, back, 60, True)
    while used[0] < 300:
        case.vec_raw(1, int(other_tones[used[0]]), 0, other_y[used[0]], used[0] == 299, lanes=other.nrx)
        used[0] += 1
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    case.check_latency = True
    return case


def nrx_commit_steps(build):
    """``(nrx, nss, valid)`` of each write: every NRX from NRX_MAX down to 1, each invalid NRX between."""
    nrx_max, nss_max = build.nrx_max, min(build.nss_max, 4)
    valid = [(nrx, min(nss_max, nrx), True) for nrx in range(nrx_max, 0, -1)]
    invalid = [(0, 1, False), (nrx_max + 1, 1, False), (NRX_FIELD, nss_max, False)]
    if nss_max >= 2:
        invalid.append((nss_max - 1, nss_max, False))
    if nss_max >= 3:
        invalid.append((1, 2, False))
    steps = []
    for i in range(max(len(valid), len(invalid))):
        steps += valid[i : i + 1] + invalid[i : i + 1]
    return steps


def nrx_invalid_commit(name, build=top.DEFAULT):
    """Every NRX committed in turn on one context, with each invalid NRX refused between them.

    A refused write leaves the active NRX, fails its generation and answers
    its vectors NOCHAN.
    """
    case = Case(name, build)
    active = build.nrx_max
    for i, (nrx, nss, valid) in enumerate(nrx_commit_steps(build)):
        gen_ = i % 4
        if valid:
            link = Link(case, nss, [QAM16] * nss, 18.0, 4, nrx=nrx)
        else:
            link = Link(case, nss, [QAM16] * nss, 18.0, 4, rows=build.nrx_max)
        if i:
            case.apb_wait(f"sent{i - 1}")
        case.program(0, link, k=4, m=1, base=0, arm_gen=gen_, nrx=nrx)
        case.read(ctx_addr(0, R_NRX), nrx & NRX_FIELD)
        case.apb_post(f"armed{i}")
        if valid:
            case.wait_ready(0, gen_)
            active = nrx
        else:
            case.poll(ctx_addr(0, top.R_STATE), top.EMPTY | 1 << 6 | gen_ << 8, 0x343)
        case.read(ctx_addr(0, R_ACTIVE_NRX), active)

        case.chan_wait(f"armed{i}")
        if i:
            case.chan_wait(f"sent{i - 1}")
        case.chan_beats(0, gen_, link.beats(0, gen_), lanes=nrx if valid else None)
        if valid:
            case.vectors(0, gen_, link, 3)
        else:
            _, y = link.draw(2)
            case.vec_raw(0, 1, gen_, y[0])
            case.vec_raw(0, 2, gen_, y[1], True)
        case.vec_post(f"sent{i}")
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_MODE)
    case.read_counters()
    case.check_latency = True
    return case


def nrx_legacy_mode(name, build=top.DEFAULT):
    """Modes written as four-antenna software writes them, NRX never written, on every antenna."""
    case = Case(name, build)
    nrx_max = build.nrx_max
    for ctx in range(top.NCTX):
        case.read(ctx_addr(ctx, R_NRX), nrx_max)
        case.read(ctx_addr(ctx, R_ACTIVE_NRX), nrx_max)
    length = min(32, build.tones // 4)
    links = [
        Link(case, 4, [QAM64] * 4, 24.0, length, rows=nrx_max),
        Link(case, 2, [QAM16, QPSK], 16.0, length, rows=nrx_max),
        Link(case, 1, [QAM256], 26.0, length, rows=nrx_max),
    ]
    settings = [(8, 2), (4, 1), (16, 0)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * length, arm_gen=0)
    case.read(ctx_addr(0, top.R_MODE), mode_value(4, [QAM64] * 4, 8, 2))
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        case.vectors(ctx, 0, link, 100, last=50)
    case.apb_count("REC", case.vector_count())
    for ctx in range(top.NCTX):
        case.read(ctx_addr(ctx, R_NRX), nrx_max)
        case.read(ctx_addr(ctx, R_ACTIVE_NRX), nrx_max)
    case.read(top.STATUS, 0)
    case.read_counters()
    case.check_latency = True
    return case


def nrx_fullscale_4096qam(name, build=top.DEFAULT):
    """Full-scale channels and vectors on every antenna, so the rotation saturates."""
    case = Case(name, build)
    nrx = build.nrx_max
    length = 16
    top_value = (1 << 15) - 1
    signs = case.rng.choice([-1.0, 1.0], (length, nrx, 4, 2))
    h_full = (signs[..., 0] + 1j * signs[..., 1]) * (top_value / 4096.0)
    links = [
        Link(case, 2, [QAM4096, QAM4096], 40.0, length, h=h_full, nrx=nrx),
        Link(case, 4, [QAM4096] * 4, 40.0, length, h=h_full[:, :, ::-1].copy(), nrx=nrx),
        Link(case, 2, [QAM4096, QAM1024], 45.0, length, nrx=nrx),
    ]
    settings = [(16, 2), (8, 0), (16, 1)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * length, clip=100, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        for tone in range(length):
            extremes = case.rng.choice([-(1 << 15), top_value], (nrx, 2))
            case.vec_raw(ctx, tone, 0, extremes, lanes=nrx)
            case.vec_raw(ctx, tone, 0, np.full((nrx, 2), -(1 << 15)), lanes=nrx)
            case.vec_raw(ctx, tone, 0, np.full((nrx, 2), top_value), lanes=nrx)
        case.vectors(ctx, 0, link, 40)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    case.check_latency = True
    return case


def nrx_rank_deficient(name, build=top.DEFAULT):
    """Rank-one and rank-two channels on every antenna."""
    case = Case(name, build)
    nrx = build.nrx_max
    links = [
        Link(case, 4, [QPSK] * 4, 20.0, 32, channel="rank", rank=1, nrx=nrx),
        Link(case, 4, [QAM16] * 4, 24.0, 32, channel="rank", rank=2, nrx=nrx),
        Link(case, 2, [QAM64] * 2, 30.0, 32, channel="rank", rank=1, nrx=nrx),
    ]
    settings = [(8, 2), (16, 1), (8, 0)]
    for ctx, (link, (k, m)) in enumerate(zip(links, settings)):
        case.program(ctx, link, k=k, m=m, base=ctx * 32, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        case.vectors(ctx, 0, link, 100)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    case.check_latency = True
    return case


def nrx_full_coverage(name, build=top.DEFAULT):
    """K covers every leaf on eight antennas, so the records equal the exhaustive search."""
    nrx = build.nrx_max
    specs = [
        (1, [QAM64], 8, 0, 18.0, 32, "iid", nrx),
        (1, [QAM16], 4, 0, 12.0, 32, "iid", nrx),
        (2, [QPSK, QPSK], 16, 0, 6.0, 32, "iid", nrx),
        (1, [QAM256], 16, 0, 24.0, 32, "iid", nrx),
    ]
    case = multi_context(name, specs, 400, build=build)
    case.check_latency = True
    return case


def nrx_chan_full_store_rate(name, build=top.DEFAULT):
    """Every store entry written on every antenna with no source gap, at one tone per four cycles."""
    return chan_full_store_rate(name, build, nrx=build.nrx_max)


def nrx_reset_mid_traffic(name, build=top.DEFAULT):
    """Reset while vectors of eight-antenna contexts flow, then a write and vectors from the first cycle."""
    case = Case(name, build)
    nrx_max = build.nrx_max
    specs = [(4, [QAM16] * 4, 8, 1, 18.0, nrx_max), (2, [QAM64, QPSK], 4, 2, 22.0, max(2, nrx_max - 3)),
             (1, [QAM256], 2, 0, 26.0, min(3, nrx_max))]
    links = []
    for ctx, (nss, mods, k, m, snr_db, nrx) in enumerate(specs):
        nss = min(nss, nrx)
        link = Link(case, nss, mods[:nss], snr_db, 32, nrx=nrx)
        case.program(ctx, link, k=k, m=min(m, 2 * nss), base=32 * ctx, arm_gen=0)
        links.append(link)
    case.write(top.IRQ_ENABLE, 0x3F)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    mixed_tail(case, [(ctx, 0, link) for ctx, link in enumerate(links)][:2], 120)
    case.vec_post("midway")
    mixed_tail(case, [(ctx, 0, link) for ctx, link in enumerate(links)], 120)
    case.apb_count("REC", case.vector_count())
    case.read_counters()

    # the reset falls with about half the pipeline's records still in flight
    case.reset_after = ("midway", build.latency // 2)
    case.next_phase()

    # phase 2: context 0 written from the first cycle with the reset NRX,
    # its vectors held until the write is stored
    plain = Link(case, 1, [QPSK], 10.0, 64, rows=nrx_max)
    case.chan_write(0, 0, plain)
    case.vectors(0, 0, plain, 60, last=20)
    case.read(top.STATUS, 0)
    for ctx in range(top.NCTX):
        case.read(ctx_addr(ctx, R_NRX), nrx_max)
        case.read(ctx_addr(ctx, R_ACTIVE_NRX), nrx_max)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), top.SHADOW_RESET[top.R_MODE])
    case.read_counters()
    case.check_latency = True
    return case


# ----------------------------------------------------------------------------
# Cut writes and commits at the end of a drain
# ----------------------------------------------------------------------------
CNT_CHAN = 0x03C
CUT_STATE_MASK = 0x3FF


def aligned_go(case, mark, offset):
    """Host barrier ``{mark}_go``, after which the channel's next beat is accepted in a cycle H
    and the host's next access has its cycle 2 in H + ``offset``.

    The channel sees the barrier in the cycle in which the host posts it. With
    no gap or idle cycles the beat is accepted one cycle later and the access
    reaches its cycle 2 three cycles later.
    """
    gap = max(0, 2 - offset)
    case.apb_post(f"{mark}_go")
    if offset + gap - 2:
        case.idle(offset + gap - 2)
    case.chan_wait(f"{mark}_go")
    if gap:
        case.chan.append(("G", gap))


def between_mask(count, model_after):
    """Mask of a counter read that sees ``count + 1`` between two events that the model takes at once.

    Under the mask ``count + 1`` equals the model's value (``count + 2`` after
    both events, ``count`` before them) and differs from the other one.
    """
    low, middle, high = count, count + 1, count + 2
    if model_after:
        mask = (low ^ middle) & ~(middle ^ high)
    else:
        mask = (middle ^ high) & ~(low ^ middle)
    if not mask:
        raise top.CaseError(f"no mask separates {middle} from {low if model_after else high}")
    return mask & MASK32


def chan_cut_by_first_beat_not_tone0(name, build=top.DEFAULT):
    """Open writes cut by another context's first beat at tone 1, at NRX_MAX and at a smaller NRX.

    Such a beat ends two writes: the open one fails in the cycle after the
    beat's handshake and the cutting one in the cycle after that. Each cut is
    watched by one APB access placed in a chosen cycle around the two errors,
    by the NOCHAN answers of a waiting vector of each write and by the wait of
    the beat after the cut.
    """
    case = Case(name, build)
    per_tone = build.nss_max
    length = 8
    pairs = [(0, 1, build.nrx_max), (3, 2, min(3, build.nrx_max - 1))]
    links = {}
    for a, b, nrx in pairs:
        nss = min(2, nrx)
        for ctx in (a, b):
            links[ctx] = Link(case, nss, [QAM16, QAM64][:nss], 20.0, length, nrx=nrx)
            case.program(ctx, links[ctx], k=4, m=1, base=length * ctx, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in links.items():
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in links.items():
        every_tone(case, ctx, 0, link, last=True)
    case.vec_post("written")
    case.chan_wait("written")
    case.apb_wait("written")

    # generation last written, committed generation and failed generation of
    # each context, and CHAN errors so far
    written = dict.fromkeys(links, 0)
    committed = dict.fromkeys(links, 0)
    failed = dict.fromkeys(links)
    errors = [0]

    def state(ctx, code):
        value = code | committed[ctx] << 4
        if failed[ctx] is not None:
            value |= 1 << 6 | failed[ctx] << 8
        return value

    def waiting_vector(ctx, gen_, mark):
        _, y = links[ctx].draw(1)
        case.vec_raw(ctx, 1, gen_, y[0], True, lanes=links[ctx].nrx)
        case.vec_post(f"{mark}_nochan{ctx}")

    def cutting_beats(b, gen_, mark, waits):
        """Tones 1 and 2 of a write of ``b``, tlast on the last beat, with the given waits."""
        beats = framed_beats(links[b], b, gen_)[per_tone : 3 * per_tone]
        beats[-1] = beats[-1][:2] + (True,)
        for index, (tone, data, tlast) in enumerate(beats):
            if index < len(waits):
                case.chan_pace(waits[index])
            case.chan.append(("T", top.make_tuser(b, tone, gen_), int(tlast), data))
            if index == 0:
                case.chan_post(f"{mark}_cut")

    def cut(mark, a, b, offset, model_after, access, later=(), prep=(), open_first=True):
        """Context ``a``'s write, open after one tone and a beat, cut by ``b``'s first beat at tone 1.

        ``access`` is the host access whose cycle 2 falls ``offset`` cycles
        after the cut, ordered for the model before or after the cut, and
        ``later`` follows it once both errors have taken effect.
        """
        gen_a, gen_b = (written[a] + 1) % 4, (written[b] + 1) % 4
        for op in prep:
            case.apb.append(op)
        case.apb_wait(f"{mark}_open")
        case.idle(8)

        # open write, then the cut in the chosen cycle
        opening = framed_beats(links[a], a, gen_a)[: per_tone + 1]
        send_beats(case, a, gen_a, opening, {per_tone: f"{mark}_open"})
        aligned_go(case, mark, offset)
        if model_after:
            case.apb_model_order(f"{mark}_cut")
        else:
            case.chan_model_order(f"{mark}_access")
        case.apb.append(access)
        if not model_after:
            case.apb_post(f"{mark}_access")
            case.apb_model_order(f"{mark}_cut")
        for op in later:
            case.apb.append(op)

        # the beat after the cut waits out the cycle between the two errors
        cutting_beats(b, gen_b, mark, [0, 1, 0] if per_tone == 4 else [0, 1])
        case.chan_wait(f"{mark}_done")

        # a vector of each write waits at the head
        case.vec_wait(f"{mark}_open")
        if open_first:
            waiting_vector(a, gen_a, mark)
            waiting_vector(b, gen_b, mark)
        else:
            waiting_vector(b, gen_b, mark)
            waiting_vector(a, gen_a, mark)
        case.vec_post(f"{mark}_answered")
        case.cycles(f"{mark}_cut", f"{mark}_nochan{a}", 2 if open_first else 4, 2 if open_first else 4)
        case.cycles(f"{mark}_cut", f"{mark}_nochan{b}", 3, 3)
        case.apb_wait(f"{mark}_answered")
        case.apb_post(f"{mark}_done")

        written[a], written[b] = gen_a, gen_b
        committed[a] = gen_a
        failed[a], failed[b] = gen_a, gen_b
        errors[0] += 2

    def single(mark, b):
        """A first beat at tone 1 with no write open: one error, a NOCHAN answer two cycles after it."""
        gen_b = (written[b] + 1) % 4
        case.chan_post(f"{mark}_open")
        case.chan.append(("G", 4))
        cutting_beats(b, gen_b, mark, [0, 0, 0] if per_tone == 4 else [0])
        case.chan_wait(f"{mark}_done")
        case.vec_wait(f"{mark}_open")
        waiting_vector(b, gen_b, mark)
        case.vec_post(f"{mark}_answered")
        case.cycles(f"{mark}_cut", f"{mark}_nochan{b}", 2, 2)
        case.apb_wait(f"{mark}_answered")
        case.apb_post(f"{mark}_done")
        written[b] = gen_b
        failed[b] = gen_b
        errors[0] += 1

    def status_read(value):
        return ("R", top.STATUS, value, top.ST_CHAN)

    clear = ("W", top.STATUS, top.ST_CHAN)
    for a, b, nrx in pairs:
        at = f"rx{nrx}"

        # STATUS.CHAN is set by the first error, visible two cycles after the cut
        cut(f"{at}_status_clear", a, b, 1, False, status_read(0), prep=[clear])
        cut(f"{at}_status_set", a, b, 2, True, status_read(top.ST_CHAN), prep=[clear], open_first=False)

        # a W1C in the cycle of the second error leaves the bit set, one a cycle later clears it
        cut(f"{at}_clear_with_second", a, b, 2, False, clear, [status_read(top.ST_CHAN)])
        cut(f"{at}_clear_after_second", a, b, 3, True, clear, [status_read(0)], open_first=False)

        # CNT_CHAN reads n, n + 1 and n + 2 two, three and four cycles after
        # the cut. The model counts both errors at the cut, so the read
        # between them is masked to the bits that part n + 1 from the value
        # the model holds. The single error between the two masked reads
        # turns the parity of n, so each one rules out the other neighbour.
        cut(f"{at}_count_before", a, b, 2, False, ("R", CNT_CHAN, errors[0], MASK32))
        model_after = errors[0] % 2 == 1
        cut(f"{at}_count_between", a, b, 3, model_after,
            ("R", CNT_CHAN, errors[0] + 1, between_mask(errors[0], model_after)), open_first=False)
        single(f"{at}_single", b)
        model_after = errors[0] % 2 == 1
        cut(f"{at}_count_between_other_side", a, b, 3, model_after,
            ("R", CNT_CHAN, errors[0] + 1, between_mask(errors[0], model_after)))
        cut(f"{at}_count_both", a, b, 4, True, ("R", CNT_CHAN, errors[0] + 2, MASK32), open_first=False)

        # each context's STATE shows its failed generation from the cycle after its error
        gen_a = (written[a] + 1) % 4
        cut(f"{at}_open_writing", a, b, 1, False,
            ("R", ctx_addr(a, top.R_STATE), top.WRITE | gen_a << 4, CUT_STATE_MASK))
        gen_a = (written[a] + 1) % 4
        cut(f"{at}_open_failed", a, b, 2, True,
            ("R", ctx_addr(a, top.R_STATE), top.EMPTY | gen_a << 4 | 1 << 6 | gen_a << 8, CUT_STATE_MASK),
            open_first=False)
        cut(f"{at}_cutter_before", a, b, 2, False,
            ("R", ctx_addr(b, top.R_STATE), state(b, top.READY if failed[b] is None else top.EMPTY),
             CUT_STATE_MASK))
        gen_b = (written[b] + 1) % 4
        cut(f"{at}_cutter_failed", a, b, 3, True,
            ("R", ctx_addr(b, top.R_STATE), top.EMPTY | committed[b] << 4 | 1 << 6 | gen_b << 8,
             CUT_STATE_MASK), open_first=False)

    # every context written again with the mode it kept, and read at every tone
    for ctx, link in links.items():
        written[ctx] = (written[ctx] + 1) % 4
        case.chan_write(ctx, written[ctx], link)
    for ctx, link in links.items():
        every_tone(case, ctx, written[ctx], link, last=True)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_NOCHAN | top.ST_CHAN)
    case.read(CNT_CHAN, errors[0])
    case.read_counters()
    case.check_latency = True
    return case


def drain_end_offsets(latency):
    """Offsets of a rewrite's first beat from the acceptance of the last old vector, in cycles.

    Every cycle is taken within eight of LATENCY, around which the last old
    vector leaves, and two offsets early in the drain.
    """
    return [4, latency // 2] + list(range(latency - 8, latency + 5))


def drain_end_commit_sweep(name, build=top.DEFAULT):
    """A rewrite's first beat swept across the end of a drain, another context admitting every cycle.

    A burst of context 0's old packet ends with its tlast vector, and the
    first beat of the next generation follows it by each offset of
    ``drain_end_offsets``. The commit then waits for the last old vector to
    leave, or for nothing, and changes the mode and NRX armed for it.
    """
    case = Case(name, build)
    latency = build.latency
    drained = latency + 1 - top.LAT_OUTPUT
    length = 8
    burst = 6
    high, low = build.nrx_max, min(4, build.nrx_max - 1)
    modes = [(2, [QAM16, QAM16], 4, 1, 18.0, high), (1, [QAM64], 3, 0, 22.0, low)]

    def write_of(index):
        nss, mods, k, m, snr_db, nrx = modes[index % 2]
        return Link(case, nss, mods, snr_db, length, nrx=nrx), k, m

    old, k, m = write_of(0)
    other = Link(case, 1, [QPSK], 12.0, length, nrx=high)
    pacer = Paced(case)
    case.program(0, old, k=k, m=m, base=0, arm_gen=0)
    case.program(1, other, k=2, m=0, base=16, arm_gen=0)
    pacer.set_k(0, old, k)
    pacer.set_k(1, other, 2)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, old)
    case.chan_write(1, 0, other)
    case.wait_ready(0, 0)
    case.wait_ready(1, 0)

    for index, offset in enumerate(drain_end_offsets(latency)):
        old_gen, new_gen = index % 4, (index + 1) % 4
        new, k, m = write_of(index + 1)

        # next mode armed while the last write streams, then no access until the commit
        if index:
            case.apb_wait(f"commit{index - 1}")
        case.program(0, new, k=k, m=m, base=0, arm_gen=new_gen)
        case.apb_post(f"armed{index}")

        # The old packet waits at the head until its write is stored, then
        # goes one vector a cycle with context 1's. Context 1 goes on alone
        # through the end of the drain and the commit.
        if not index:
            case.vec_wait("armed0")
        pacer.pause()
        old_tones, old_y = old.draw(burst)
        other_tones, other_y = other.draw(burst - 1)
        for i in range(burst):
            pacer.send(0, int(old_tones[i]), old_gen, old_y[i], tlast=i == burst - 1)
            if i < burst - 1:
                pacer.send(1, int(other_tones[i]), 0, other_y[i])
        case.vec_post(f"last_old{index}")
        start = max(0, min(offset, latency) - 12)
        count = max(offset, latency) + 16 - start
        if start:
            case.vec_gap(start)
            pacer.pause()
        other_tones, other_y = other.draw(count)
        for i in range(count):
            pacer.send(1, int(other_tones[i]), 0, other_y[i], tlast=i == count - 1)

        # The first beat is accepted OFFSET cycles after the last old vector.
        # That vector's record is written into the output buffer one output
        # stage before its first valid cycle, so the vector leaves flight at
        # the end of cycle LATENCY + 1 - LAT_OUTPUT after it, and the commit
        # comes two cycles later or three after the beat, whichever is later.
        beats = new.beats(0, new_gen)
        case.chan_wait(f"armed{index}")
        case.chan_wait(f"last_old{index}")
        if offset > 2:
            case.chan.append(("G", offset - 2))
        case.chan_pace(0)
        case.chan_beats(0, new_gen, beats[:1], tlast=False, lanes=new.nrx)
        case.chan_post(f"first{index}")
        case.chan_beats(0, new_gen, beats[1:2], tlast=False, lanes=new.nrx)
        case.chan_post(f"commit{index}")
        case.chan_beats(0, new_gen, beats[2:], lanes=new.nrx)
        case.cycles(f"last_old{index}", f"first{index}", offset, offset)
        commit = max(3, drained + 2 - offset)
        case.cycles(f"first{index}", f"commit{index}", commit, commit)
        old = new

    # the last packet, held until its write is stored
    pacer.pause()
    old_tones, old_y = old.draw(burst)
    for i in range(burst):
        pacer.send(0, int(old_tones[i]), new_gen, old_y[i], tlast=i == burst - 1)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(0, top.R_STATE), top.READY | new_gen << 4, CUT_STATE_MASK)
    case.read(ctx_addr(0, R_ACTIVE_NRX), old.nrx)
    case.read_counters()
    case.check_latency = True
    return case


# ----------------------------------------------------------------------------
# Antenna soak
# ----------------------------------------------------------------------------
SOAK_INVALID_CHANCE = 0.15
SOAK_RANGE_CHANCE = 0.02
SOAK_STALE_CHANCE = 0.02
SOAK_TLAST_CHANCE = 0.03
SOAK_SHORT_GAP_CHANCE = 0.04
SOAK_LONG_GAP_CHANCE = 0.005
SOAK_STALL_CHANCE = 0.006
SOAK_CREDIT_STALL_CHANCE = 0.25
SOAK_CHAN_GAP_CHANCE = 0.03
SOAK_LENGTH_MAX = 40

# rewrite kinds and hold limits of a round
SOAK_AGAIN_CHANCE = 0.25
SOAK_CUT_CHANCE = 0.25
SOAK_REWRITE_GAP_CHANCE = 0.3
SOAK_EXPIRY_CHANCE = 0.6
SOAK_HOLD_SHORT_CHANCE = 0.3
SOAK_HOLD_HIGH_CHANCE = 0.15
SOAK_HOLD_FIELD = 0xFFFFFF
SOAK_SPAN_OPEN = 1 << 30


class SoakContext:
    """What the three scripts of the soak know of one context."""

    def __init__(self, gen_):
        self.gen = gen_
        self.valid = True
        self.active_nrx = None
        self.link = None
        self.active_link = None
        self.k = 1
        self.held_off = 0
        self.closed_by = None
        self.written = None
        self.wait = None
        self.closer = None


def soak_invalid_nrx(rng, build, nss):
    """An NRX that the mode check refuses: zero, above NRX_MAX or below NSS."""
    kinds = ["zero"]
    if build.nrx_max < NRX_FIELD:
        kinds.append("above")
    if nss >= 2:
        kinds.append("below")
    kind = kinds[int(rng.integers(0, len(kinds)))]
    if kind == "zero":
        return 0
    if kind == "above":
        return int(rng.integers(build.nrx_max + 1, NRX_FIELD + 1))
    return int(rng.integers(1, nss))


def soak_write(case, ctx, previous_nrx, valid):
    """Link, register settings and NRX of one random write of a context."""
    rng = case.rng
    build = case.build
    quarter = build.tones // top.NCTX
    nrx = int(rng.integers(1, build.nrx_max + 1))
    if nrx == previous_nrx and build.nrx_max > 1:
        nrx = int(rng.integers(1, build.nrx_max + 1))
    nss = int(rng.integers(1, min(build.nss_max, nrx) + 1))
    if not valid and nss == 1 and min(build.nss_max, build.nrx_max) >= 2 and rng.random() < 0.5:
        nss = int(rng.integers(2, min(build.nss_max, build.nrx_max) + 1))
    mods = [int(code) for code in rng.integers(0, 6, nss)]
    snr_db = gen.DEFAULT_SNR_DB[max(mods) + 1] + float(rng.uniform(-4.0, 8.0))
    length = int(rng.integers(4, min(SOAK_LENGTH_MAX, quarter) + 1))
    base = ctx * quarter + int(rng.integers(0, quarter - length + 1))
    rows = nrx if valid else int(rng.integers(1, build.nrx_max + 1))
    channel, rank = "iid", 1
    if nss >= 2 and rng.random() < 0.1:
        channel, rank = "rank", int(rng.integers(1, nss))
    link = Link(case, nss, mods, snr_db, length, channel=channel, rank=rank, rows=rows,
                nrx=nrx if valid else None)
    if build.k_max > build.par and rng.random() < 0.4:
        k = int(rng.integers(build.par + 1, build.k_max + 1))
    else:
        k = int(rng.integers(1, build.par + 1))
    settings = {
        "k": k,
        "m": int(rng.integers(0, 2 * nss + 1)),
        "base": base,
        "llr_scale": int(rng.integers(6, 48)),
        "clip": int(rng.integers(16, 128)),
        "label_map": [int(b) for b in rng.permutation(12)] if rng.random() < 0.3 else None,
        "label_inv": int(rng.integers(0, 1 << 12)) if rng.random() < 0.3 else 0,
        "nrx": nrx if valid else soak_invalid_nrx(rng, build, nss),
    }
    return link, settings, rows


def soak_rechannel(case, link):
    """The link with a new channel of the same shape, for a write that reuses the mode."""
    again = Link(case, link.nss, link.mods[: link.nss], 0.0, link.length, nrx=link.nrx, rows=link.rows)
    again.n0, again.n0_int = link.n0, link.n0_int
    return again


def soak_hold_limit(rng, build):
    """A nonzero HOLD_LIMIT, and whether a round may wait for it to expire.

    A high limit is never reached, because no hold of the soak counts except
    the ones meant to expire.
    """
    if rng.random() < SOAK_HOLD_HIGH_CHANCE:
        return int(rng.integers(16 * build.latency, SOAK_HOLD_FIELD + 1)), False
    if rng.random() < SOAK_HOLD_SHORT_CHANCE:
        return int(rng.integers(1, 9)), True
    return int(rng.integers(9, 3 * build.latency)), True


def soak_chan_write(case, ctx, gen_, link, lanes, mark, posts=None, cut=None):
    """A write with random idle cycles between some of its beats, and barrier ``mark`` after it.

    ``posts`` names further barriers by the index of the beat they follow.
    The second beat is accepted in the commit cycle or later. A write ``cut``
    at a beat index ends there with an early tlast. The host waits for
    ``mark`` before it polls the write's outcome. The poll would pass without
    it, but the model's order replays would then detect the records one poll
    at a time, which is far slower.
    """
    posts = posts or {}
    beats = link.beats(ctx, gen_)
    if cut is not None:
        beats = beats[: cut + 1]
    for i, (tone, _, data) in enumerate(beats):
        if i and case.rng.random() < SOAK_CHAN_GAP_CHANCE:
            case.chan.append(("G", int(case.rng.integers(1, 7))))
        case.chan.append(("T", top.make_tuser(ctx, tone, gen_), int(i == len(beats) - 1), data, lanes))
        if i in posts:
            case.chan_post(posts[i])
    case.chan_post(mark)


def soak_qr_wait(case, stored, commit):
    """Barrier ``commit`` no earlier than the store write of the tone that posted ``stored``.

    Only the lower bound is checked, because a write cut short has no READY
    and the soak's gaps and APB writes may delay a commit further.
    """
    case.cycles(stored, commit, ENTRY_DELAY_MIN + qr_latency(case.build) + 1, SOAK_SPAN_OPEN)


class Soak:
    """The vector source, host and round scripts that the antenna and mixed soaks share.

    A soak with its own context fields sets ``context_class``, and one with
    more to do per vector, expiry or write overrides ``vector``, ``expiry``
    and ``adopt``. Every method draws from the case's generator in a fixed
    order, because a seed's case folder must not change with the scripts.
    """

    tlast_chance = SOAK_TLAST_CHANCE
    context_class = SoakContext

    def __init__(self, name, build, chunk):
        case = Case(name, build)
        case.ignored_lanes = "random"
        case.check_latency = True
        self.case = case
        self.rng = case.rng
        self.build = case.build
        self.d_out = case.build.latency + 4
        self.contexts = [self.context_class(int(self.rng.integers(0, 4))) for _ in range(top.NCTX)]
        self.chunk = chunk
        self.counter = {"stall": 0, "vectors": 0}

    # vector source
    def live(self):
        return [c for c, s in enumerate(self.contexts) if s.link is not None and s.wait is None]

    def vector(self, ctx, gen_, link, tone, tlast=False):
        _, y = link.draw(1, [tone % link.length])
        self.case.vec_raw(ctx, tone, gen_, y[0], tlast, lanes=link.rows)
        self.counter["vectors"] += 1

    def two_slot(self, state):
        return state.k > self.build.par

    def short_stall(self):
        case, rng = self.case, self.rng
        self.counter["stall"] += 1
        mark = f"stall{self.counter['stall']}"
        cycles = int(rng.integers(1, 3 * self.build.latency))
        case.sink_stall(mark, cycles, 0)
        case.vec_post(mark)
        case.vec_gap(cycles + 8)
        case.extra_cycles += cycles + 8

    def traffic(self, count):
        """Vectors over the live contexts, with error vectors, gaps and stalls between them."""
        case, rng, contexts = self.case, self.rng, self.contexts
        for _ in range(count):
            ctxs = self.live()
            if not ctxs:
                return
            ready = [c for c in ctxs if contexts[c].held_off == 0] or ctxs
            ctx = int(rng.choice(ready))
            state = contexts[ctx]
            link = state.link
            draw = rng.random()
            if draw < SOAK_RANGE_CHANCE:
                self.vector(ctx, state.gen, link, int(rng.integers(link.length, 1 << 11)))
            elif draw < SOAK_RANGE_CHANCE + SOAK_STALE_CHANCE:
                self.vector(ctx, (state.gen + 2) & 3, link, int(rng.integers(0, link.length)))
            else:
                tlast = rng.random() < self.tlast_chance
                self.vector(ctx, state.gen, link, int(rng.integers(0, link.length)), tlast)
            for other in ctxs:
                if other != ctx and contexts[other].held_off:
                    contexts[other].held_off -= 1
            draw = rng.random()
            if draw < SOAK_SHORT_GAP_CHANCE:
                case.vec_gap(int(rng.integers(1, 12)))
            elif draw < SOAK_SHORT_GAP_CHANCE + SOAK_LONG_GAP_CHANCE:
                gap = int(rng.integers(100, 800))
                case.vec_gap(gap)
                case.extra_cycles += gap
            if rng.random() < SOAK_STALL_CHANCE:
                self.short_stall()

    def trailing_gap(self):
        gap = 0
        for op in reversed(self.case.vec):
            if op[0] == "T":
                break
            if op[0] == "G":
                gap += op[1]
        return gap

    def expiry_run(self, ctx, gen_, link, limit, count, **options):
        """``count`` vectors of a generation with no write, the head one paced to expire."""
        rng = self.rng
        tlast = rng.random() < 0.5
        for i in range(count):
            if i == 0:
                # exactly the limit, unless the output buffer is short of credits
                self.case.vec_pace(limit, limit + self.d_out)
            self.vector(ctx, gen_, link, int(rng.integers(0, link.length)), tlast and i == count - 1, **options)

    def expiry(self, ctx, gen_, link, mark, limit):
        """The head vector of a generation with no write expires, and any behind it answer NOCHAN."""
        count = int(self.rng.integers(1, 4))
        self.expiry_run(ctx, gen_, link, limit, count)
        self.case.vec_post(mark)
        self.case.extra_cycles += limit + 4 * count

    def release(self, ctx):
        """The context's vectors resume once its write has committed, refused ones as NOCHAN."""
        state = self.contexts[ctx]
        if state.wait is None:
            return
        self.case.vec_wait(state.wait)
        state.wait = None
        if state.closer is not None:
            gen_, link, mark = state.closer
            count = int(self.rng.integers(1, 4))
            for i in range(count):
                self.vector(ctx, gen_, link, int(self.rng.integers(0, link.length)), i == count - 1)
            self.case.vec_post(mark)
            state.closer = None

    # host polls and stalls
    def settled(self, ctx, state):
        """Host poll until the last write of the context is stored or refused."""
        case = self.case
        case.apb_wait(state.written)
        if state.valid:
            case.wait_ready(ctx, state.gen)
        else:
            case.poll(ctx_addr(ctx, top.R_STATE), top.EMPTY | 1 << 6 | state.gen << 8, 0x343)

    def drained(self, mark, ctxs):
        """Host waits for the vector source at ``mark``, settles ``ctxs`` and counts every record."""
        case = self.case
        case.vec_post(mark)
        case.apb_wait(mark)
        for c in ctxs:
            self.settled(c, self.contexts[c])
        case.apb_count("REC", self.counter["vectors"])
        case.idle(4)

    def credit_cycles(self, ctxs):
        """A sink stall long enough for every credit to be taken behind the source's last gap.

        A source spends the idle cycles of its G lines only before its next
        vector, so a gap drawn after the last vector delays the burst and
        lengthens the stall.
        """
        per_vector = 2 if any(self.two_slot(self.contexts[c]) for c in ctxs) else 1
        return 3 * per_vector * self.d_out + 100 + self.trailing_gap()

    def credit_burst(self, mark, ctxs):
        """A burst from an empty output buffer at ``mark``, with the sink stalled."""
        case, rng, contexts = self.case, self.rng, self.contexts
        case.apb_post(mark)
        case.vec_wait(mark)
        case.vec_gap(4)
        for _ in range(self.d_out + int(rng.integers(4, 40))):
            ctx = int(rng.choice(ctxs))
            state = contexts[ctx]
            tlast = rng.random() < self.tlast_chance
            self.vector(ctx, state.gen, state.link, int(rng.integers(0, state.link.length)), tlast)
        for c in ctxs:
            contexts[c].held_off = 0

    # writes and rounds
    def first_write(self, ctx, state, link, rows):
        """The first write of a context, started once the host has programmed it."""
        case = self.case
        case.apb_post(f"init{ctx}")
        case.chan_wait(f"init{ctx}")
        state.written = f"init{ctx}_written"
        soak_chan_write(case, ctx, state.gen, link, rows, state.written)

    def adopt(self, state, link, settings, setting=None):
        state.link, state.active_link = link, link
        state.k, state.active_nrx = settings["k"], settings["nrx"]

    def draw_round(self, index, refused):
        """The context of a round, whether its write is valid and the rewrite kind."""
        rng = self.rng
        ctx = int(rng.integers(0, top.NCTX))
        state = self.contexts[ctx]
        valid = index != refused and rng.random() >= SOAK_INVALID_CHANCE
        draw = rng.random()
        if draw < SOAK_CUT_CHANCE:
            kind = "cut"
        elif draw < SOAK_CUT_CHANCE + SOAK_AGAIN_CHANCE and valid:
            kind = "again"
        else:
            kind = "plain"
        return ctx, state, valid, kind

    def rewrite(self, index, ctx, state, kind, link, rows, limit, expire):
        """The old packet's close, any expiry and the new write, armed at ``armed{index}``.

        Returns the link of the write and the barrier of the expiry, if any.
        """
        case, rng, build = self.case, self.rng, self.build
        next_gen = (state.gen + 1) & 3
        new_gen = (state.gen + 2) & 3 if kind == "cut" else next_gen
        armed, closed = f"armed{index}", f"closed{index}"
        cut, cut_closed = f"cut{index}", f"cut{index}_closed"
        commit = f"commit{index}"

        # old packet closes behind mixed traffic
        self.traffic(int(rng.integers(self.chunk // 2, self.chunk + 1)))
        case.vec_wait(armed)
        waits = [armed]
        if state.link is not None:
            self.vector(ctx, state.gen, state.link, int(rng.integers(0, state.link.length)), True)
            case.vec_post(closed)
            waits.append(closed)
        else:
            waits.append(state.closed_by)

        # vectors of the next generation expire before its write starts
        expired = None
        if expire:
            expired = f"expired{index}"
            self.expiry(ctx, next_gen, link, expired, limit)
            waits.append(expired)
        state.wait = commit

        # rewrite as early as the source rule allows
        for mark in waits:
            case.chan_wait(mark)
        if rng.random() < SOAK_REWRITE_GAP_CHANCE:
            case.chan.append(("G", int(rng.integers(1, 40))))
        state.written = f"written{index}"
        if kind == "cut":
            # The unarmed write keeps the active mode and fails with tones in
            # the QR unit. Its NOCHAN tlast vector frees the next generation,
            # whose commit then waits for those tones.
            active = state.active_link
            cut_beat = int(rng.integers(build.nss_max, active.length * build.nss_max - 1))
            posts = {}
            tone = cut_beat // build.nss_max - 2
            if tone >= 0:
                # a whole tone between this one and the cut, so it is surely in the QR unit
                posts[(tone + 1) * build.nss_max - 1] = f"cut{index}_stored"
                soak_qr_wait(case, f"cut{index}_stored", commit)
            soak_chan_write(case, ctx, next_gen, active, active.rows, cut, posts=posts, cut=cut_beat)
            case.chan_wait(cut_closed)
            soak_chan_write(case, ctx, new_gen, link, rows, state.written, posts={1: commit})
            case.vec_wait(cut)
            self.vector(ctx, next_gen, active, int(rng.integers(0, active.length)), True)
            case.vec_post(cut_closed)
        elif kind == "again":
            # The same generation again right behind, on the active mode,
            # commits once the first write's tones have left the QR unit
            soak_chan_write(case, ctx, new_gen, link, rows, f"first{index}")
            soak_qr_wait(case, f"first{index}", commit)
            link = soak_rechannel(case, link)
            soak_chan_write(case, ctx, new_gen, link, rows, state.written, posts={1: commit})
        else:
            soak_chan_write(case, ctx, new_gen, link, rows, state.written, posts={1: commit})
        state.gen = new_gen
        return link, expired

    def rewritten(self, index, ctx, state, valid, link, settings, setting=None):
        """The context after its write, then traffic until the write has committed."""
        rng = self.rng
        state.valid, state.closed_by = valid, None
        if valid:
            self.adopt(state, link, settings, setting)
            state.held_off = int(rng.integers(0, 3 * self.chunk))
        else:
            # The refused generation answers NOCHAN. The source rule counts a
            # refused write as the current one, so its packet must close with
            # a tlast vector before the next write of the context.
            state.link = None
            state.closed_by = f"nochan{index}"
            state.closer = (state.gen, link, state.closed_by)

        self.traffic(int(rng.integers(self.chunk // 2, self.chunk + 1)))
        self.release(ctx)

    def close(self):
        """A tlast vector closes every open packet, and the host counts every record."""
        for ctx, state in enumerate(self.contexts):
            self.release(ctx)
            if state.link is not None:
                self.vector(ctx, state.gen, state.link, int(self.rng.integers(0, state.link.length)), True)
        self.case.apb_count("REC", self.counter["vectors"])


def nrx_soak(name, build=top.DEFAULT, rounds=8, chunk=60):
    """Random antenna counts, modes, rewrites and hold limits on four contexts, with stalls and gaps.

    Each round rewrites one context behind its tlast vector while the others
    keep streaming, so the context drains and the write changes its NRX, and
    about one write in seven is refused for its NRX. A round may instead
    write the same generation twice back to back, or cut an unarmed write
    short with an early tlast and write the next generation right behind its
    NOCHAN tlast vector, so that the commit waits for tones still in the QR
    unit. Each round sets a nonzero hold limit, and in most rounds vectors of
    the next generation expire before its write starts.

    The limit must never decide a record by timing, so a context's vectors
    of a new write are offered only once the write has committed, where the
    hold count stays. The only holds that count are the ones meant to
    expire, and the channel stream waits for their expiry. The sink stalls
    either with the vector source idle, or from an empty output buffer until
    every credit is taken. Every script order gives the same records, which
    ``run_checked`` replays.
    """
    soak = Soak(name, build, chunk)
    case, rng, contexts = soak.case, soak.rng, soak.contexts

    def credit_stall(index):
        """Every credit taken with the sink stalled, from an empty output buffer."""
        after, mark = f"credit{index}_after", f"credit{index}"
        ctxs = soak.live()
        case.sink_stall(mark, soak.credit_cycles(ctxs), soak.d_out)
        soak.drained(after, ctxs)
        soak.credit_burst(mark, ctxs)

    def program(ctx, link, settings, gen_):
        case.program(ctx, link, arm_gen=gen_, **settings)
        case.read(ctx_addr(ctx, R_NRX), settings["nrx"] & NRX_FIELD)

    # first write of each context
    for ctx, state in enumerate(contexts):
        link, settings, rows = soak_write(case, ctx, None, True)
        program(ctx, link, settings, state.gen)
        soak.first_write(ctx, state, link, rows)
        soak.adopt(state, link, settings)
    soak.traffic(chunk)

    # The first vectors may wait for an empty context, so the limit is set
    # only once every context is stored.
    for ctx, state in enumerate(contexts):
        soak.settled(ctx, state)
    expired = None

    # at least one refused write
    refused = int(rng.integers(rounds // 2, rounds))
    for index in range(rounds):
        ctx, state, valid, kind = soak.draw_round(index, refused)
        limit, reachable = soak_hold_limit(rng, build)
        expire = reachable and rng.random() < SOAK_EXPIRY_CHANCE
        new_gen = (state.gen + (2 if kind == "cut" else 1)) & 3
        previous_nrx = state.link.nrx if state.link is not None else None
        link, settings, rows = soak_write(case, ctx, previous_nrx, valid)

        # host sets the limit once the last expiry is over, settles the last
        # write and arms the next, two generations ahead past a cut
        if expired is not None:
            case.apb_wait(expired)
        case.write(top.HOLD_LIMIT, limit)
        case.read(top.HOLD_LIMIT, limit)
        soak.settled(ctx, state)
        case.read(ctx_addr(ctx, top.R_ARM), 0)
        case.read(ctx_addr(ctx, R_ACTIVE_NRX), state.active_nrx)
        if rng.random() < 0.5:
            case.write(top.IRQ_ENABLE, int(rng.integers(0, 0x40)))
        if rng.random() < 0.3:
            case.idle(int(rng.integers(1, 300)))
        program(ctx, link, settings, new_gen)
        case.apb_post(f"armed{index}")

        link, expired = soak.rewrite(index, ctx, state, kind, link, rows, limit, expire)
        soak.rewritten(index, ctx, state, valid, link, settings)
        if rng.random() < SOAK_CREDIT_STALL_CHANCE and soak.live():
            credit_stall(index)

    # closing packets and final reads
    soak.close()
    for ctx, state in enumerate(contexts):
        soak.settled(ctx, state)
        case.read(ctx_addr(ctx, R_ACTIVE_NRX), state.active_nrx)
    case.read(top.HOLD_LIMIT)
    case.read(top.STATUS)
    case.read_counters()
    return case


SCENARIOS = {
    "qpsk_1ss_smoke": qpsk_1ss_smoke,
    "paper_4ss_16qam_k6_m3": paper_4ss_16qam_k6_m3,
    "full_coverage_1ss": full_coverage_1ss,
    "qpsk_2ss_k16": qpsk_2ss_k16,
    "mixed_mod_2ss_swap": mixed_mod_2ss_swap,
    "m_full_depth": m_full_depth,
    "m_zero": m_zero,
    "m_odd_1ss": m_odd_1ss,
    "equal_peds": equal_peds,
    "fullscale_4096qam": fullscale_4096qam,
    "near_singular_floor_n0": near_singular_floor_n0,
    "rank_deficient": rank_deficient,
    "nss_below_max_unused_cols": nss_below_max_unused_cols,
    "hiqam_4ss_positions": hiqam_4ss_positions,
    "zf_4096qam_outer_levels": zf_4096qam_outer_levels,
    "four_ctx_throughput": four_ctx_throughput,
    "two_slot_throughput": two_slot_throughput,
    "latency_every_mode": latency_every_mode,
    "ctx_rewrite_drain": ctx_rewrite_drain,
    "drain_commit_cross_ctx": drain_commit_cross_ctx,
    "stale_and_hold": stale_and_hold,
    "source_rule_cross_ctx": source_rule_cross_ctx,
    "empty_ctx_hold": empty_ctx_hold,
    "missing_tlast_next_gen": missing_tlast_next_gen,
    "malformed_writes": malformed_writes,
    "arm_gen_mismatch": arm_gen_mismatch,
    "arm_late_and_pending": arm_late_and_pending,
    "arm_commit_race": arm_commit_race,
    "vec_in_commit_cycle": vec_in_commit_cycle,
    "reset_mid_traffic": reset_mid_traffic,
    "apb_errors": apb_errors,
    "reduced_qpsk_2ss": reduced_qpsk_2ss,
    "reduced_16qam_k4_m1": reduced_16qam_k4_m1,
    "reduced_throughput": reduced_throughput,
    "commit_offset_sweep": commit_offset_sweep,
    "latency_mixed_slots": latency_mixed_slots,
    "credit_stall_recovery": credit_stall_recovery,
    "reset_credits_holds": reset_credits_holds,
    "gen_edges_ready_drain_write": gen_edges_ready_drain_write,
    "chan_full_store_rate": chan_full_store_rate,
    "chan_four_ctx_back_to_back": chan_four_ctx_back_to_back,
    "chan_rewrite_qr_wait": chan_rewrite_qr_wait,
    "chan_store_edges": chan_store_edges,
    "chan_reset_mid_write": chan_reset_mid_write,
    "chan_error_cycles": chan_error_cycles,
    "chan_first_beat_not_tone0": chan_first_beat_not_tone0,
    "nrx_four_ctx_throughput": nrx_four_ctx_throughput,
    "nrx_two_slot_throughput": nrx_two_slot_throughput,
    "nrx_ignored_lanes": nrx_ignored_lanes,
    "nrx_unknown_lanes": nrx_unknown_lanes,
    "nrx_drain_change": nrx_drain_change,
    "nrx_invalid_commit": nrx_invalid_commit,
    "nrx_legacy_mode": nrx_legacy_mode,
    "nrx_fullscale_4096qam": nrx_fullscale_4096qam,
    "nrx_rank_deficient": nrx_rank_deficient,
    "nrx_full_coverage": nrx_full_coverage,
    "nrx_chan_full_store_rate": nrx_chan_full_store_rate,
    "nrx_reset_mid_traffic": nrx_reset_mid_traffic,
    "chan_cut_by_first_beat_not_tone0": chan_cut_by_first_beat_not_tone0,
    "drain_end_commit_sweep": drain_end_commit_sweep,
}


def on_reduced(scenario):
    """A scenario on the reduced build, with its modes fitted to it."""
    return lambda name: scenario(name, REDUCED)


# The commit, ARM, admission and hold rules do not depend on the build
SCENARIOS.update(
    {
        "reduced_" + name: on_reduced(SCENARIOS[name])
        for name in [
            "arm_gen_mismatch",
            "arm_late_and_pending",
            "arm_commit_race",
            "vec_in_commit_cycle",
            "source_rule_cross_ctx",
            "drain_commit_cross_ctx",
            "stale_and_hold",
            "empty_ctx_hold",
            "commit_offset_sweep",
            "latency_mixed_slots",
            "credit_stall_recovery",
            "reset_credits_holds",
            "gen_edges_ready_drain_write",
            "chan_full_store_rate",
            "chan_four_ctx_back_to_back",
            "chan_rewrite_qr_wait",
            "chan_store_edges",
            "chan_reset_mid_write",
            "chan_error_cycles",
            "chan_first_beat_not_tone0",
            "nrx_four_ctx_throughput",
            "nrx_ignored_lanes",
            "nrx_unknown_lanes",
            "nrx_drain_change",
            "nrx_invalid_commit",
            "nrx_legacy_mode",
            "nrx_chan_full_store_rate",
            "nrx_reset_mid_traffic",
            "chan_cut_by_first_beat_not_tone0",
            "drain_end_commit_sweep",
        ]
    }
)

# Stream and antenna builds on the reduced build's K_MAX, TONES and LLR_W,
# each with the cases that its antenna count changes
ANTENNA_BUILDS = {
    "ss1_rx1": (top.Build(1, 4, 128, 8, 1), ["nrx_four_ctx_throughput", "nrx_invalid_commit",
                                              "nrx_legacy_mode", "nrx_chan_full_store_rate"]),
    "ss2_rx3": (top.Build(2, 4, 128, 8, 3), ["nrx_four_ctx_throughput", "nrx_invalid_commit",
                                              "nrx_drain_change", "nrx_ignored_lanes"]),
    "ss4_rx5": (top.Build(4, 4, 128, 8, 5), ["nrx_four_ctx_throughput", "nrx_invalid_commit",
                                              "nrx_drain_change", "nrx_chan_full_store_rate"]),
    "ss4_rx4": (top.Build(4, 4, 128, 8, 4), ["nrx_four_ctx_throughput", "nrx_invalid_commit",
                                              "nrx_legacy_mode", "nrx_rank_deficient"]),
    "ss1_rx8": (top.Build(1, 4, 128, 8, 8), ["nrx_four_ctx_throughput", "nrx_ignored_lanes",
                                              "nrx_drain_change", "nrx_fullscale_4096qam"]),
}


def on_build(scenario, build):
    return lambda name: scenario(name, build)


SCENARIOS.update(
    {
        f"{build_name}_{name}": on_build(SCENARIOS[name], build)
        for build_name, (build, names) in ANTENNA_BUILDS.items()
        for name in names
    }
)


# ----------------------------------------------------------------------------
# Antenna soak seeds
# ----------------------------------------------------------------------------
# The short seeds run in the suite on every build below. The long seeds run
# by hand and are registered only when named in DMD_NRX_SOAK_SEEDS, because
# the model tests replay every registered scenario.
NRX_SOAK_SEEDS = ["amber", "birch"]
NRX_SOAK_LONG_SEEDS = os.environ.get("DMD_NRX_SOAK_SEEDS", "").split()
NRX_SOAK_ROUNDS = 8
NRX_SOAK_LONG_ROUNDS = 100
NRX_SOAK_BUILDS = {
    "": top.DEFAULT,
    "reduced_": REDUCED,
    "ss4_rx5_": ANTENNA_BUILDS["ss4_rx5"][0],
    "ss1_rx8_": ANTENNA_BUILDS["ss1_rx8"][0],
}


def soak_scenario(build, rounds):
    return lambda name: nrx_soak(name, build, rounds)


SCENARIOS.update(
    {
        f"{prefix}nrx_soak_{kind}seed_{word}": soak_scenario(build, rounds)
        for prefix, build in NRX_SOAK_BUILDS.items()
        for kind, words, rounds in [("", NRX_SOAK_SEEDS, NRX_SOAK_ROUNDS),
                                    ("long_", NRX_SOAK_LONG_SEEDS, NRX_SOAK_LONG_ROUNDS)]
        for word in words
    }
)


# ----------------------------------------------------------------------------
# Mixed-feature soak
# ----------------------------------------------------------------------------
# The soak's module reads this one's helpers as ``cases``, bound before it runs
MIX_SOAK_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mix_soak.py")
_mix_spec = importlib.util.spec_from_file_location("dmd_mix_soak", MIX_SOAK_FILE)
mix_soak = importlib.util.module_from_spec(_mix_spec)
mix_soak.cases = sys.modules[__name__]
_mix_spec.loader.exec_module(mix_soak)
SCENARIOS.update(mix_soak.SCENARIOS)


# ----------------------------------------------------------------------------
# Register rules: strobes, refused reads, irq, same-cycle events, ranges, ARM
# ----------------------------------------------------------------------------
ST_ALL = top.ST_FIELDS
CNT_VECTORS, CNT_RECORDS, CNT_WRITES, CNT_STALE, CNT_MODE = 0x020, 0x024, 0x028, 0x030, 0x040
UNMAPPED = [0x01C, 0x050, 0x05C, 0x0FC, 0x238, 0x2FC, 0x300, 0x400, 0xFFC]
PRIOR_GAIN_RESET = 0x1000


def write_bytes(case, addr, data, strb, prot=0):
    case.apb.append(("W", addr, data & MASK32, strb, prot))


def write_bytes_error(case, addr, data, strb, prot=0):
    case.apb.append(("E", addr, data & MASK32, strb, prot))


def refused_read(case, addr):
    case.apb.append(("F", addr, 0, MASK32))


def irq_is(case, level):
    case.apb.append(("I", level))


def spec_read(case, addr, value, mask=MASK32):
    case.apb.append(("S", addr, value & MASK32, mask))


def irq_after_write(case, before, after):
    """irq in the cycle that completes the last access, and one cycle later."""
    irq_is(case, before)
    case.idle(1)
    irq_is(case, after)


def apb_strobes_and_holes(name, build=top.DEFAULT):
    case = Case(name, build)
    nrx_max = build.nrx_max
    link = Link(case, 2, [QAM16, QPSK], 18.0, 8)

    # holes read 0 with PSLVERR, CTRL reads 0, the last words of the
    # counters and of the context space are mapped
    for addr in UNMAPPED:
        refused_read(case, addr)
    case.read(top.CTRL, 0)
    case.read(CNT_PRIOR, 0)
    for ctx in (0, 3):
        case.read(ctx_addr(ctx, top.R_PRIOR_GAIN), PRIOR_GAIN_RESET)

    # read-only registers refuse any strobes
    for addr, strb in ((top.ID, 0x0), (top.BUILD, 0x1), (CNT_VECTORS, 0x8), (ctx_addr(1, top.R_STATE), 0x2),
                       (ctx_addr(1, top.R_ACTIVE_MODE), 0x4)):
        write_bytes_error(case, addr, 0xFFFFFFFF, strb)
    write_bytes_error(case, 0x300, 0xFFFFFFFF, 0x1)
    case.read(top.BUILD, build.build_register())

    # shadow fields of context 0, each written in part with PPROT set
    case.program(0, link, k=4, m=1, base=0, llr_scale=16)
    write_bytes(case, ctx_addr(0, top.R_MODE), 0xFF30FFFF, 0x4, 7)
    case.read(ctx_addr(0, top.R_MODE), mode_value(2, [QAM16, QPSK], 3, 1))
    write_bytes(case, ctx_addr(0, top.R_LLR), 0xFFFFFF18, 0x1, 5)
    case.read(ctx_addr(0, top.R_LLR), 0x7F18)
    write_bytes(case, ctx_addr(0, top.R_LLR), 0xFFFF40FF, 0x2, 2)
    case.read(ctx_addr(0, top.R_LLR), 0x4018)
    write_bytes(case, ctx_addr(0, top.R_STORE), 0xFFFFFF04, 0x1)
    case.read(ctx_addr(0, top.R_STORE), 4 | 8 << 16)
    write_bytes(case, ctx_addr(0, top.R_LABEL0), 0xA5A5A5A5, 0x0)
    case.read(ctx_addr(0, top.R_LABEL0), 0x76543210)
    write_bytes(case, ctx_addr(0, top.R_LABEL1), 0x0FFFFF00, 0xC, 3)
    case.read(ctx_addr(0, top.R_LABEL1), 0x0FFFBA98)
    write_bytes(case, ctx_addr(0, top.R_LABEL1), 0x00000000, 0xC)
    case.read(ctx_addr(0, top.R_LABEL1), 0x0000BA98)
    write_bytes(case, ctx_addr(0, R_NRX), 0x00000101, 0x2)
    case.read(ctx_addr(0, R_NRX), nrx_max)

    # global read-write registers
    write_bytes(case, top.HOLD_LIMIT, 0x00123456, 0x5)
    case.read(top.HOLD_LIMIT, 0x00120056)
    write_bytes(case, top.HOLD_LIMIT, 0xFFFFFF00, 0x2)
    case.read(top.HOLD_LIMIT, 0x0012FF56)
    case.write(top.HOLD_LIMIT, 0)
    write_bytes(case, top.IRQ_ENABLE, 0xFFFFFFFF, 0xE)
    case.read(top.IRQ_ENABLE, 0)

    # ARM with PSTRB[0] low changes nothing and is not refused
    write_bytes(case, ctx_addr(0, top.R_ARM), 0x01 | 3 << 4, 0xE)
    case.read(ctx_addr(0, top.R_ARM), 0)
    write_bytes(case, ctx_addr(0, top.R_ARM), 0x01, 0x1, 6)
    case.read(ctx_addr(0, top.R_ARM), 0x01)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.wait_ready(0, 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(2, [QAM16, QPSK], 3, 1))
    case.read(ctx_addr(0, top.R_ARM), 0)

    # G_w is 0: an ARM for generation 0 is refused unless PSTRB[0] is low
    write_bytes(case, ctx_addr(0, top.R_ARM), 0x01, 0x2)
    write_bytes(case, ctx_addr(0, top.R_ARM), 0x01, 0x0)
    case.write_error(ctx_addr(0, top.R_ARM), 0x01)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.apb_post("ready0")

    # records with the merged mode, then a stale and a range record
    case.vec_wait("ready0")
    case.vectors(0, 0, link, 12, last="none")
    _, y = link.draw(2)
    case.vec_raw(0, 1, 2, y[0])
    case.vec_raw(0, 8, 0, y[1], True)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_STALE | top.ST_RANGE)

    # STATUS and CTRL with their byte 0 strobe low do nothing
    write_bytes(case, top.STATUS, 0xFFFFFFFF, 0xE)
    case.read(top.STATUS, top.ST_STALE | top.ST_RANGE)
    write_bytes(case, top.STATUS, 0xFFFFFF00 | top.ST_STALE, 0x1)
    case.read(top.STATUS, top.ST_RANGE)
    write_bytes(case, top.CTRL, 0xFFFFFFFF, 0xE)
    case.write(top.CTRL, 0)
    case.read(CNT_VECTORS, 14)
    case.read(ctx_addr(0, top.R_CNT_CTX), 14)
    write_bytes(case, top.CTRL, 0x00000001, 0x1, 1)
    case.read(CNT_VECTORS, 0)
    case.read(ctx_addr(0, top.R_CNT_CTX), 0)
    case.read_counters()
    return case


def irq_raise_mask_clear(name, build=top.DEFAULT):
    case = Case(name, build)
    good = Link(case, 1, [QAM16], 16.0, 8)
    bad = Link(case, 1, [QPSK], 10.0, 8)
    irq_is(case, 0)
    case.write(top.IRQ_ENABLE, ST_ALL)
    case.idle(2)
    irq_is(case, 0)
    case.program(0, good, k=2, m=0, base=0, arm_gen=0)
    case.program(1, bad, k=2, m=0, base=8, arm_gen=0)
    case.program(2, bad, k=0, m=0, base=16, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, good)
    case.wait_ready(0, 0)
    case.apb_post("ready0")
    case.vec_wait("ready0")
    case.vectors(0, 0, good, 4, last="none")

    # Each source in turn with IRQ_ENABLE set to its bit alone: irq rises,
    # follows every write of IRQ_ENABLE and of STATUS one cycle after the
    # write lands, and another bit's W1C leaves it high.
    def source(bit, tag, records=None):
        case.write(top.IRQ_ENABLE, bit)
        case.apb_post(f"go_{tag}")
        case.apb_wait(f"done_{tag}")
        if records is not None:
            case.apb_count("REC", records)
        case.idle(4)
        case.read(top.STATUS, bit)
        irq_is(case, 1)
        case.write(top.IRQ_ENABLE, ST_ALL & ~bit)
        irq_after_write(case, 1, 0)
        case.write(top.IRQ_ENABLE, ST_ALL)
        irq_after_write(case, 0, 1)
        case.write(top.STATUS, ST_ALL & ~bit)
        case.idle(2)
        irq_is(case, 1)
        case.read(top.STATUS, bit)
        case.write(top.STATUS, bit)
        irq_after_write(case, 1, 0)
        case.read(top.STATUS, 0)
        case.write(top.IRQ_ENABLE, 0)

    case.write(top.IRQ_ENABLE, 0)
    case.write(top.STATUS, ST_ALL)

    # STALE and RANGE records
    for bit, tag, tone, gen_ in ((top.ST_STALE, "stale", 2, 2), (top.ST_RANGE, "range", 9, 0)):
        case.vec_wait(f"go_{tag}")
        _, y = good.draw(1)
        case.vec_raw(0, tone, gen_, y[0])
        case.vec_post(f"done_{tag}")
        source(bit, tag, case.vector_count())

    # a write whose first beat is not tone 0 (CHAN), then a vector of it (NOCHAN)
    case.chan_wait("go_chan")
    case.chan_beats(1, 0, bad.beats(1, 0, tones=range(1, 8)))
    case.chan_post("done_chan")
    source(top.ST_CHAN, "chan")
    case.vec_wait("go_nochan")
    _, y = bad.draw(1)
    case.vec_raw(1, 0, 0, y[0], True)
    case.vec_post("done_nochan")
    source(top.ST_NOCHAN, "nochan", case.vector_count())

    # a commit refused for K 0 (MODE)
    case.chan_wait("go_mode")
    case.chan_write(2, 0, bad)
    case.chan_post("done_mode")
    source(top.ST_MODE, "mode")

    # a vector of a context never written expires (HOLD)
    case.write(top.HOLD_LIMIT, 16)
    case.vec_wait("go_hold")
    _, y = bad.draw(1)
    case.vec_raw(3, 0, 0, y[0], True)
    case.vec_post("done_hold")
    source(top.ST_HOLD, "hold", case.vector_count())
    case.write(top.HOLD_LIMIT, 0)

    # every bit at once, cleared by one W1C
    case.vec_wait("go_all")
    case.vectors(0, 0, good, 2)
    _, y = good.draw(2)
    case.vec_raw(0, 5, 3, y[0])
    case.vec_raw(0, 12, 0, y[1], True)
    case.apb_post("go_all")
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_STALE | top.ST_RANGE)
    irq_is(case, 0)
    case.write(top.IRQ_ENABLE, top.ST_RANGE)
    irq_after_write(case, 0, 1)
    case.write(top.STATUS, ST_ALL)
    irq_after_write(case, 1, 0)
    case.read_counters()
    return case


def burst(case, ctx, gen_, link, count, tone=0):
    """``count`` vectors offered back to back, each accepted at once."""
    _, y = link.draw(count)
    for i in range(count):
        case.vec_pace(0)
        case.vec_raw(ctx, tone, gen_, y[i])


def status_w1c_same_cycle(name, build=top.DEFAULT):
    """A STALE event in the W1C write's cycle 2 keeps the bit, one cycle earlier does not.

    The host posts ``goN`` in its step of cycle c and starts the write two
    idle cycles later, so cycle 2 of the write is c + 5. The source's first
    vector is accepted in c + 1 and vector i in c + 1 + i, and an admission
    is an event of the next cycle, c + 2 + i. Vector 3 is then the event of
    cycle c + 5 and vector 2 the one of c + 4.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 8)
    case.program(0, link, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.wait_ready(0, 0)

    for tag, count, kept in (("same", 4, True), ("before", 3, False)):
        case.write(top.STATUS, ST_ALL)
        case.read(top.STATUS, 0)
        case.apb_post(f"go_{tag}")
        case.idle(2)
        case.apb_model_order(f"early_{tag}")
        case.write(top.STATUS, top.ST_STALE)
        case.apb_post(f"cleared_{tag}")
        case.apb_count("REC", case.vector_count() + count)
        case.read(top.STATUS, top.ST_STALE if kept else 0)

        case.vec_wait(f"go_{tag}")
        burst(case, 0, 2, link, 3)
        case.vec_post(f"early_{tag}")
        if kept:
            case.vec.append(("O", f"cleared_{tag}"))
            burst(case, 0, 2, link, 1)
        case.vec_post(f"burst_{tag}")
        case.cycles(f"go_{tag}", f"burst_{tag}", count, count)
        case.vec_wait(f"cleared_{tag}")
    case.read_counters()
    return case


def cnt_clear_same_cycle(name, build=top.DEFAULT):
    """CNT_CLEAR in the cycle of an admission event clears it, the next one counts.

    With the alignment of ``status_w1c_same_cycle``, vectors 0 to 3 of the
    burst are events of cycles up to cycle 2 of the CTRL write and are
    cleared, and vectors 4 to 7 count. Every record of the burst is sent
    after the clear, so CNT_RECORDS counts all eight, a value given here
    because the model counts a record when its vector is admitted.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 8)
    case.program(0, link, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.wait_ready(0, 0)
    case.apb_post("ready0")
    case.vec_wait("ready0")
    case.vectors(0, 0, link, 6)
    case.apb_count("REC", 6)
    case.read(CNT_VECTORS, 6)

    for ctx, stale in ((0, True), (0, False)):
        tag = "stale" if stale else "ok"
        case.apb_post(f"go_{tag}")
        case.idle(2)
        case.apb_model_order(f"early_{tag}")
        case.write(top.CTRL, 1)
        case.apb_post(f"cleared_{tag}")
        case.apb_count("REC", case.vector_count() + 8)
        case.read(CNT_VECTORS, 4)
        case.read(ctx_addr(ctx, top.R_CNT_CTX), 4)
        case.read(CNT_STALE, 4 if stale else 0)
        spec_read(case, CNT_RECORDS, 8)
        case.read(top.STATUS, top.ST_STALE)

        case.vec_wait(f"go_{tag}")
        gen_ = 2 if stale else 0
        burst(case, ctx, gen_, link, 4)
        case.vec_post(f"early_{tag}")
        case.vec.append(("O", f"cleared_{tag}"))
        burst(case, ctx, gen_, link, 4)
        case.vec_post(f"burst_{tag}")
        case.cycles(f"go_{tag}", f"burst_{tag}", 8, 8)
        case.vec_wait(f"cleared_{tag}")
    return case


def store_overlap_states(name, build=top.DEFAULT):
    case = Case(name, build)
    links = {key: Link(case, 1, [QAM16], 16.0, 16) for key in "abcdef"}
    short = Link(case, 1, [QAM16], 16.0, 12)
    case.program(0, links["a"], k=2, m=0, base=0, arm_gen=0)
    case.program(1, links["b"], k=2, m=0, base=8, arm_gen=0)
    case.apb_post("configured")

    # context 1 overlaps READY context 0 and is refused
    case.chan_wait("configured")
    case.chan_write(0, 0, links["a"])
    case.chan_post("written0")
    case.chan_wait("ready0")
    case.chan_write(1, 0, links["b"])
    case.chan_post("refused1")
    case.wait_ready(0, 0)
    case.apb_post("ready0")
    case.apb_wait("refused1")
    case.idle(4)
    case.read(ctx_addr(1, top.R_STATE), 1 << 6, 0x3FF)
    case.read(CNT_MODE, 1)
    case.read(top.STATUS, top.ST_MODE, top.ST_MODE)
    case.apb_post("checked1")

    # context 0 fails, so its range no longer counts
    case.vec_wait("ready0")
    case.vectors(0, 0, links["a"], 6)
    case.vec_raw(1, 0, 0, links["b"].draw(1)[1][0], True)
    case.vec_post("closed0")
    case.chan_wait("closed0")
    case.chan_wait("checked1")
    case.chan_beats(0, 1, links["c"].beats(0, 1, tones=range(1, 16)))
    case.chan_post("failed0")
    case.apb_wait("failed0")
    case.idle(4)
    case.read(ctx_addr(0, top.R_STATE), 1 << 6 | 1 << 8, 0x3FF)
    case.arm(1, 1)
    case.apb_post("armed1")
    case.chan_wait("armed1")
    case.chan_write(1, 1, links["b"])
    case.wait_ready(1, 1)
    case.apb_post("ready1")
    case.vec_wait("failed0")
    case.vec_raw(0, 0, 1, links["c"].draw(1)[1][0], True)
    case.vec_post("closed_failed0")
    case.vec_wait("ready1")
    case.vectors(1, 1, links["b"], 6)
    case.vec_post("closed1")

    # context 1 moves over its own range, then context 0 is refused one
    # entry into it and accepted up to its edge
    case.apb_wait("closed1")
    case.program(1, links["d"], k=2, m=0, base=12, arm_gen=2)
    case.program(0, links["e"], k=2, m=0, base=0, length=13, arm_gen=2)
    case.apb_post("armed2")
    case.chan_wait("armed2")
    case.chan_write(1, 2, links["d"])
    case.chan_wait("ready2")
    case.chan_wait("closed_failed0")
    case.chan_write(0, 2, links["e"])
    case.chan_post("refused0")
    case.wait_ready(1, 2)
    case.apb_post("ready2")
    case.apb_wait("refused0")
    case.idle(4)
    case.read(ctx_addr(0, top.R_STATE), 1 << 6 | 2 << 8, 0x3FF)
    case.read(CNT_MODE, 2)
    case.program(0, short, k=2, m=0, base=0, arm_gen=3)
    case.apb_post("armed3")
    case.vec_wait("ready2")
    case.vectors(1, 2, links["d"], 6)
    case.vec_wait("refused0")
    case.vec_raw(0, 0, 2, links["e"].draw(1)[1][0], True)
    case.vec_post("closed2")
    case.chan_wait("closed2")
    case.chan_wait("armed3")
    case.chan_write(0, 3, short)
    case.wait_ready(0, 3)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_value(1, [QAM16], 2, 0))
    case.apb_post("ready3")
    case.vec_wait("ready3")
    case.vectors(0, 3, short, 8)
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_MODE | top.ST_CHAN | top.ST_NOCHAN)
    case.read_counters()
    return case


def arm_gen_reuse(name, build=top.DEFAULT):
    case = Case(name, build)
    first = Link(case, 2, [QAM16, QPSK], 18.0, 8)
    links = [Link(case, 2, [QAM16, QPSK], 18.0, 8) for _ in range(5)]
    mode_a = mode_value(2, [QAM16, QPSK], 4, 1)
    mode_b = mode_value(1, [QAM64], 3, 2)
    case.program(0, first, k=4, m=1, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, first)
    case.wait_ready(0, 0)

    # G_w is 0: ARMs for 0 and 3 are refused, the shadow changes unarmed
    case.write_error(ctx_addr(0, top.R_ARM), 0x01)
    case.write_error(ctx_addr(0, top.R_ARM), 0x31)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.program(0, nss=1, mods=[QAM64], k=3, m=2, n0=first.n0_int, base=0, length=8)
    case.read(ctx_addr(0, top.R_MODE), mode_b)
    case.apb_post("shadow_b")

    # a write that reuses generation 0 keeps the active mode
    case.vec_wait("shadow_b")
    case.vectors(0, 0, first, 5)
    case.vec_post("closed")
    case.chan_wait("closed")
    case.chan_write(0, 0, links[0])
    # READY with generation 0 holds already, so the second write is awaited by count
    case.apb_wait("closed")
    case.poll(CNT_WRITES, 2, MASK32)
    case.read(ctx_addr(0, top.R_STATE), top.READY, 0x3FF)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_a)

    # ARM for 2 is cleared by the commit of 3 without a copy
    case.arm(0, 2)
    case.read(ctx_addr(0, top.R_ARM), 0x21)
    case.apb_post("armed2")
    case.vec_wait("armed2")
    case.vectors(0, 0, links[0], 5)
    case.vec_post("closed_reuse")
    case.chan_wait("closed_reuse")
    case.chan_write(0, 3, links[1])
    case.apb_wait("closed_reuse")
    case.wait_ready(0, 3)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_a)

    # G_w is 3: ARM for 1 (G_w + 2) is kept through the commit of 0
    case.write_error(ctx_addr(0, top.R_ARM), 0x31)
    case.write_error(ctx_addr(0, top.R_ARM), 0x21)
    case.arm(0, 1)
    case.read(ctx_addr(0, top.R_ARM), 0x11)
    case.apb_post("armed1")
    case.vec_wait("armed1")
    case.vectors(0, 3, links[1], 5)
    case.vec_post("closed3")
    case.chan_wait("closed3")
    case.chan_write(0, 0, links[2])
    case.apb_wait("closed3")
    case.wait_ready(0, 0)
    case.read(ctx_addr(0, top.R_ARM), 0x11)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_a)
    case.apb_post("ready0")
    case.vec_wait("ready0")
    case.vectors(0, 0, links[2], 5)
    case.vec_post("closed0")
    case.chan_wait("closed0")
    case.chan_write(0, 1, links[3])
    case.apb_wait("closed0")
    case.wait_ready(0, 1)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_b)

    # a failed write of the armed generation clears ARM without a copy, and
    # G_w becomes its generation
    case.program(0, links[4], k=4, m=1, base=0)
    case.arm(0, 2)
    case.apb_post("armed_fail")
    case.vec_wait("armed_fail")
    case.vectors(0, 1, links[3], 5)
    case.vec_post("closed1")
    case.chan_wait("closed1")
    case.chan_beats(0, 2, links[4].beats(0, 2, tones=range(1, 8)))
    case.chan_post("failed2")
    case.apb_wait("failed2")
    case.idle(4)
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.read(ctx_addr(0, top.R_STATE), 1 << 6 | 2 << 8 | 1 << 4, 0x3FF)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_b)
    case.write_error(ctx_addr(0, top.R_ARM), 0x21)
    case.write_error(ctx_addr(0, top.R_ARM), 0x11)
    case.arm(0, 3)
    case.read(ctx_addr(0, top.R_ARM), 0x31)
    case.apb_post("armed3")
    case.vec_wait("armed3")
    case.vec_raw(0, 0, 2, links[4].draw(1)[1][0], True)
    case.vec_post("closed2")
    case.chan_wait("closed2")
    case.chan_write(0, 3, links[4])
    case.apb_wait("closed2")
    case.wait_ready(0, 3)
    case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_a)

    # a clear ARM keeps ARM_GEN through commits and is never taken, even
    # when ARM_GEN names the committing generation
    case.program(0, nss=1, mods=[QAM64], k=3, m=2, n0=first.n0_int, base=0, length=8)
    case.write(ctx_addr(0, top.R_ARM), 1 << 4)
    case.read(ctx_addr(0, top.R_ARM), 0x10)
    case.apb_post("ready3")
    case.vec_wait("ready3")
    case.vectors(0, 3, links[4], 6)
    case.vec_post("closed3_again")
    for gen_, link, mark in ((0, links[0], "closed3_again"), (1, links[1], "closed0_again")):
        case.chan_wait(mark)
        case.chan_write(0, gen_, link)
        case.apb_wait(mark)
        case.wait_ready(0, gen_)
        case.read(ctx_addr(0, top.R_ARM), 0x10)
        case.read(ctx_addr(0, top.R_ACTIVE_MODE), mode_a)
        case.apb_post(f"ready{gen_}_again")
        case.vec_wait(f"ready{gen_}_again")
        case.vectors(0, gen_, link, 4)
        case.vec_post(f"closed{gen_}_again")
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    return case


REGISTER_CASES = {
    "apb_strobes_and_holes": apb_strobes_and_holes,
    "irq_raise_mask_clear": irq_raise_mask_clear,
    "status_w1c_same_cycle": status_w1c_same_cycle,
    "cnt_clear_same_cycle": cnt_clear_same_cycle,
    "store_overlap_states": store_overlap_states,
    "arm_gen_reuse": arm_gen_reuse,
}
SCENARIOS.update(REGISTER_CASES)
SCENARIOS.update({"reduced_" + name: on_reduced(scenario) for name, scenario in REGISTER_CASES.items()})


# ----------------------------------------------------------------------------
# Commit decision and write errors against APB writes, cycle by cycle
# ----------------------------------------------------------------------------
# The host posts ``go`` in cycle c and starts its access two idle cycles
# later, so cycle 2 of the access is c + 5 and cycle n is c + 3 + n. A first
# beat offered after ``gap`` idle cycles is accepted in c + gap + 1.
ACCESS_CYCLE2 = 5
N0_EFFECT_CYCLE = 77
LLR_EFFECT_CYCLE = 41
ACCESS_CYCLE_N0 = 3 + N0_EFFECT_CYCLE
ACCESS_CYCLE_LLR = 3 + LLR_EFFECT_CYCLE
N0_DEFER_FROM = 16


def commit_span(gap, effects):
    """Cycles from the first beat to the commit cycle, by the decision rule."""
    handshake = gap + 1
    decision = handshake + 2
    while decision - 1 in effects or decision in effects:
        decision += 1
    return decision + 1 - handshake


def commit_defer_by_apb(name, build=top.DEFAULT):
    case = Case(name, build)
    # access in the first beat's window: (kind, gap)
    rounds = [("read", 2), ("refused", 2), ("refused", 3), ("other", 2), ("status", 3),
              ("n0", N0_EFFECT_CYCLE), ("n0", N0_EFFECT_CYCLE + 1), ("n0", N0_EFFECT_CYCLE - 1), ("n0_floor", 2)]
    links = [Link(case, 1, [QAM16], 16.0, 2) for _ in range(len(rounds) + 1)]
    case.program(0, links[0], k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.wait_ready(0, 0)
    case.apb_post("ready_0")

    for k, (kind, gap) in enumerate(rounds):
        previous, gen_ = k & 3, (k + 1) & 3
        tag = f"{k}_{kind}"
        case.vec_wait(f"ready_{k}")
        case.vectors(0, previous, links[k], 1)
        case.vec_post(f"closed_{k}")

        case.apb_wait(f"closed_{k}")
        case.apb_count("REC", k + 1)
        case.apb_post(f"go_{tag}")
        case.idle(2)
        effects = {ACCESS_CYCLE2}
        if kind == "read":
            effects = set()
            # the model has no pending flag, so DRAIN is given from the cycles
            spec_read(case, ctx_addr(0, top.R_STATE), top.DRAIN | previous << 4, 0x7F)
        elif kind == "refused":
            case.write_error(top.ID, 0)
        elif kind == "other":
            effects.add(ACCESS_CYCLE_LLR)
            case.write(ctx_addr(2, top.R_LLR), 0x4020)
        elif kind == "status":
            case.write(top.STATUS, 0)
        elif kind == "n0":
            effects.add(ACCESS_CYCLE_N0)
            case.write(ctx_addr(3, top.R_N0), 1000 + k)
        else:
            case.write_error(ctx_addr(3, top.R_N0), N0_DEFER_FROM - 11)
        case.wait_ready(0, gen_)
        case.apb_post(f"ready_{k + 1}")

        beats = links[k + 1].beats(0, gen_)
        case.chan_wait(f"go_{tag}")
        case.chan.append(("G", gap))
        case.chan_beats(0, gen_, beats[:1], tlast=False)
        case.chan_post(f"b0_{tag}")
        case.chan_beats(0, gen_, beats[1:2], tlast=False)
        case.chan_post(f"b1_{tag}")
        case.chan_beats(0, gen_, beats[2:])
        span = commit_span(gap, effects)
        case.cycles(f"go_{tag}", f"b0_{tag}", gap + 1, gap + 1)
        case.cycles(f"b0_{tag}", f"b1_{tag}", span, span)

    last = len(rounds)
    case.vec_wait(f"ready_{last}")
    case.vectors(0, last & 3, links[last], 4)
    case.apb_count("REC", case.vector_count())
    case.read(ctx_addr(2, top.R_LLR), 0x4020)
    case.read(ctx_addr(3, top.R_N0), 1000 + 7)
    case.read_counters()
    return case


def arm_write_error_same_cycle(name, build=top.DEFAULT):
    """ARM writes in the cycle of a write error and one cycle before it.

    A first beat that is not tone 0 fails in the cycle after its handshake,
    so a gap of 3 puts the error in cycle 2 of the ARM write and a gap of 4
    one cycle after it.
    """
    case = Case(name, build)
    first = Link(case, 1, [QAM16], 16.0, 4)
    bad = Link(case, 1, [QAM16], 16.0, 4)
    case.program(0, first, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, first)
    case.wait_ready(0, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    case.vectors(0, 0, first, 3)
    case.vec_post("closed_0")

    # (failing generation, ARM generation, gap, ARM accepted, ARM after)
    rounds = [(1, 1, 3, False, 0), (2, 0, 3, True, 0x01), (3, 3, 4, True, 0)]
    for gen_, arm_gen, gap, accepted, after in rounds:
        tag = f"gen{gen_}"
        case.apb_wait(f"closed_{gen_ - 1}")
        case.write(ctx_addr(0, top.R_ARM), 0)
        case.apb_post(f"go_{tag}")
        case.idle(2)
        if gap == 3:
            case.apb_model_order(f"b0_{tag}")
        if accepted:
            case.arm(0, arm_gen)
        else:
            case.write_error(ctx_addr(0, top.R_ARM), 1 | arm_gen << 4)
        case.apb_post(f"armed_{tag}")
        case.apb_wait(f"dropped_{tag}")
        case.read(ctx_addr(0, top.R_ARM), after)
        case.read(ctx_addr(0, top.R_STATE), 1 << 6 | gen_ << 8, 0x3C3)
        case.read(top.STATUS, top.ST_CHAN, top.ST_CHAN)
        case.apb_post(f"checked_{tag}")

        case.chan_wait(f"go_{tag}")
        case.chan.append(("G", gap))
        if gap == 4:
            case.chan_model_order(f"armed_{tag}")
        beats = bad.beats(0, gen_, tones=range(1, 4))
        case.chan_beats(0, gen_, beats[:1], tlast=False)
        case.chan_post(f"b0_{tag}")
        case.chan_beats(0, gen_, beats[1:])
        case.chan_post(f"dropped_{tag}")
        case.cycles(f"go_{tag}", f"b0_{tag}", gap + 1, gap + 1)

        case.vec_wait(f"checked_{tag}")
        case.vec_raw(0, 0, gen_, bad.draw(1)[1][0], True)
        case.vec_post(f"closed_{gen_}")

    # generation 0 is written again with the mode unchanged
    case.apb_wait("closed_3")
    case.read(ctx_addr(0, top.R_ARM), 0)
    case.apb_post("rewrite")
    case.chan_wait("rewrite")
    case.chan_write(0, 0, first)
    case.wait_ready(0, 0)
    case.apb_post("ready_again")
    case.vec_wait("ready_again")
    case.vectors(0, 0, first, 4)
    case.apb_count("REC", case.vector_count())
    case.read(CNT_CHAN, 3)
    case.read_counters()
    return case


TIMED_REGISTER_CASES = {
    "commit_defer_by_apb": commit_defer_by_apb,
    "arm_write_error_same_cycle": arm_write_error_same_cycle,
}
SCENARIOS.update(TIMED_REGISTER_CASES)
SCENARIOS.update({"reduced_" + name: on_reduced(scenario) for name, scenario in TIMED_REGISTER_CASES.items()})


# ----------------------------------------------------------------------------
# In-flight count and hold limit against the cycle of an APB access
# ----------------------------------------------------------------------------
INFLIGHT_FIELD = 0xFF0000


def inflight_at(read_cycle, admitted, latency):
    """Vectors in flight in the read's cycle 2: admitted before it, record not yet written."""
    return sum(1 for cycle in admitted if cycle < read_cycle <= cycle + latency)


def inflight_edges(name, build=top.DEFAULT):
    """STATE[23:16] read at chosen cycles of a burst of OK and STALE vectors.

    With the alignment of ``status_w1c_same_cycle`` vector i of the burst is
    accepted in c + 1 + i and an idle of d cycles puts the read's cycle 2 in
    c + d + 3. A vector admitted in A is in flight up to and including
    A + LATENCY whatever the sink does. Every read falls at least three
    cycles after the last admission. The model has no in-flight count, so
    the values are given here.
    """
    case = Case(name, build)
    latency = build.latency
    link = Link(case, 1, [QPSK], 10.0, 8)
    case.program(0, link, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.wait_ready(0, 0)
    case.apb_post("ready")
    case.vec_wait("ready")

    kinds = ["ok"] * 4 + ["stale"] * 2 + ["ok"] * 4
    admitted = [1 + i for i, kind in enumerate(kinds) if kind == "ok"]
    idles = [10, latency - 2, latency - 1, latency + 6, latency + 6, latency + 12]
    for r, idle in enumerate(idles):
        tag = f"r{r}"
        case.apb_post(f"go_{tag}")
        case.idle(idle)
        spec_read(case, ctx_addr(0, top.R_STATE), inflight_at(idle + 3, admitted, latency) << 16, INFLIGHT_FIELD)
        case.apb_count("REC", case.vector_count() + len(kinds))
        case.read(ctx_addr(0, top.R_STATE), top.READY, INFLIGHT_FIELD | STATE_MASK)
        # the sink sees the barrier one step late, so the first vector falls before the stall
        if r == 4:
            case.sink_stall(f"go_{tag}", latency + 30, len(kinds) - 1)

        case.vec_wait(f"go_{tag}")
        _, y = link.draw(len(kinds))
        for i, kind in enumerate(kinds):
            case.vec_pace(0)
            case.vec_raw(0, i % 8, 0 if kind == "ok" else 2, y[i])
        case.vec_post(f"burst_{tag}")
        case.cycles(f"go_{tag}", f"burst_{tag}", len(kinds), len(kinds))
    case.read_counters()
    return case


def hold_limit_write_edges(name, build=top.DEFAULT):
    """HOLD_LIMIT writes against the expiry of a held head vector.

    A write with cycle 2 in c + d + 3 holds its new value from c + d + 4 and
    reaches the rule in c + d + 5. A head vector first offered in c + 1 has
    a hold count of j in c + 1 + j.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 8)
    _, y = link.draw(3)

    # raised from 0 after 30 cycles: expires two cycles after cycle 2
    # dropped to 0 in the cycle before the count reaches 8: still expires
    # dropped two cycles before it: held until 8 is written again
    rounds = [("raised", 0, [(30, 3)], 35), ("late_drop", 8, [(5, 0)], 9), ("early_drop", 8, [(4, 0), (20, 8)], 33)]
    for gen_, (tag, limit, writes, span) in enumerate(rounds):
        case.write(top.HOLD_LIMIT, limit)
        case.apb_post(f"go_{tag}")
        for idle, value in writes:
            case.idle(idle)
            if tag == "late_drop":
                case.apb_model_order(f"held_{tag}")
            case.write(top.HOLD_LIMIT, value)
        case.apb_count("REC", gen_ + 1)
        case.read(ctx_addr(1, top.R_STATE), 1 << 6 | gen_ << 8, 0x3FF)

        case.vec_wait(f"go_{tag}")
        case.vec_raw(1, 0, gen_, y[gen_], True)
        case.vec_post(f"held_{tag}")
        case.cycles(f"go_{tag}", f"held_{tag}", span, span)
    case.read(top.STATUS, top.ST_HOLD)

    # expiries leave G_w without a value, so every ARM_GEN is accepted
    for arm_gen in (2, 1, 0, 3):
        case.arm(1, arm_gen)
        case.read(ctx_addr(1, top.R_ARM), 1 | arm_gen << 4)
    case.read_counters()
    return case


CYCLE_REGISTER_CASES = {
    "inflight_edges": inflight_edges,
    "hold_limit_write_edges": hold_limit_write_edges,
}
SCENARIOS.update(CYCLE_REGISTER_CASES)
SCENARIOS.update({"reduced_" + name: on_reduced(scenario) for name, scenario in CYCLE_REGISTER_CASES.items()})


def n0_write_commit_copy(name, build=top.DEFAULT, register="n0"):
    """An armed commit in the effect cycle of an N0 or LLR write copies the old value, later ones the new.

    With the alignment of ``commit_defer_by_apb`` a gap one below the
    effect cycle E (77 for N0, 41 for LLR) puts the commit in cycle E.
    Gaps of E and E + 1 put the decision on cycle E or the cycle after it,
    so the commit moves to cycle E + 3 and copies the value just written.
    An LLR write also changes EXT, which PRIOR vectors of each generation
    follow, and PRIOR_GAIN follows the shadow at once.
    """
    case = Case(name, build)
    effect = N0_EFFECT_CYCLE if register == "n0" else LLR_EFFECT_CYCLE
    effects = {ACCESS_CYCLE2, 3 + effect}
    rounds = [(effect - 1, False), (effect, True), (effect + 1, True)]
    links = [Link(case, 2, [QAM16, QPSK], 18.0, 4) for _ in range(len(rounds) + 1)]
    case.program(0, links[0], k=4, m=1, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.wait_ready(0, 0)
    case.apb_post("ready_0")
    prior = register != "n0"

    for k, (gap, copies_new) in enumerate(rounds):
        tag = f"gap{gap}"
        if register == "n0":
            address = ctx_addr(0, top.R_N0)
            old, new = 400 + 100 * k, 3000 + 1000 * k
        else:
            address = ctx_addr(0, top.R_LLR)
            old = (12 + k) | 90 << 8 | (k & 1) << 16
            new = (20 + 3 * k) | 100 << 8 | (~k & 1) << 16
        case.vec_wait(f"ready_{k}")
        prior_vectors(case, 0, k, links[k], 3, prior=prior)
        case.vec_post(f"closed_{k}")

        case.apb_wait(f"closed_{k}")
        case.apb_count("REC", case.vector_count())
        case.write(address, old)
        case.arm(0, k + 1)
        case.apb_post(f"go_{tag}")
        case.idle(2)
        if not copies_new:
            case.apb_model_order(f"b0_{tag}")
        case.write(address, new)
        case.apb_post(f"write_{tag}")
        case.wait_ready(0, k + 1)
        active = top.R_ACTIVE_N0 if register == "n0" else None
        if active is not None:
            case.read(ctx_addr(0, active), new if copies_new else old)
        case.read(address, new)
        if register != "n0":
            case.read(ctx_addr(0, top.R_PRIOR_GAIN), top.prior_gain(links[0].n0_int, new & 0xFF))
        case.read(ctx_addr(0, top.R_ARM), 0)
        case.apb_post(f"ready_{k + 1}")

        beats = links[k + 1].beats(0, k + 1)
        case.chan_wait(f"go_{tag}")
        case.chan.append(("G", gap))
        if copies_new:
            case.chan_model_order(f"write_{tag}")
        case.chan_beats(0, k + 1, beats[:1], tlast=False)
        case.chan_post(f"b0_{tag}")
        case.chan_beats(0, k + 1, beats[1:2], tlast=False)
        case.chan_post(f"b1_{tag}")
        case.chan_beats(0, k + 1, beats[2:])
        case.cycles(f"go_{tag}", f"b0_{tag}", gap + 1, gap + 1)
        case.cycles(f"b0_{tag}", f"b1_{tag}", commit_span(gap, effects), commit_span(gap, effects))

    last = len(rounds)
    case.vec_wait(f"ready_{last}")
    prior_vectors(case, 0, last, links[last], 6, prior=prior)
    case.apb_count("REC", case.vector_count())
    case.read_counters()
    return case


def llr_write_commit_copy(name, build=top.DEFAULT):
    return n0_write_commit_copy(name, build, register="llr")


SCENARIOS.update({"llr_write_commit_copy": llr_write_commit_copy,
                  "reduced_llr_write_commit_copy": on_reduced(llr_write_commit_copy)})
SCENARIOS.update({"n0_write_commit_copy": n0_write_commit_copy,
                  "reduced_n0_write_commit_copy": on_reduced(n0_write_commit_copy)})


def hold_expiry_write_error_race(name, build=top.DEFAULT):
    """A write error in the cycle of a hold expiry, and in the cycle after it, wins.

    A head vector first offered in c + 1 expires in c + 11 under a limit of
    10. A first beat that is not tone 0, accepted in c + 10 or c + 11, fails
    in c + 11 or c + 12, before the expired generation would become the
    failed one at the end of c + 12. The write's generation is then the
    failed one, so a vector of it is answered NOCHAN, and a further vector
    of the expired generation is held and expires again, which makes that
    generation the failed one.
    """
    case = Case(name, build)
    bad = Link(case, 1, [QPSK], 10.0, 4)
    limit = 10
    case.write(top.HOLD_LIMIT, limit)
    for ctx, write_gen, gap in ((0, 2, limit - 1), (2, 3, limit)):
        tag = f"ctx{ctx}"
        _, y = bad.draw(3)
        case.vec_wait(f"go_{tag}")
        case.vec_raw(ctx, 0, 1, y[0])
        case.vec_post(f"held_{tag}")
        # the expired generation fails only after the write error has landed
        case.vec.append(("O", f"b0_{tag}"))
        case.vec_raw(ctx, 2, write_gen, y[2], True)
        case.vec_raw(ctx, 1, 1, y[1], True)
        case.vec_post(f"done_{tag}")
        case.cycles(f"go_{tag}", f"held_{tag}", limit + 1, limit + 1)

        case.apb_post(f"go_{tag}")
        case.apb_wait(f"done_{tag}")
        case.apb_count("REC", case.vector_count())
        case.read(ctx_addr(ctx, top.R_STATE), 1 << 6 | 1 << 8, 0x3FF)

        case.chan_wait(f"go_{tag}")
        case.chan.append(("G", gap))
        case.chan_model_order(f"held_{tag}")
        beats = bad.beats(ctx, write_gen, tones=range(1, 4))
        case.chan_beats(ctx, write_gen, beats[:1], tlast=False)
        case.chan_post(f"b0_{tag}")
        case.chan_beats(ctx, write_gen, beats[1:])
        case.cycles(f"go_{tag}", f"b0_{tag}", gap + 1, gap + 1)
    case.read(top.STATUS, top.ST_HOLD | top.ST_CHAN | top.ST_NOCHAN)
    case.read_counters()
    return case


SCENARIOS.update({"hold_expiry_write_error_race": hold_expiry_write_error_race,
                  "reduced_hold_expiry_write_error_race": on_reduced(hold_expiry_write_error_race)})


# ----------------------------------------------------------------------------
# Source rule after a tlast vector accepted ahead of its write
# ----------------------------------------------------------------------------
def source_rule_expiry_before_write(name, prior, build=top.DEFAULT):
    """The write after a generation whose tlast vector expired before that generation was written.

    Context 0 is READY at generation 0 and its packet is closed. The tlast
    vector of generation 1 is held by rule 4 and expires under a limit of
    10, as a HOLD record, or with PRIOR set and no prior beat as a PRIOR
    record. Generation 1 is then armed and written. Its packet is already
    closed, so the write of generation 2 may start as soon as generation 1
    is READY.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 2)
    case.program(0, link, k=1, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.apb_post("ready0")
    case.apb_wait("closed0")
    case.write(top.HOLD_LIMIT, 10)
    case.apb_post("limit_set")
    case.apb_wait("expired1")
    case.write(top.HOLD_LIMIT, 0)
    case.arm(0, 1)
    case.apb_post("armed1")
    case.wait_ready(0, 1)
    case.arm(0, 2)
    case.apb_post("armed2")
    case.wait_ready(0, 2)
    case.apb_post("ready2")

    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.chan_wait("armed1")
    case.chan_write(0, 1, link)
    case.chan_wait("armed2")
    case.chan_write(0, 2, link)

    case.vec_wait("ready0")
    case.vectors(0, 0, link, 1)
    case.vec_post("closed0")
    case.vec_wait("limit_set")
    tones, y = link.draw(1)
    case.vec_raw(0, int(tones[0]), 1, y[0], True, lanes=link.nrx, prior=prior)
    case.vec_post("expired1")
    case.vec_wait("ready2")
    case.vectors(0, 2, link, 3)

    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, top.ST_PRIOR if prior else top.ST_HOLD)
    case.read_counters()
    return case


def source_rule_tlast_before_write(name, build=top.DEFAULT):
    return source_rule_expiry_before_write(name, False, build)


def source_rule_prior_before_write(name, build=top.DEFAULT):
    return source_rule_expiry_before_write(name, True, build)


SCENARIOS.update({"source_rule_tlast_before_write": source_rule_tlast_before_write,
                  "source_rule_prior_before_write": source_rule_prior_before_write})


# ----------------------------------------------------------------------------
# Commits beside a hold expiry, counter wrap and the record count cycle
# ----------------------------------------------------------------------------
def hold_expiry_commit_race(name, build=top.DEFAULT):
    """Commits of the expiring context and of another one around a hold expiry.

    Under a limit of 10 a head vector first offered in c + 1 expires in
    A = c + 11, that is it is admitted as HOLD then, and its generation
    becomes the failed one at the end of A + 1.

    Context 0 is READY and the held vector carries its next generation. The
    first beat of that generation's write is accepted in A - 1 or A, so the
    hold count stops only after it has reached the limit, the expiry still
    falls in A and the commit in A + 2 or A + 3. A vector of the expired
    generation offered in A + 1 is held, because the failed generation is not
    yet set, and is answered NOCHAN in A + 2, also when A + 2 is the commit
    cycle, since ingress sees the commit only from the cycle after it. The
    commit then clears the failed generation, so a vector offered after the
    commit cycle is held through WRITE and detected.

    Context 1 is EMPTY and its head vector expires in A while context 2's
    write commits in A or A + 1. Context 1's generation fails, and context 2
    commits with no failed generation.
    """
    case = Case(name, build)
    limit = 10
    links = {ctx: Link(case, 1, [QPSK], 10.0, 4) for ctx in (0, 2)}
    case.program(0, links[0], k=2, m=0, base=0, arm_gen=0)
    case.program(2, links[2], k=2, m=0, base=16, arm_gen=0)
    case.write(top.HOLD_LIMIT, limit)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, links[0])
    case.chan_write(2, 0, links[2])
    case.wait_ready(0, 0)
    case.wait_ready(2, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    for ctx in (0, 2):
        case.vectors(ctx, 0, links[ctx], 2)
    case.vec_post("settled")
    case.apb_wait("settled")

    # (held context, its generation, writing context, write generation, gap)
    rounds = [(0, 1, 0, 1, limit - 1), (0, 2, 0, 2, limit),
              (1, 0, 2, 1, limit - 3), (1, 1, 2, 2, limit - 2)]
    for held_ctx, held_gen, write_ctx, write_gen, gap in rounds:
        tag = f"ctx{held_ctx}_gen{held_gen}_gap{gap}"
        link = links[write_ctx]
        tones, y = link.draw(3)

        case.apb_count("REC", case.vector_count())
        case.apb_post(f"go_{tag}")
        case.apb_wait(f"done_{tag}")
        case.apb_count("REC", case.vector_count() + 3)
        case.read(ctx_addr(held_ctx, top.R_STATE), None, 0x3FF)
        case.read(ctx_addr(write_ctx, top.R_STATE), top.READY | write_gen << 4, 0x3FF)

        case.vec_wait(f"go_{tag}")
        case.vec_raw(held_ctx, int(tones[0]), held_gen, y[0])
        case.vec_post(f"held_{tag}")
        case.vec_pace(1)
        case.vec_raw(held_ctx, int(tones[1]), held_gen, y[1], held_ctx != write_ctx)
        case.vec_post(f"nochan_{tag}")
        # offered after the commit cycle, and after the commit in the model
        case.vec_gap(3)
        case.vec.append(("O", f"b0_{tag}"))
        case.vec_raw(write_ctx, int(tones[2]), write_gen, y[2], True)
        case.vec_post(f"done_{tag}")
        case.cycles(f"go_{tag}", f"held_{tag}", limit + 1, limit + 1)

        case.chan_wait(f"go_{tag}")
        case.chan.append(("G", gap))
        if held_ctx == write_ctx:
            # the model expires a vector only with no write of its context open
            case.chan_model_order(f"nochan_{tag}")
        beats = link.beats(write_ctx, write_gen)
        case.chan_beats(write_ctx, write_gen, beats[:1], tlast=False, lanes=link.nrx)
        case.chan_post(f"b0_{tag}")
        case.chan_beats(write_ctx, write_gen, beats[1:], lanes=link.nrx)
        case.cycles(f"go_{tag}", f"b0_{tag}", gap + 1, gap + 1)

    # the failed generation of context 1 is the last one that expired
    case.read(ctx_addr(1, top.R_STATE), top.EMPTY | 1 << 6 | 1 << 8, 0x3FF)
    case.read(ctx_addr(0, top.R_STATE), top.READY | 2 << 4, 0x3FF)
    case.read(top.STATUS, top.ST_HOLD | top.ST_NOCHAN)
    case.read_counters()
    return case


def cnt_records_cycle(name, build=top.DEFAULT):
    """The cycle from which CNT_RECORDS reads a record sent in cycle L.

    The host posts ``go`` in cycle c, and a read after D idle cycles has its
    cycle 2 in c + 3 + D. The vector is accepted in c + 1 and, with the sink
    ready and the buffer empty, its record leaves in L = c + 1 + LATENCY.
    The send reaches the registers in L + 1 and is an event of that cycle,
    which the counter takes at the end of L + 2, so a read with cycle 2 in
    L + 2 returns the count before it and one in L + 3 or later the count
    after it. The model counts a record at its admission, so the values
    follow from that rule here.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 8)
    latency = build.latency
    case.program(0, link, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.wait_ready(0, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    case.vectors(0, 0, link, 2)
    case.vec_post("settled")
    case.apb_wait("settled")

    for tag, cycle_two, counted in (("l2", 2, False), ("l3", 3, True), ("l4", 4, True)):
        sent = case.vector_count()
        case.apb_count("REC", sent)
        case.idle(8)
        case.apb_post(f"go_{tag}")
        case.idle(latency + cycle_two - 2)
        spec_read(case, CNT_RECORDS, sent + int(counted))
        case.apb_count("REC", sent + 1)
        case.idle(8)
        spec_read(case, CNT_RECORDS, sent + 1)

        case.vec_wait(f"go_{tag}")
        case.vec_pace(0)
        tones, y = link.draw(1)
        case.vec_raw(0, int(tones[0]), 0, y[0], True)
        case.vec_post(f"sent_{tag}")
        case.cycles(f"go_{tag}", f"sent_{tag}", 1, 1)
    return case


COUNTER_WRAP_START = {CNT_VECTORS: 0xFFFF_FFFD, CNT_RECORDS: 0xFFFF_FFFE}


def cnt_wrap_deposit(name, build=top.DEFAULT):
    """CNT_VECTORS and CNT_RECORDS wrap from 2^32 - 1 to 0.

    The testbench deposits values just below the wrap into both counters
    (config key ``deposit``), with no event in flight. Five vectors then take
    them past 2^32, and every counter wraps modulo 2^32. The model knows no
    deposit, so the counter values are given here.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 8)
    count = 5
    case.program(0, link, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.wait_ready(0, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    case.vectors(0, 0, link, 2)
    case.vec_post("settled")
    case.apb_wait("settled")
    case.apb_count("REC", 2)
    case.idle(8)

    case.deposits = [("deposit", addr, value) for addr, value in COUNTER_WRAP_START.items()]
    case.apb_post("deposit")
    for addr, value in COUNTER_WRAP_START.items():
        spec_read(case, addr, value)
    case.apb_post("deposited")
    case.vec_wait("deposited")
    case.vectors(0, 0, link, count)
    case.apb_count("REC", 2 + count)
    case.idle(8)
    for addr, value in COUNTER_WRAP_START.items():
        spec_read(case, addr, (value + count) & MASK32)
    case.read(ctx_addr(0, top.R_CNT_CTX))
    return case


EXPIRY_COUNTER_CASES = {
    "hold_expiry_commit_race": hold_expiry_commit_race,
    "cnt_records_cycle": cnt_records_cycle,
    "cnt_wrap_deposit": cnt_wrap_deposit,
}
SCENARIOS.update(EXPIRY_COUNTER_CASES)
SCENARIOS.update({"reduced_" + name: on_reduced(scenario) for name, scenario in EXPIRY_COUNTER_CASES.items()})


# ----------------------------------------------------------------------------
# A priori input
# ----------------------------------------------------------------------------
EXT_BIT = 16
CNT_PRIOR = 0x04C


def llr_range(build):
    """Lowest and highest LLR of the build."""
    high = (1 << (build.llr_w - 1)) - 1
    return -high - 1, high


def priors_of(case, sent, kind, magnitude=None):
    """A priori LLRs ``(count, NSS_MAX, 12)`` for the sent natural bits, identity label map.

    ``random`` takes any value, ``true`` favours the sent bit with a random
    magnitude up to ``magnitude``, ``contrary`` opposes it with ``magnitude``
    (the most negative value for a sent 0), ``strongest`` is one of the
    three extremes at random and ``zero`` is zero. Bits that no label uses
    carry random values, which the detector ignores.
    """
    low, high = llr_range(case.build)
    rng = case.rng
    sent = np.asarray(sent, dtype=np.int64)
    magnitude = high if magnitude is None else magnitude
    if kind == "random":
        return rng.integers(low, high + 1, sent.shape)
    if kind == "zero":
        return np.zeros(sent.shape, dtype=np.int64)
    if kind == "strongest":
        return rng.choice([low, -high, high], sent.shape)
    if kind == "true":
        size = rng.integers(1, magnitude + 1, sent.shape)
        return np.where(sent == 1, -size, size)
    if kind == "contrary":
        return np.where(sent == 1, magnitude, np.where(magnitude == high, low, -magnitude))
    raise ValueError(kind)


def prior_vectors(case, ctx, gen_, link, count, prior=True, kind="true", last="end", tones=None,
                  magnitude=None, send=True):
    """``count`` vectors of a link, each with PRIOR set and its beat when ``prior`` holds.

    ``prior`` is True, False or the share of vectors with PRIOR set. The beat
    of the last PRIOR vector of each packet carries tlast. Returns the
    vectors as dicts, written to both streams when ``send`` holds.
    """
    if prior is False:
        case.vectors(ctx, gen_, link, count, last=last, tones=tones)
        return []
    tones, y, sent = link.draw_bits(count, tones)
    llrs = priors_of(case, sent, kind, magnitude)
    flags = np.ones(count, dtype=bool) if prior is True else case.rng.random(count) < prior
    items = []
    for i in range(count):
        if last == "end":
            tlast = i == count - 1
        elif last == "none":
            tlast = False
        else:
            tlast = (i + 1) % last == 0 or i == count - 1
        items.append({"ctx": ctx, "tone": int(tones[i]), "gen": gen_, "y": y[i], "tlast": tlast,
                      "prior": bool(flags[i]), "llrs": llrs[i], "lanes": link.nrx})
    mark_beat_last(items)
    if send:
        send_items(case, items)
    return items


def mark_beat_last(items):
    """tlast on the beat of the last PRIOR vector of each packet of each context."""
    open_prior = {}
    for item in items:
        if item["prior"]:
            item["beat_last"] = False
            open_prior[item["ctx"]] = item
        if item["tlast"] and item["ctx"] in open_prior:
            open_prior.pop(item["ctx"])["beat_last"] = True


def beat_of_item(item):
    """The prior beat of a vector: ``(ctx, tone, gen, llrs, tlast)``."""
    return [item["ctx"], item["tone"], item["gen"], item["llrs"], item.get("beat_last", False)]


def send_items(case, items, beats=None):
    """The vectors of ``items`` and the prior beats, by default one per PRIOR vector in order."""
    for item in items:
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"],
                     prior=item["prior"])
    if beats is None:
        beats = [beat_of_item(item) for item in items if item["prior"]]
    for ctx, tone, gen_, llrs, tlast in beats:
        case.prior_beat(ctx, tone, gen_, llrs, tlast)


def prior_setup(case, specs, hold_limit=0):
    """Contexts written once at consecutive store ranges, all READY before barrier ``ready``.

    ``specs`` holds ``(link, k, m)`` or ``(link, k, m, settings)`` with
    keyword settings of ``Case.program``.
    """
    def program(ctx, spec, base):
        link, k, m, *extra = spec
        case.program(ctx, link, k=k, m=m, base=base, arm_gen=0, **(extra[0] if extra else {}))

    write_ready(case, specs, program, hold_limit)


def write_ready(case, specs, program, hold_limit):
    """Each spec programmed by ``program(ctx, spec, base)`` and written, all READY at ``ready``."""
    base = 0
    for ctx, spec in enumerate(specs):
        program(ctx, spec, base)
        base += spec[0].length
    if hold_limit:
        case.write(top.HOLD_LIMIT, hold_limit)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, (link, *_) in enumerate(specs):
        case.chan_write(ctx, 0, link)
    for ctx in range(len(specs)):
        case.wait_ready(ctx, 0)
    case.apb_post("ready")
    case.vec_wait("ready")


def prior_finish(case, status=None):
    """Every record in, then STATUS when given and the counters, with the latency of every record checked."""
    case.check_latency = True
    case.apb_count("REC", case.vector_count())
    if status is not None:
        case.read(top.STATUS, status)
    case.read_counters()
    return case


# Rate scenarios: every vector or about half of them take a beat, at one slot
# and at two
def prior_rate_case(name, build, share, two_slot, count=10000):
    case = Case(name, build)
    if two_slot:
        shapes = [(4, [QAM16] * 4, 16, 2, 18.0), (2, [QAM64] * 2, 12, 0, 22.0), (1, [QAM256], 9, 0, 26.0),
                  (3, [QAM16] * 3, 10, 1, 18.0)]
    else:
        shapes = [(4, [QAM16] * 4, 8, 2, 18.0), (2, [QAM64, QPSK], 4, 1, 20.0), (1, [QAM256], 2, 0, 26.0),
                  (3, [QPSK] * 3, 6, 0, 10.0)]
    specs = []
    for ctx, (nss, mods, k, m, snr) in enumerate(shapes):
        link = Link(case, nss, mods, snr, min(64, build.tones // len(shapes)))
        specs.append((link, k, m, {"ext": ctx & 1, "llr_scale": 12 + 4 * ctx}))
    prior_setup(case, specs)
    choice = case.rng.integers(0, len(specs), count)
    items = []
    for ctx, (link, *_) in enumerate(specs):
        part = prior_vectors(case, ctx, 0, link, int(np.sum(choice == ctx)), prior=share, last=100, send=False)
        items.append(iter(part))
    send_items(case, [next(items[int(ctx)]) for ctx in choice])
    case.check_latency = True
    case.min_rate = (1, 2) if two_slot and build.k_max > 8 else (1, 1)
    case.orders = 1
    return prior_finish(case, status=0)


def prior_four_ctx_every(name, build=top.DEFAULT):
    return prior_rate_case(name, build, True, False)


def prior_four_ctx_mixed(name, build=top.DEFAULT):
    return prior_rate_case(name, build, 0.5, False)


def prior_two_slot_every(name, build=top.DEFAULT):
    return prior_rate_case(name, build, True, True)


def prior_two_slot_mixed(name, build=top.DEFAULT):
    return prior_rate_case(name, build, 0.5, True)


def prior_random_gaps(name, build=top.DEFAULT):
    """Idle cycles before two prior beats in five, over two contexts and a mixed share of PRIOR vectors."""
    case = Case(name, build)
    links = [Link(case, 2, [QAM16, QPSK], 18.0, 32), Link(case, 1, [QAM64], 22.0, 32)]
    prior_setup(case, [(links[0], 4, 1), (links[1], 2, 0, {"ext": 1})])
    choice = case.rng.integers(0, 2, 1500)
    parts = [iter(prior_vectors(case, ctx, 0, link, int(np.sum(choice == ctx)), prior=0.7, last=40, send=False))
             for ctx, link in enumerate(links)]
    send_items(case, [next(parts[int(ctx)]) for ctx in choice])
    case.prior_gaps = 40
    return prior_finish(case, status=0)


def prior_beat_timing(name, build=top.DEFAULT):
    """Beats ahead of their vectors until the FIFO is full, offered with them, and after them.

    The vector stream starts once the prior stream has posted after its
    fourth beat, so the FIFO is full and the fifth beat waits. Then a beat
    and its vector are offered in the same cycle, and a vector waits 1, 2,
    3, 8 and 40 cycles before its beat is offered.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    prior_setup(case, [(link, 4, 1)])

    # ahead: the FIFO fills before the first vector
    items = prior_vectors(case, 0, 0, link, 12, send=False)
    beats = [beat_of_item(item) for item in items]
    for index, beat in enumerate(beats):
        case.prior_beat(*beat)
        if index == 3:
            case.prior_post("fifo_full")
    case.vec_wait("fifo_full")
    send_items(case, items, beats=[])
    case.vec_post("ahead_done")

    # with: vector and beat offered together
    case.apb_wait("ahead_done")
    case.apb_count("REC", case.vector_count())
    case.apb_post("together")
    for k in range(4):
        items = prior_vectors(case, 0, 0, link, 1, send=False)
        case.vec_wait(f"together_{k}" if k else "together")
        case.prior_wait(f"together_{k}" if k else "together")
        send_items(case, items)
        case.vec_post(f"together_{k + 1}")

    # after: each vector offered first, its beat some cycles later
    for gap in (1, 2, 3, 8, 40):
        items = prior_vectors(case, 0, 0, link, 1, send=False)
        case.vec_post(f"offer_{gap}")
        send_items(case, items, beats=[])
        case.prior_wait(f"offer_{gap}")
        case.prior_gap(gap)
        case.prior_beat(*beat_of_item(items[0]))
    return prior_finish(case, status=0)


def check_prior_records(case, positions, drops=None, until=None):
    """Check the model's PRIOR records against the positions that the pairing rules give.

    ``positions`` are indices into the vectors of the case's one phase,
    each one a vector that section 5.4 of the Interface Specification
    answers PRIOR, so a model that pairs the streams otherwise cannot write
    the case. ``drops``, when given, maps the index of a vector with PRIOR
    set to the late beats dropped after it and before the next such vector
    meets a beat, and no other vector may have any. ``until``, when given,
    limits both checks to the vectors before that index, for traffic whose
    later outcome section 5.4 leaves open. Returns the model's records.
    """
    records, _, model = top.run(case.apb, case.chan, case.vec, case.build, case.prior)
    until = len(records) if until is None else until
    seen = [index for index, record in enumerate(records[:until]) if record.status == top.PRIOR]
    if seen != sorted(positions):
        raise top.CaseError(f"PRIOR records of vectors {seen}, the pairing rules give {sorted(positions)}")
    if drops is not None:
        dropped = {index: count for index, (_, count) in enumerate(model.pairing[:until]) if count}
        wanted = {index: count for index, count in drops.items() if count}
        if dropped != wanted:
            raise top.CaseError(f"late beats dropped after vectors {dropped}, the pairing rules give {wanted}")
    return records


def expect_prior_records(case, positions, drops=None):
    """``check_prior_records``, then CNT_PRIOR read against the count once every record is in."""
    check_prior_records(case, positions, drops)
    case.read(CNT_PRIOR, len(positions))
    return case


def mismatch_round(case, link, ctx, gen_, other, other_link, field, position, first_tone):
    """A packet of six PRIOR vectors whose beat ``position`` is replaced by one that differs in ``field``.

    A vector of context ``other`` with PRIOR clear follows the vector that
    meets the wrong beat, and one of ``other`` with PRIOR set follows the
    packet, its beat behind the packet's. The packet takes tones
    ``first_tone`` onwards, and a wrong tone lies eight above the right
    one, so the wrong beat matches none of the vectors that meet it.
    Returns the indices of the two vectors that the wrong beat answers
    PRIOR. The second one's own beat is dropped as late behind it.
    """
    start = case.vector_count()
    tones = (first_tone + np.arange(6)) % link.length
    items = prior_vectors(case, ctx, gen_, link, 6, tones=tones, send=False)
    extra = prior_vectors(case, other, 0, other_link, 2, tones=np.array([0, 1]), send=False)
    extra[0]["prior"] = False
    extra[1]["tlast"] = False
    extra[1]["beat_last"] = False
    beats = [beat_of_item(item) for item in items]
    bad = beats[position]
    if field == "ctx":
        bad[0] = other
    elif field == "tone":
        bad[1] = (bad[1] + 8) % link.length
    else:
        bad[2] = (bad[2] + 1) & 3
    order = items[: position + 1] + [extra[0]] + items[position + 1 :] + [extra[1]]
    send_items(case, order, beats + [beat_of_item(extra[1])])
    case.vec_post(f"done_{field}{position}")
    second = position + 2 if position < len(items) - 1 else len(order) - 1
    return [start + position, start + second]


def prior_tuser_mismatch(name, build=top.DEFAULT):
    """A beat differing in context, tone or generation in place of a vector's own.

    The vector that meets the wrong beat gets a PRIOR record and leaves the
    beat refused at the head. The next vector with PRIOR set consumes it
    with a second PRIOR record, and its own beat is then dropped as late,
    so the vectors after it take their own beats. A vector of another
    context with PRIOR clear between the two is detected as usual. In the
    last round the wrong beat replaces the packet's tlast beat, and the
    vector that consumes it belongs to the other context.
    """
    case = Case(name, build)
    links = [Link(case, 2, [QAM16, QPSK], 18.0, 16), Link(case, 1, [QAM64], 22.0, 16)]
    prior_setup(case, [(links[0], 4, 1), (links[1], 2, 0, {"ext": 1})])
    expected = []
    drops = {}
    for index, (field, position) in enumerate((("ctx", 2), ("tone", 1), ("gen", 3), ("tone", 5))):
        pair = mismatch_round(case, links[0], 0, 0, 1, links[1], field, position, 4 * index)
        expected += pair
        drops[pair[1]] = 1
        prior_vectors(case, 0, 0, links[0], 4, last=2)
    return expect_prior_records(prior_finish(case, status=top.ST_PRIOR), expected, drops)


def prior_repeated_beat(name, build=top.DEFAULT):
    """A beat sent twice in mid-packet.

    The copy repeats the beat accepted before it, so the vector after the
    repeated beat's own consumes it with the only PRIOR record and joins
    the late list. Its own beat then reaches the head as a late beat and is
    dropped, and every later vector takes its own beat.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    prior_setup(case, [(link, 4, 1)])
    items = prior_vectors(case, 0, 0, link, 6, tones=np.arange(6), send=False)
    beats = [beat_of_item(item) for item in items]
    send_items(case, items, beats[:2] + [beats[1]] + beats[2:])
    prior_vectors(case, 0, 0, link, 8, tones=6 + np.arange(8), last=4)
    return expect_prior_records(prior_finish(case, status=top.ST_PRIOR), [2], {2: 1})


def prior_lost_beat_mid(name, build=top.DEFAULT):
    """A beat lost in mid-packet.

    Its vector meets the next vector's beat, gets a PRIOR record and leaves
    the beat refused at the head. The next vector takes that beat as its
    own and joins the late list, in which the first vector's entry turns
    weak. The vector after it empties the list with its own beat, so no
    beat is dropped.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    prior_setup(case, [(link, 4, 1)])
    items = prior_vectors(case, 0, 0, link, 6, tones=np.arange(6), send=False)
    beats = [beat_of_item(item) for item in items]
    send_items(case, items, beats[:2] + beats[3:])
    prior_vectors(case, 0, 0, link, 8, tones=6 + np.arange(8), last=4)
    return expect_prior_records(prior_finish(case, status=top.ST_PRIOR), [2], {})


def prior_lost_beat_end(name, build=top.DEFAULT):
    """The last beat of a pass lost, with the hold limit set.

    The tlast vector waits for a beat and expires without one after the
    hold limit: a PRIOR record, no beat taken, the vector on the late list
    and the generation not failed. The first vector of the next pass of the
    same generation has another tone, so it consumes its own beat, which
    empties the late list, and the whole pass is detected.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    prior_setup(case, [(link, 4, 1)], hold_limit=64)
    items = prior_vectors(case, 0, 0, link, 6, tones=np.arange(6), send=False)
    beats = [beat_of_item(item) for item in items]
    send_items(case, items, beats[:5])
    case.poll(CNT_PRIOR, 1, MASK32)
    case.read(ctx_addr(0, top.R_STATE), top.READY, 0x3FF)
    case.read(top.STATUS, top.ST_PRIOR)
    case.apb_post("expired")
    case.vec_wait("expired")
    case.prior_wait("expired")
    prior_vectors(case, 0, 0, link, 12, tones=(6 + np.arange(12)) % link.length, last=6)
    return expect_prior_records(prior_finish(case, status=top.ST_PRIOR), [5], {})


# Packets of four PRIOR vectors on one context, offered one a cycle, with
# the prior stream ahead of them
TONE_RUN_PACKETS = 40
TONE_RUN_HOLD_LIMIT = 500


def one_slot_run(case, items, beats, drops=0):
    """The vectors of ``items`` back to back, then ``beats`` on the prior stream.

    Every vector takes one slot, so the span from the first acceptance to
    the last is one cycle per vector, plus one for each of the ``drops``
    late beats that reach the head with a vector waiting behind them.
    """
    for index, item in enumerate(items):
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"],
                     prior=item["prior"])
        if index == 0:
            case.vec_post("run_first")
    case.vec_post("run_last")
    for beat in beats:
        case.prior_beat(*beat)
    span = len(items) - 1 + drops
    case.cycles("run_first", "run_last", span, span)


def tone_run_case(name, build, packets, hold_limit, beats_of, drops=0, clear=()):
    """Context 0 at NSS 1, QPSK, K 1 and M 0 over 32 tones, packet p on tones 4(p mod 8) to 4(p mod 8) + 3.

    Every vector sets PRIOR except those indexed in ``clear``. ``beats_of``
    gives the prior stream from a beat for every vector in order, those of
    ``clear`` included, and ``drops`` is as in ``one_slot_run``.
    """
    case = Case(name, build)
    link = Link(case, 1, [QPSK], 10.0, 32)
    prior_setup(case, [(link, 1, 0)], hold_limit=hold_limit)
    tones = np.array([4 * (packet % 8) + i for packet in range(packets) for i in range(4)])
    items = prior_vectors(case, 0, 0, link, len(tones), tones=tones, last=4, send=False)
    for index in clear:
        items[index]["prior"] = False
    mark_beat_last(items)
    one_slot_run(case, items, beats_of([beat_of_item(item) for item in items]), drops)
    return prior_finish(case, status=top.ST_PRIOR)


def prior_lost_tlast_beat(name, build=top.DEFAULT):
    """The beat of the last vector of the first packet, which carries prior_tlast, never sent.

    Every one of the 160 vectors sets PRIOR and HOLD_LIMIT is 500. The
    vector of tone 3 meets the beat of tone 4, which opens the next packet,
    gets the only PRIOR record and leaves the beat refused. The vector of
    tone 4 consumes it, and every later vector takes its own beat without a
    bubble, since prior_tlast takes no part in the pairing.
    """
    case = tone_run_case(name, build, TONE_RUN_PACKETS, TONE_RUN_HOLD_LIMIT, lambda beats: beats[:3] + beats[4:])
    return expect_prior_records(case, [3], {})


def prior_repeated_tlast_beat(name, build=top.DEFAULT):
    """As prior_lost_tlast_beat, with the beat of tone 3 sent twice instead.

    Tone 3 consumes its beat. The copy repeats it, so the vector of tone 4
    consumes the copy with the only PRIOR record. The beat of tone 4 then
    reaches the head as a late beat and is dropped, and the vector of tone
    5 waits a cycle for the drop before it takes its own beat.
    """
    case = tone_run_case(name, build, TONE_RUN_PACKETS, TONE_RUN_HOLD_LIMIT,
                         lambda beats: beats[:4] + [beats[3]] + beats[4:], drops=1)
    return expect_prior_records(case, [4], {4: 1})


def prior_lost_beat_no_hold(name, build=top.DEFAULT):
    """As prior_lost_tlast_beat over 12 packets, with HOLD_LIMIT at its reset value of 0.

    No vector can expire, so a vector that waited for a beat never sent
    would stop the vector stream for good. Every vector must be answered,
    the vector of tone 3 alone with a PRIOR record.
    """
    case = tone_run_case(name, build, 12, 0, lambda beats: beats[:3] + beats[4:])
    return expect_prior_records(case, [3], {})


# Two contexts interleaved on the prior stream: the seed of the interleave
# and the index of the lost beat
INTERLEAVE_SEED = "prior_interleave_peony"
INTERLEAVE_VECTORS = 240
INTERLEAVE_LOST = 8


def tlast_span_crosses(items, lost):
    """Whether the beats from the one after ``lost`` to the next with prior_tlast hold one of another context."""
    own = items[lost]["ctx"]
    for item in items[lost + 1 :]:
        if item["ctx"] != own:
            return True
        if item["beat_last"]:
            return False
    return False


def prior_interleaved_lost_beat(name, build=top.DEFAULT):
    """Two contexts interleaved vector by vector, with the ninth beat lost in mid-packet.

    Contexts 0 and 1 have 4 tones each and send 240 PRIOR vectors each,
    context 0 in packets of four and context 1 in packets of three, under a
    HOLD_LIMIT of 500. The order of the contexts is drawn from
    INTERLEAVE_SEED, and the beats follow it with prior_tlast on the last
    beat of each packet. The ninth vector meets the tenth beat and gets the
    only PRIOR record, the tenth vector takes that beat, and the vectors are
    accepted one a cycle throughout.

    The seed was chosen for its pattern: a beat of the other context lies
    between the lost beat and the next beat with prior_tlast. A pairing
    that dropped beats up to a prior_tlast would take that beat too and
    answer vectors of the other context PRIOR. The case fails to write
    unless its seed gives such a pattern.
    """
    case = Case(name, build)
    links = [Link(case, 2, [QAM16, QPSK], 18.0, 4), Link(case, 1, [QAM64], 22.0, 4)]
    prior_setup(case, [(links[0], 4, 1), (links[1], 2, 0, {"ext": 1})], hold_limit=TONE_RUN_HOLD_LIMIT)
    tones = np.arange(INTERLEAVE_VECTORS) % 4
    parts = [prior_vectors(case, ctx, 0, link, INTERLEAVE_VECTORS, tones=tones, last=4 - ctx, send=False)
             for ctx, link in enumerate(links)]
    order = np.random.default_rng(gen.seed_of(INTERLEAVE_SEED)).permutation(np.repeat([0, 1], INTERLEAVE_VECTORS))
    cursors = [iter(part) for part in parts]
    items = [next(cursors[int(ctx)]) for ctx in order]
    lost = items[INTERLEAVE_LOST]
    packet = 4 - lost["ctx"]
    position = sum(1 for item in items[:INTERLEAVE_LOST] if item["ctx"] == lost["ctx"]) % packet
    if position in (0, packet - 1) or not tlast_span_crosses(items, INTERLEAVE_LOST):
        raise top.CaseError(f"seed {INTERLEAVE_SEED} does not lose a mid-packet beat ahead of another context's")
    one_slot_run(case, items, [beat_of_item(item) for index, item in enumerate(items) if index != INTERLEAVE_LOST])
    return expect_prior_records(prior_finish(case, status=top.ST_PRIOR), [INTERLEAVE_LOST], {})


def prior_two_extra_beats(name, build=top.DEFAULT):
    """As prior_lost_tlast_beat, with PRIOR clear on the vectors of tones 4 and 5 and a beat sent for each.

    The two beats belong to no vector. The vector of tone 6 refuses the
    first, the vector of tone 7 consumes it, the vector of tone 8 refuses
    the second and the vector of tone 9 consumes it, so these four get the
    only PRIOR records and fill the late list. The beats of tones 6 to 9
    then reach the head as late beats, each removing its entry, and the
    vector of tone 10 waits for the four drops before it takes its own
    beat. A late list of fewer than four entries would have lost the entry
    of tone 6 and answered later vectors PRIOR.
    """
    case = tone_run_case(name, build, TONE_RUN_PACKETS, TONE_RUN_HOLD_LIMIT, lambda beats: beats, drops=4,
                         clear=(4, 5))
    return expect_prior_records(case, [6, 7, 8, 9], {9: 4})


# Run of vectors in which one beat carries the next vector's tag, and the
# index of that beat
WRONG_TAG_VECTORS = 24
WRONG_TAG_AT = 2


def prior_wrong_tag_next(name, build=top.DEFAULT):
    """The beat of the third vector sent with the tag of the fourth.

    Context 0 (NSS 2, 16-QAM, K 4, M 1, 16 tones) takes 24 PRIOR vectors
    on tones 0 to 15 and 0 to 7 in packets of four, one a cycle with the
    beats ahead and HOLD_LIMIT 500. The third vector refuses the wrong
    beat and gets the only PRIOR record. The fourth vector matches the
    refused beat and consumes it, so its record is OK and carries the
    third vector's a priori LLRs, and it joins the late list because its
    own beat may still follow, while the third vector's entry turns weak.
    Its own beat then reaches the head as late and is dropped with both
    entries, and the fifth vector waits one cycle for the drop before it
    takes its own beat. The case fails to write unless the fourth vector's
    LLRs differ from those that its own beat would give.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    prior_setup(case, [(link, 4, 1)], hold_limit=TONE_RUN_HOLD_LIMIT)
    tones = np.arange(WRONG_TAG_VECTORS) % link.length
    items = prior_vectors(case, 0, 0, link, WRONG_TAG_VECTORS, tones=tones, last=4, send=False)
    beats = [beat_of_item(item) for item in items]
    at, after = WRONG_TAG_AT, WRONG_TAG_AT + 1
    wrong = beats[after][:3] + beats[at][3:]
    one_slot_run(case, items, beats[:at] + [wrong] + beats[after:], drops=1)
    case = prior_finish(case, status=top.ST_PRIOR)
    records = check_prior_records(case, [at], {after: 1})
    check_llrs_shown(case, records, at, after, items[after]["llrs"])
    case.read(CNT_PRIOR, 1)
    return case


def check_llrs_shown(case, records, beat, vector, own):
    """The record of ``vector``, detected with the beat sent ``beat``-th, differs from one with the LLRs ``own``.

    The model runs the case again with ``own`` in that beat, so the RTL's
    record shows which beat the vector took.
    """
    stream = list(case.prior)
    index = [i for i, op in enumerate(stream) if op[0] == "T"][beat]
    stream[index] = stream[index][:3] + (top.prior_word(own, case.build),)
    own_records, _, _ = top.run(case.apb, case.chan, case.vec, case.build, stream)
    if records[vector].status != top.OK or np.array_equal(records[vector].llr, own_records[vector].llr):
        raise top.CaseError(f"the record of vector {vector} does not show the LLRs of the beat it consumed")


# Vectors that expire while the prior source stalls, their hold limit and
# the vectors that follow their late beats
STALL_EXPIRIES = 6
STALL_HOLD_LIMIT = 24
STALL_LATER = 12


def prior_stall_owed_beats(name, build=top.DEFAULT):
    """Six PRIOR vectors expire while the prior source stalls, and their beats follow late.

    Context 0 (NSS 2, 16-QAM, K 4, M 1, 16 tones) has HOLD_LIMIT 24, and
    the prior source sends nothing until the host has counted six PRIOR
    records. The vectors of tones 0 to 5 therefore expire without a beat
    and join the late list in turn, and those of tones 4 and 5 push out
    the entries of tones 0 and 1 and raise the owed count to 2. The host
    then reads the context READY with no failed generation, writes
    HOLD_LIMIT 0 and releases both sources. The prior source sends the six
    beats in order, then those of the twelve vectors that follow. The
    beats of tones 0 and 1 equal no entry and each lower the owed count,
    and those of tones 2 to 5 each remove their own entry, so all six are
    dropped, and the later vectors take their own beats with status OK.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    prior_setup(case, [(link, 4, 1)], hold_limit=STALL_HOLD_LIMIT)
    count = STALL_EXPIRIES + STALL_LATER
    items = prior_vectors(case, 0, 0, link, count, tones=np.arange(count) % link.length, last=6, send=False)
    beats = [beat_of_item(item) for item in items]

    # expiries with the prior source stalled
    send_items(case, items[:STALL_EXPIRIES], beats=[])
    case.poll(CNT_PRIOR, STALL_EXPIRIES, MASK32)
    case.read(ctx_addr(0, top.R_STATE), top.READY, 0x3FF)
    case.read(top.STATUS, top.ST_PRIOR)
    case.write(top.HOLD_LIMIT, 0)
    case.apb_post("expired")

    # late beats, then the beats of the later vectors, which wait for them
    case.prior_wait("expired")
    case.vec_wait("expired")
    send_items(case, items[STALL_EXPIRIES:], beats)
    case = prior_finish(case, status=top.ST_PRIOR)
    return expect_prior_records(case, list(range(STALL_EXPIRIES)), {STALL_EXPIRIES - 1: STALL_EXPIRIES})


# Runs of 80 vectors at NSS 1, QPSK, K 1 and M 0, one a cycle with the beats
# ahead, in which one fault must cost at most two PRIOR records
RECOVERY_VECTORS = 80


def recovery_setup(case, lengths, bases=None, k=1):
    """Contexts of ``lengths`` tones at NSS 1, QPSK, K ``k`` and M 0, READY at generation 0, HOLD_LIMIT 500.

    The store ranges follow one another unless ``bases`` gives them. At K
    1 a record does not depend on the priors, and at K 4 every leaf is
    kept, so the record shows the LLRs of the beat that the vector took.
    """
    links = [Link(case, 1, [QPSK], 10.0, length) for length in lengths]

    def program(ctx, spec, base):
        case.program(ctx, spec[0], k=k, m=0, base=base if bases is None else bases[ctx], arm_gen=0)

    write_ready(case, [(link,) for link in links], program, TONE_RUN_HOLD_LIMIT)
    return links


def recovery_run(case, items, beats, answered, drops, borrowed=None):
    """``items`` back to back with ``beats`` ahead, the pairing checked against section 5.4.

    ``answered`` and the keys of ``drops`` and ``borrowed`` number the
    vectors with PRIOR set from 0. The numbers in ``answered`` get PRIOR
    records, ``drops`` gives the late beats dropped behind a vector, and
    every other vector with PRIOR set must be detected with the a priori
    LLRs of its own beat, or with those that ``borrowed`` gives it, which
    must differ from its own. A drop costs a cycle of the run unless a
    vector with PRIOR clear is accepted in that cycle.
    """
    borrowed = borrowed or {}
    takers = [index for index, item in enumerate(items) if item["prior"]]
    waits = 0
    for number, count in drops.items():
        index = takers[number]
        clear = (takers[number + 1] if number + 1 < len(takers) else len(items)) - index - 1
        waits += max(0, count - clear)
    one_slot_run(case, items, beats, waits)
    return check_recovery(prior_finish(case, status=top.ST_PRIOR), items, answered, drops, borrowed)


def check_recovery(case, items, answered, drops, borrowed=None):
    """The PRIOR records and late drops of ``recovery_run``, and the LLRs every other vector with PRIOR set takes."""
    takers = [index for index, item in enumerate(items) if item["prior"]]
    records = check_prior_records(case, [takers[number] for number in answered],
                                  {takers[number]: count for number, count in drops.items()})
    detected = [number for number in range(len(takers)) if number not in answered]
    check_beats_taken(case, items, records, detected, borrowed)
    case.read(CNT_PRIOR, len(answered))
    return case


def check_beats_taken(case, items, records, numbers, borrowed=None):
    """Vectors ``numbers`` with PRIOR set, numbered from 0, detected with their own beat or that of ``borrowed``."""
    borrowed = borrowed or {}
    takers = [index for index, item in enumerate(items) if item["prior"]]

    def word_llrs(llrs):
        return top.prior_llrs(top.prior_word(llrs, case.build), case.build)

    for number in numbers:
        index = takers[number]
        own = word_llrs(items[index]["llrs"])
        want = word_llrs(borrowed[number]) if number in borrowed else own
        if number in borrowed and np.array_equal(want, own):
            raise top.CaseError(f"the beat that vector {number} takes carries its own LLRs")
        record = records[index]
        if record.status != top.OK or record.prior is None or not np.array_equal(record.prior, want):
            taken = "the beat it is given" if number in borrowed else "its own beat"
            raise top.CaseError(f"vector {number} with PRIOR set is not detected with {taken}")


def repeated_beats(items, number):
    """The beats of the vectors of ``items`` with PRIOR set, that of vector ``number`` sent twice."""
    beats = [beat_of_item(item) for item in items if item["prior"]]
    return beats[: number + 1] + [list(beats[number])] + beats[number + 1 :]


def prior_repeat_two_tones(name, build=top.DEFAULT):
    """One context of two tones in turn, the beat of the eighth vector (tone 1) sent twice.

    Context 0 has LENGTH 2, and its 80 vectors with PRIOR set take tones 0
    and 1 in turn, with vec_tlast on tone 1. The copy repeats the beat
    ahead of it, so the ninth vector (tone 0) consumes it with the only
    PRIOR record and joins the late list, and its own beat is dropped as
    late. Every other vector is detected with its own beat. A pairing that
    refused the copy would leave every vector from the eleventh on with the
    beat of the vector two before it, and status OK.
    """
    case = Case(name, build)
    (link,) = recovery_setup(case, [2])
    tones = np.arange(RECOVERY_VECTORS) % 2
    items = prior_vectors(case, 0, 0, link, RECOVERY_VECTORS, tones=tones, last=2, send=False)
    return recovery_run(case, items, repeated_beats(items, 7), [8], {8: 1})


def prior_repeat_two_contexts(name, build=top.DEFAULT):
    """Two contexts in turn on tone 5, the beat of the eighth vector (context 1) sent twice.

    Contexts 0 and 1 have LENGTH 8 at BASE 0 and 16, and the 80 vectors
    with PRIOR set alternate between them from context 0, each on tone 5
    with vec_tlast. The ninth vector (context 0) consumes the copy with the
    only PRIOR record, and its own beat is dropped as late.
    """
    case = Case(name, build)
    links = recovery_setup(case, [8, 8], bases=[0, 16])
    half = RECOVERY_VECTORS // 2
    parts = [prior_vectors(case, ctx, 0, link, half, tones=np.full(half, 5), last=1, send=False)
             for ctx, link in enumerate(links)]
    items = [item for pair in zip(*parts) for item in pair]
    return recovery_run(case, items, repeated_beats(items, 7), [8], {8: 1})


def prior_repeat_half_prior(name, build=top.DEFAULT):
    """PRIOR set on tones 0 and 2 of packets on tones 0 to 3, the beat of the eighth PRIOR vector sent twice.

    Context 0 has LENGTH 4, and 20 packets of four vectors take tones 0 to
    3 with vec_tlast on tone 3. The repeated beat is that of tone 2 in the
    fourth packet. The ninth vector with PRIOR set (tone 0) consumes the
    copy with the only PRIOR record, and its own beat is dropped while the
    vector of tone 1 behind it, with PRIOR clear, is accepted, so the drop
    costs no cycle.
    """
    case = Case(name, build)
    (link,) = recovery_setup(case, [4])
    tones = np.arange(RECOVERY_VECTORS) % 4
    items = prior_vectors(case, 0, 0, link, RECOVERY_VECTORS, tones=tones, last=4, send=False)
    for item in items:
        item["prior"] = item["tone"] in (0, 2)
    mark_beat_last(items)
    return recovery_run(case, items, repeated_beats(items, 7), [8], {8: 1})


def prior_repeat_two_orders(name, build=top.DEFAULT):
    """Packets on tones 0, 1, 2, 3 and 1, 3, 0, 2 in turn, the beat of the seventh vector sent twice.

    Context 0 has LENGTH 4, and its 80 vectors with PRIOR set come in
    packets of four with vec_tlast on the fourth. The repeated beat is that
    of tone 0 in the second packet. The eighth vector (tone 2) consumes the
    copy with the only PRIOR record, and its own beat is dropped as late. A
    pairing that refused the copy would fall further behind with every
    refusal and answer almost every later vector PRIOR.
    """
    case = Case(name, build)
    (link,) = recovery_setup(case, [4])
    orders = ([0, 1, 2, 3], [1, 3, 0, 2])
    tones = np.array([tone for packet in range(RECOVERY_VECTORS // 4) for tone in orders[packet % 2]])
    items = prior_vectors(case, 0, 0, link, RECOVERY_VECTORS, tones=tones, last=4, send=False)
    return recovery_run(case, items, repeated_beats(items, 6), [7], {7: 1})


def prior_extra_beat_clear_vector(name, build=top.DEFAULT):
    """A vector of tone 1 with PRIOR clear between the first two packets, and a beat sent for it.

    Context 0 has LENGTH 3, and 79 vectors with PRIOR set come in packets
    on tones 0, 1 and 2 with vec_tlast on tone 2 and on the last vector.
    The vector with PRIOR clear is a packet of its own, and its beat goes
    between the beats of vectors 2 and 3 (numbered among those with PRIOR
    set). Vector 3 refuses that beat with a PRIOR record, and vector 4
    consumes it with status OK and its LLRs, which leaves vector 3 on the
    late list as a weak entry. The beat of vector 3 then equals that entry,
    so vector 5 consumes it with the second PRIOR record, the beats of
    vectors 4 and 5 are dropped as late, and vector 6 on take their own
    beats. A pairing without weak entries would leave every vector from 6
    on with the beat of the vector three before it.
    """
    case = Case(name, build)
    (link,) = recovery_setup(case, [3])
    count = RECOVERY_VECTORS - 1
    items = prior_vectors(case, 0, 0, link, count, tones=np.arange(count) % 3, last=3, send=False)
    (extra,) = prior_vectors(case, 0, 0, link, 1, tones=np.array([1]), send=False)
    extra["prior"] = False
    beats = [beat_of_item(item) for item in items]
    extra_beat = beat_of_item(extra)
    order = items[:3] + [extra] + items[3:]
    return recovery_run(case, order, beats[:3] + [extra_beat] + beats[3:], [3, 5], {5: 2},
                        borrowed={4: extra["llrs"]})


# The vector of the two-tone run that expires without a beat after a lost one
LOST_THEN_EXPIRY_LOST = 5
LOST_THEN_EXPIRY_STALL = 20


def lost_beat_then_expiries(name, build, expiries):
    """Two tones in turn, the beat of vector 5 lost, and vectors 20 on expiring without beats."""
    case = Case(name, build)
    (link,) = recovery_setup(case, [2])
    tones = np.arange(RECOVERY_VECTORS) % 2
    items = prior_vectors(case, 0, 0, link, RECOVERY_VECTORS, tones=tones, last=2, send=False)
    beats = [beat_of_item(item) for item in items]
    lost, stall = LOST_THEN_EXPIRY_LOST, LOST_THEN_EXPIRY_STALL
    expired = list(range(stall, stall + expiries))

    # the expiries with the prior source idle, then the late beats and the rest
    send_items(case, items[: stall + expiries], beats[:lost] + beats[lost + 1 : stall])
    case.poll(CNT_PRIOR, 1 + expiries, MASK32)
    case.apb_post("expired")
    case.vec_wait("expired")
    case.prior_wait("expired")
    send_items(case, items[stall + expiries :], beats[stall:])
    return check_recovery(prior_finish(case, status=top.ST_PRIOR), items, [lost] + expired,
                          {expired[-1]: expiries})


def prior_lost_beat_then_expiry(name, build=top.DEFAULT):
    """Two tones in turn, the beat of vector 5 lost, and later vector 20 expiring alone without a beat.

    Context 0 has LENGTH 2 and its 80 vectors with PRIOR set take tones 0
    and 1 in turn, with vec_tlast on tone 1. Vector 5 refuses the beat of
    vector 6 with a PRIOR record and vector 6 consumes it, and in this
    traffic every later vector consumes its own beat, which equals the
    oldest weak entry, so the list keeps two weak entries. The prior source
    then idles before the beat of vector 20 until that vector expires under
    HOLD_LIMIT 500 and joins as a firm entry. Its beat, sent after the
    expiry, equals that entry and is dropped with every older entry, so
    vectors 21 on take their own beats and vectors 5 and 20 get the only
    PRIOR records.
    """
    return lost_beat_then_expiries(name, build, 1)


def prior_lost_beat_then_expiries(name, build=top.DEFAULT):
    """As prior_lost_beat_then_expiry with vectors 20, 21 and 22 expiring without beats.

    The third expiry finds the list full with the weak entry of vector 18
    oldest and pushes it out, which owes no beat. The beats of vectors 20
    to 22 are then dropped as late, each removing its firm entry and every
    older one, and vectors 5 and 20 to 22 get the only PRIOR records. A
    pairing that owed a beat for the weak entry would drop the beat of
    vector 20 on the count instead.
    """
    return lost_beat_then_expiries(name, build, 3)


# Context 0 on 3 tones, in packets of three whose tone order turns, and the
# vector whose beat is lost first
THREE_TONE_VECTORS = 81
THREE_TONE_ORDERS = ([0, 1, 2], [1, 2, 0], [2, 0, 1])
THREE_TONE_LOST = 4
# K at which a record shows the LLRs of the beat that its vector took
THREE_TONE_SHOWN_K = 4


def three_tone_traffic(case, k=1):
    """81 vectors with PRIOR set and random priors in packets on tones 0 1 2, 1 2 0 and 2 0 1 by turns.

    Context 0 has LENGTH 3, vec_tlast closes each packet, and the other
    settings are those of ``recovery_setup``. Returns the vectors and one
    beat per vector, in order.
    """
    (link,) = recovery_setup(case, [3], k=k)
    packets = THREE_TONE_VECTORS // 3
    tones = np.array([tone for packet in range(packets) for tone in THREE_TONE_ORDERS[packet % 3]])
    items = prior_vectors(case, 0, 0, link, THREE_TONE_VECTORS, kind="random", tones=tones, last=3, send=False)
    return items, [beat_of_item(item) for item in items]


def faulty_stream(beats, lost=(), replaced=None):
    """``beats`` less the numbers in ``lost``, with ``replaced`` mapping a number to the beat sent in its place.

    No beat may repeat the one sent before it, because section 5.4 takes a
    lost beat between two equal beats for a repeated one.
    """
    replaced = replaced or {}
    stream = [replaced.get(number, beat) for number, beat in enumerate(beats) if number not in lost]
    for before, beat in zip(stream, stream[1:]):
        if list(beat[:3]) == list(before[:3]) and np.array_equal(beat[3], before[3]):
            raise top.CaseError("a beat of the faulty stream repeats the one before it")
    return stream


def prior_lost_beats_four_apart(name, build=top.DEFAULT):
    """Three tones in turning order, the beats of vectors 4 and 8 never sent.

    Vectors 4 to 7 carry tones 2 and 0 by turns and 8 and 9 tones 1 and 0.
    Vector 4 refuses the beat of 5, which 5 consumes, and 6 and 7 consume
    their own beats, each equal to the oldest weak entry of the late list.
    Vector 8 refuses the beat of 9, which equals only a weak entry that is
    not the oldest, and 9 consumes it. Vectors 4 and 8 get the only PRIOR
    records, no beat is dropped, and every other vector takes its own beat.
    A pairing that lists 6 and 7 as firm entries drops the beat of 9 as
    late and detects 8 with the beat of 10. At K 1 no record shows the
    priors, so the beat that a vector with status OK takes is checked in
    the model alone here, and in the records of
    prior_lost_beats_four_apart_k4.
    """
    return lost_beats_case(name, build, 4, 1)


def prior_lost_beats_four_apart_k4(name, build=top.DEFAULT):
    """As prior_lost_beats_four_apart at K 4, so each record shows the LLRs of the beat taken."""
    return lost_beats_case(name, build, 4, THREE_TONE_SHOWN_K)


def lost_beats_case(name, build, apart, k):
    """The three-tone traffic at K ``k`` with the beats of vector 4 and of the vector ``apart`` after it lost."""
    case = Case(name, build)
    items, beats = three_tone_traffic(case, k)
    lost = (THREE_TONE_LOST, THREE_TONE_LOST + apart)
    return recovery_run(case, items, faulty_stream(beats, lost), list(lost), {})


def prior_lost_beats_eight_apart(name, build=top.DEFAULT):
    """As prior_lost_beats_four_apart_k4 with the beats of vectors 4 and 12 never sent.

    Vector 8 consumes its own beat, which is not the oldest weak entry, so
    the list empties before vector 12 refuses the beat of 13 as after a
    single lost beat. Vectors 4 and 12 get the only PRIOR records, no beat
    is dropped, and every other vector takes its own beat.
    """
    return lost_beats_case(name, build, 8, THREE_TONE_SHOWN_K)


def prior_lost_beat_then_wrong_tag(name, build=top.DEFAULT):
    """As prior_lost_beats_four_apart_k4, the beat of 8 sent with the tag of 9, not of 6 as in the named traffic.

    The wrong tag is tone 0, that of 9 and 7, and not tone 2 of vector 6,
    two before vector 8, which ends the alternation, so this is not the
    traffic that section 5.4 names for a second fault. Vector 8 refuses
    the beat, which equals only a weak entry that is not the oldest, with
    a PRIOR record, and 9 consumes it with status OK and the LLRs of 8.
    The beat of 9 then equals the firm entry of 9 and is dropped as late
    with the list, and every later vector takes its own beat. A pairing
    that takes any beat equal to a weak entry as suspect lets 8 consume it
    and 9 its own beat. The case writer fails unless the record of 9
    differs from the one that its own beat would give.
    """
    case = Case(name, build)
    items, beats = three_tone_traffic(case, THREE_TONE_SHOWN_K)
    wrong = THREE_TONE_LOST + 4
    stream = faulty_stream(beats, [THREE_TONE_LOST], {wrong: beats[wrong + 1][:3] + beats[wrong][3:]})
    case = recovery_run(case, items, stream, [THREE_TONE_LOST, wrong], {wrong + 1: 1},
                        borrowed={wrong + 1: items[wrong]["llrs"]})
    records, _, _ = top.run(case.apb, case.chan, case.vec, case.build, case.prior)
    check_llrs_shown(case, records, wrong - 1, wrong + 1, items[wrong + 1]["llrs"])
    return case


def prior_wrong_tag_ends_alternation(name, build=top.DEFAULT):
    """As prior_lost_beats_four_apart_k4 with the beat of vector 8 sent with the tag of 6 (tone 2), not lost.

    This is the traffic that section 5.4 names for a second fault: after
    the lost beat of 4, vector 8 is the first from 6 on to break the
    alternation, and its beat carries the tag of the vector two before it.
    Vector 8 consumes it with a PRIOR record, and the entries of 7 and 8
    then drop the beats of 9 and 10 as late. Section 5.4 leaves the later
    vectors open, so the PRIOR records and LLRs of vectors 0 to 8 alone
    are checked against it, and the drops and later records against the
    model alone. The span of the run is not checked either.
    """
    case = Case(name, build)
    items, beats = three_tone_traffic(case, THREE_TONE_SHOWN_K)
    wrong = THREE_TONE_LOST + 4
    stream = faulty_stream(beats, [THREE_TONE_LOST], {wrong: beats[wrong - 2][:3] + beats[wrong][3:]})
    send_items(case, items, stream)
    case = prior_finish(case, status=top.ST_PRIOR)
    records = check_prior_records(case, [THREE_TONE_LOST, wrong], until=wrong + 1)
    check_beats_taken(case, items, records, [number for number in range(wrong) if number != THREE_TONE_LOST])
    return case


def prior_error_records(name, build=top.DEFAULT):
    """PRIOR vectors answered RANGE, STALE, HOLD and NOCHAN, each taking its beat.

    Context 1 is never written, so its PRIOR vector waits with its beat in
    the FIFO until the hold limit: a HOLD record that takes the beat and
    fails the generation, after which a vector of that generation is NOCHAN.
    The detected vectors around them show that the streams stay paired.
    Context 2 then expires in the same way on a beat of another tone, which
    gives a PRIOR record, still fails the generation and leaves the beat
    refused. The NOCHAN vector behind it consumes the refused beat with a
    second PRIOR record, and its own beat is then dropped as late.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QPSK], 18.0, 8)
    spare = Link(case, 2, [QAM16, QPSK], 18.0, 8)
    prior_setup(case, [(link, 4, 1)], hold_limit=48)
    items = prior_vectors(case, 0, 0, link, 3, last="none", send=False)
    range_item, stale_item, hold_item, nochan_item = prior_vectors(case, 0, 0, spare, 4, last="none", send=False)
    range_item["tone"] = link.length + 1
    stale_item["gen"] = 2
    hold_item["ctx"] = nochan_item["ctx"] = 1
    hold_item["tlast"] = False
    nochan_item["tlast"] = True
    tail = prior_vectors(case, 0, 0, link, 3, send=False)
    order = items + [range_item, stale_item, hold_item, nochan_item] + tail
    mark_beat_last(order)

    # an expiry that meets a mismatched beat: a PRIOR record, and the
    # generation fails all the same
    expired, after = prior_vectors(case, 2, 0, spare, 2, tones=np.array([0, 2]), last=1, send=False)
    beats = [beat_of_item(item) for item in order if item["prior"]]
    beats += [beat_of_item(expired), beat_of_item(after)]
    beats[-2][1] = (beats[-2][1] + 1) % spare.length
    send_items(case, order + [expired, after], beats)
    case = prior_finish(case, status=top.ST_RANGE | top.ST_STALE | top.ST_HOLD | top.ST_NOCHAN | top.ST_PRIOR)
    return expect_prior_records(case, [len(order), len(order) + 1], {len(order) + 1: 1})


def two_context_copies(case, link, k, m, settings):
    """The same channel written to one context per entry of ``settings``."""
    prior_setup(case, [(link, k, m, extra) for extra in settings])


def send_copies(case, items, contexts, prior_flags):
    """The same vectors and priors on each context, with PRIOR as given per copy."""
    for ctx in contexts:
        for flag in prior_flags:
            copy = [dict(item, ctx=ctx, prior=flag) for item in items]
            mark_beat_last(copy)
            send_items(case, copy)


def prior_zero_equals_clear(name, build=top.DEFAULT):
    """All-zero priors give the records of PRIOR clear, with EXT clear and set."""
    case = Case(name, build)
    link = Link(case, 2, [QAM64, QAM16], 20.0, 16)
    two_context_copies(case, link, 4, 1, [{"ext": 0}, {"ext": 1}])
    items = prior_vectors(case, 0, 0, link, 40, kind="zero", last=20, send=False)
    send_copies(case, items, (0, 1), (False, True))
    return prior_finish(case, status=0)


def prior_ext_and_app(name, build=top.DEFAULT):
    """The same vectors and priors as extrinsic and as a posteriori LLRs."""
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 14.0, 16)
    two_context_copies(case, link, 4, 2, [{"ext": 0}, {"ext": 1}])
    for kind in ("true", "random", "contrary"):
        items = prior_vectors(case, 0, 0, link, 30, kind=kind, magnitude=40, last=15, send=False)
        send_copies(case, items, (0, 1), (True,))
    return prior_finish(case, status=0)


def prior_zf_contrary(name, build=top.DEFAULT):
    """The strongest priors against the sent bits, with zero-forcing layers."""
    case = Case(name, build)
    nss = build.nss_max
    link = Link(case, nss, [QAM16] * nss, 24.0, 16)
    two_context_copies(case, link, 4, 2 * nss - 1, [{"ext": 0}, {"ext": 1}])
    for kind, magnitude in (("contrary", None), ("contrary", 20), ("strongest", None)):
        items = prior_vectors(case, 0, 0, link, 30, kind=kind, magnitude=magnitude, last=15, send=False)
        send_copies(case, items, (0, 1), (True,))
    return prior_finish(case, status=0)


def prior_saturation(name, build=top.DEFAULT):
    """Near-singular channels at the N0 floor and full-scale 4096-QAM, with the strongest priors."""
    case = Case(name, build)
    length = 16
    top_value = (1 << 15) - 1
    nss = min(2, build.nss_max)
    signs = case.rng.choice([-1.0, 1.0], (length, 4, build.nss_max, 2))
    h_full = (signs[..., 0] + 1j * signs[..., 1]) * (top_value / 4096.0)
    links = [Link(case, nss, [QAM4096] * nss, 40.0, length, h=h_full),
             Link(case, nss, [QAM64] * nss, 60.0, length, channel="nearsing")]
    prior_setup(case, [(links[0], build.k_max, 1, {"clip": 100, "ext": 1}),
                       (links[1], min(8, build.k_max), 0, {"n0": 16}),
                       (links[0], min(8, build.k_max), 2, {"clip": 100, "llr_scale": 255})])
    for ctx, link in ((0, links[0]), (1, links[1]), (2, links[0])):
        items = prior_vectors(case, ctx, 0, link, 30, kind="strongest", last="none", send=False)
        for tone in range(4):
            extremes = case.rng.choice([-(1 << 15), top_value], (4, 2))
            strongest = priors_of(case, np.zeros_like(items[-1]["llrs"]), "strongest")
            items.append(dict(items[-1], tone=tone, y=extremes, llrs=strongest))
        items[-1]["tlast"] = True
        mark_beat_last(items)
        send_items(case, items)
    return prior_finish(case)


def prior_exhaustive(name, build=top.DEFAULT):
    """K covers every leaf and M is 0, so the records equal the exhaustive max-log search with priors."""
    case = Case(name, build)
    if build.k_max >= 16:
        shapes = [(2, [QPSK, QPSK], 16), (1, [QAM16], 16)]
    else:
        shapes = [(1, [QPSK], 4)]
    specs = []
    links = []
    for nss, mods, k in shapes:
        link = Link(case, nss, mods, 8.0, 8)
        links.append((link, k))
        specs += [(link, k, 0, {"ext": 0}), (link, k, 0, {"ext": 1})]
    prior_setup(case, specs)
    for index, (link, _) in enumerate(links):
        items = prior_vectors(case, 2 * index, 0, link, 40, kind="random", last=20, send=False)
        send_copies(case, items, (2 * index, 2 * index + 1), (True, False))
    return prior_finish(case, status=0)


def prior_ext_drain_rewrite(name, build=top.DEFAULT):
    """EXT and LLR_SCALE changed for a rewrite behind a drain.

    PRIOR vectors of generation 0 keep the old mode up to their tlast, and
    those of generation 1, offered right behind them with their beats
    queued, wait for the rewrite and take the new one.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QAM16], 16.0, 16)
    relink = Link(case, 2, [QAM16, QAM16], 16.0, 16)
    prior_setup(case, [(link, 4, 1)])
    items = prior_vectors(case, 0, 0, link, 60, kind="random", send=False)
    send_items(case, items[:40])
    case.vec_post("draining")
    send_items(case, items[40:])
    case.vec_post("closed_0")
    case.apb_wait("draining")
    case.write(ctx_addr(0, top.R_LLR), 24 | 110 << 8 | 1 << EXT_BIT)
    case.arm(0, 1)
    case.apb_post("armed")
    case.chan_wait("armed")
    case.chan_wait("closed_0")
    case.chan_write(0, 1, relink)
    prior_vectors(case, 0, 1, relink, 40, kind="random")
    return prior_finish(case, status=0)


def prior_reset_mid_traffic(name, build=top.DEFAULT):
    """Reset with prior beats queued, then a prior beat offered in the first cycle after it.

    The prior stream runs ahead until the FIFO is full, and the reset falls
    a few cycles after the vector stream posts in mid-traffic. After the
    reset the first prior beat is offered on the second edge and must be
    accepted on the third, and waits for its vector behind a new write.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QPSK], 18.0, 16)
    prior_setup(case, [(link, 4, 1)])
    items = prior_vectors(case, 0, 0, link, 80, last=20, send=False)
    send_items(case, items[:30], beats=[beat_of_item(item) for item in items])
    case.vec_post("mid")
    send_items(case, items[30:], beats=[])
    case.reset_after = ("mid", 6)
    case.apb_count("REC", case.vector_count())
    case.next_phase()

    plain = Link(case, 1, [QPSK], 10.0, 16)
    items = prior_vectors(case, 0, 0, plain, 20, last=10, send=False)
    for beat in [beat_of_item(item) for item in items]:
        case.prior_beat(*beat)
    case.program(0, plain, k=2, m=0, base=0, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, plain)
    send_items(case, items, beats=[])
    return prior_finish(case, status=0)


PRIOR_CASES = {
    "prior_four_ctx_every": prior_four_ctx_every,
    "prior_four_ctx_mixed": prior_four_ctx_mixed,
    "prior_two_slot_every": prior_two_slot_every,
    "prior_two_slot_mixed": prior_two_slot_mixed,
    "prior_random_gaps": prior_random_gaps,
    "prior_beat_timing": prior_beat_timing,
    "prior_tuser_mismatch": prior_tuser_mismatch,
    "prior_repeated_beat": prior_repeated_beat,
    "prior_lost_beat_mid": prior_lost_beat_mid,
    "prior_lost_beat_end": prior_lost_beat_end,
    "prior_lost_tlast_beat": prior_lost_tlast_beat,
    "prior_repeated_tlast_beat": prior_repeated_tlast_beat,
    "prior_lost_beat_no_hold": prior_lost_beat_no_hold,
    "prior_interleaved_lost_beat": prior_interleaved_lost_beat,
    "prior_stall_owed_beats": prior_stall_owed_beats,
    "prior_two_extra_beats": prior_two_extra_beats,
    "prior_wrong_tag_next": prior_wrong_tag_next,
    "prior_repeat_two_tones": prior_repeat_two_tones,
    "prior_repeat_two_contexts": prior_repeat_two_contexts,
    "prior_repeat_half_prior": prior_repeat_half_prior,
    "prior_repeat_two_orders": prior_repeat_two_orders,
    "prior_extra_beat_clear_vector": prior_extra_beat_clear_vector,
    "prior_lost_beat_then_expiry": prior_lost_beat_then_expiry,
    "prior_lost_beat_then_expiries": prior_lost_beat_then_expiries,
    "prior_lost_beats_four_apart": prior_lost_beats_four_apart,
    "prior_lost_beats_four_apart_k4": prior_lost_beats_four_apart_k4,
    "prior_lost_beats_eight_apart": prior_lost_beats_eight_apart,
    "prior_lost_beat_then_wrong_tag": prior_lost_beat_then_wrong_tag,
    "prior_wrong_tag_ends_alternation": prior_wrong_tag_ends_alternation,
    "prior_error_records": prior_error_records,
    "prior_zero_equals_clear": prior_zero_equals_clear,
    "prior_ext_and_app": prior_ext_and_app,
    "prior_zf_contrary": prior_zf_contrary,
    "prior_saturation": prior_saturation,
    "prior_exhaustive": prior_exhaustive,
    "prior_ext_drain_rewrite": prior_ext_drain_rewrite,
    "prior_reset_mid_traffic": prior_reset_mid_traffic,
}
# two-slot vectors need a K_MAX above 8
PRIOR_ONE_SLOT = [name for name in PRIOR_CASES if "two_slot" not in name]
SCENARIOS.update(PRIOR_CASES)
SCENARIOS.update({"reduced_" + name: on_reduced(PRIOR_CASES[name]) for name in PRIOR_ONE_SLOT})
SCENARIOS.update({f"{build_name}_prior_four_ctx_mixed": on_build(prior_four_ctx_mixed, build)
                  for build_name, (build, _) in ANTENNA_BUILDS.items()})


# ----------------------------------------------------------------------------
# Closed loop
# ----------------------------------------------------------------------------
LOOP_CODEWORDS = 6


def loop_setting(build):
    """``(k, m, snr_db)`` of the closed loop in the test plan, which needs four streams at K 8."""
    k, m, snr_db, _ = loop_sweep.plan_setting()
    if (k, m) != (loop.K_BEST, loop.M_ZF):
        raise top.CaseError(f"the test plan's loop runs K {k} M {m}, the loop model K {loop.K_BEST} M {loop.M_ZF}")
    if build.nss_max < loop.NSS or build.k_max < k:
        raise top.CaseError(f"the closed loop needs {loop.NSS} streams at K {k}")
    return k, m, snr_db


def first_pass_llrs(case, count):
    """LLRs ``(count, NSS_MAX, 12)`` of the model's records of the scripts so far, one OK record per tone in order."""
    records, _, _ = top.run(case.apb, case.chan, case.vec, case.build, case.prior)
    if [(r.status, r.tone) for r in records] != [(top.OK, tone) for tone in range(count)]:
        raise top.CaseError("the first pass does not give one detected record per tone in order")
    return np.stack([r.llr for r in records])


def prior_closed_loop_pass2(name, build=top.DEFAULT):
    """Both detection passes of the closed loop over six codewords of the LDPC code.

    Tone i of the context holds the channel of the loop's vector i, so the
    store replays the loop's i.i.d. channels. The first pass has PRIOR
    clear. When the case is written, the decoder runs on the model's
    records of that pass, and its extrinsic output, quantized as the loop
    does it, is the prior of every vector of the second pass. The second
    pass is offered once every first-pass record has left, as a receiver
    would wait for its decoder.
    """
    case = Case(name, build)
    k, m, snr_db = loop_setting(build)
    _, _, stim = loop.coded_stimulus(LOOP_CODEWORDS, snr_db, name)
    count = len(stim.y_int)
    link = Link(case, loop.NSS, [QAM64] * loop.NSS, snr_db, count, h=stim.h, nrx=loop.NSS)
    setting = {"n0": stim.n0_int, "llr_scale": loop.LLR_SCALE, "clip": loop.CLIP, "ext": 1}
    prior_setup(case, [(link, k, m, setting)])

    # first pass
    items = [{"ctx": 0, "tone": tone, "gen": 0, "y": stim.y_int[tone], "prior": False, "lanes": link.nrx,
              "tlast": (tone + 1) % loop.VECTORS_PER_CODEWORD == 0} for tone in range(count)]
    send_items(case, items)
    priors = loop.decoder_priors(loop.decode_llrs(first_pass_llrs(case, count)))

    # second pass, behind the last first-pass record
    case.apb_count("REC", count)
    case.apb_post("first_pass_out")
    case.vec_wait("first_pass_out")
    case.prior_wait("first_pass_out")
    second = [dict(item, prior=True, llrs=priors[item["tone"]]) for item in items]
    mark_beat_last(second)
    send_items(case, second)
    return prior_finish(case, status=0)


SCENARIOS["prior_closed_loop_pass2"] = prior_closed_loop_pass2


# ----------------------------------------------------------------------------
# Adaptive K and M per tone
# ----------------------------------------------------------------------------
ADAPT_BASE = 0x200
A_ADAPT, A_BINS, A_ACTIVE_ADAPT, A_ACTIVE_BINS = 0x00, 0x10, 0x14, 0x24
A_THRESH = (0x04, 0x08, 0x0C)
A_ACTIVE_THRESH = (0x18, 0x1C, 0x20)
A_CNT_BIN = (0x28, 0x2C, 0x30, 0x34)
A_UNMAPPED = (0x38, 0x3C)
A_SHADOW = (A_ADAPT,) + A_THRESH + (A_BINS,)
A_READ_ONLY = (A_ACTIVE_ADAPT,) + A_ACTIVE_THRESH + (A_ACTIVE_BINS,) + A_CNT_BIN
THRESH_FIELD = (1 << adapt.THRESH_W) - 1
BINS_FIELD = 0x1FF7FDFF
BIN_STRIDE = 10
BIN_M_LSB = 5
# K above this takes two slots
ONE_SLOT_K = 8


def adapt_addr(ctx, offset):
    return ADAPT_BASE + top.CTX_STRIDE * ctx + offset


def bins_value(bins):
    """BINS register of ``[(K1, M1), (K2, M2), (K3, M3)]``."""
    value = 0
    for b, (k, m) in enumerate(bins):
        value |= (k & 0x1F) << (BIN_STRIDE * b) | (m & 0xF) << (BIN_STRIDE * b + BIN_M_LSB)
    return value


class Adaptive:
    """Mode K and M of a context, its ADAPT bit, thresholds T1 to T3 and bins 1 to 3."""

    def __init__(self, k, m, thresh, bins, on=True):
        self.k = k
        self.m = m
        self.thresh = [int(t) for t in thresh]
        self.bins = [(int(k_b), int(m_b)) for k_b, m_b in bins]
        self.on = on

    def fit(self, build, nss):
        """The same setting on a smaller build, every K at most K_MAX and every M at most 2 NSS."""
        def clip(k, m):
            return min(k, build.k_max), min(m, 2 * nss)
        return Adaptive(*clip(self.k, self.m), self.thresh, [clip(k, m) for k, m in self.bins], self.on)

    def tone_modes(self, metrics):
        """``(bin, K, M)`` of every tone from its metric."""
        bins = adapt.tone_bin(metrics, self.on, self.thresh)
        k, m = adapt.tone_km(bins, self.k, self.m, [b[0] for b in self.bins], [b[1] for b in self.bins])
        return bins, k, m


RESET_ADAPTIVE = Adaptive(0, 0, [0, 0, 0], [(0, 0)] * 3, on=False)


def tone_metrics(case, link, n0=None):
    """Metric of every tone of a link, from the model's QR of the beats that its write sends."""
    build = case.build
    h = np.zeros((link.length, build.nrx_max, build.nss_max, 2), dtype=np.int64)
    h[:, : link.rows] = link.h_int
    sigma = fd.noise_terms(link.n0_int if n0 is None else n0)[0]
    entry = fq.qr_entry(h, link.nss, link.mods, sigma, nrx=link.nrx)
    return adapt.tone_metric(entry["rdiag"], link.nss)


def spread_thresholds(metrics, shares=(0.25, 0.5, 0.75)):
    """Thresholds at tone metrics, each with about its share of the tones below it."""
    ordered = np.sort(np.asarray(metrics))
    return [int(ordered[min(len(ordered) - 1, int(share * len(ordered)))]) for share in shares]


def write_adaptive(case, ctx, setting):
    case.write(adapt_addr(ctx, A_ADAPT), int(setting.on))
    for offset, value in zip(A_THRESH, setting.thresh):
        case.write(adapt_addr(ctx, offset), value)
    case.write(adapt_addr(ctx, A_BINS), bins_value(setting.bins))


def program_adaptive(case, ctx, link, setting, base=0, arm_gen=None, **settings):
    """Shadow registers of a context with its adaptive registers, then ARM when ``arm_gen`` is given."""
    case.program(ctx, link, k=setting.k, m=setting.m, base=base, **settings)
    write_adaptive(case, ctx, setting)
    if arm_gen is not None:
        case.arm(ctx, arm_gen)


def read_active(case, ctx, setting):
    """Active copies of a context's adaptive registers, given from the setting committed last."""
    case.read(adapt_addr(ctx, A_ACTIVE_ADAPT), int(setting.on))
    for offset, value in zip(A_ACTIVE_THRESH, setting.thresh):
        case.read(adapt_addr(ctx, offset), value)
    case.read(adapt_addr(ctx, A_ACTIVE_BINS), bins_value(setting.bins))


def read_bin_counts(case, contexts=range(top.NCTX)):
    for ctx in contexts:
        for offset in A_CNT_BIN:
            case.read(adapt_addr(ctx, offset))


def adapt_finish(case, status=0):
    """Every record in, then STATUS, the counters and the bin counts, with the latency of every record."""
    case.check_latency = True
    case.apb_count("REC", case.vector_count())
    case.read(top.STATUS, status)
    case.read_counters()
    read_bin_counts(case)
    return case


def adapt_setup(case, specs, hold_limit=0):
    """Contexts written once at consecutive store ranges, READY before barrier ``ready``.

    ``specs`` holds ``(link, setting)`` or ``(link, setting, settings)`` with
    keyword settings of ``Case.program``.
    """
    def program(ctx, spec, base):
        link, setting, *extra = spec
        program_adaptive(case, ctx, link, setting, base=base, arm_gen=0, **(extra[0] if extra else {}))

    write_ready(case, specs, program, hold_limit)


class SlotPacer:
    """Vector source that gives each vector's wait from the slots of the vector before it.

    A vector that reads its entry takes the slots of its tone's K, and one
    that reads none takes one slot. The slots are summed for the cycle
    check of a run.
    """

    def __init__(self, case):
        self.case = case
        self.tone_k = {}
        self.next_wait = None
        self.slots = 0
        self.last_slots = 0

    def set_tones(self, ctx, tone_k):
        self.tone_k[ctx] = np.asarray(tone_k)

    def slots_of(self, ctx, tone):
        return 2 if self.tone_k[ctx][tone] > ONE_SLOT_K else 1

    def pause(self):
        """The next vector follows a barrier or a wait of its own, so its wait is not given."""
        self.next_wait = None

    def send(self, ctx, tone, gen_, y, tlast=False, reads_entry=True, wait="auto", prior=False, lanes=None):
        if wait == "auto":
            wait = self.next_wait
        if wait is not None:
            low, high = wait if isinstance(wait, tuple) else (wait, wait)
            self.case.vec_pace(low, high)
        self.case.vec_raw(ctx, tone, gen_, y, tlast, lanes=lanes, prior=prior)
        slots = self.slots_of(ctx, tone) if reads_entry else 1
        self.slots += slots
        self.last_slots = slots
        self.next_wait = slots - 1

    def send_item(self, item, reads_entry=True, wait="auto"):
        self.send(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], reads_entry, wait,
                  item.get("prior", False), item.get("lanes"))


def send_run(case, pacer, items, mark):
    """Vectors back to back, which must be accepted in as many cycles as they take slots."""
    start = pacer.slots
    for index, item in enumerate(items):
        pacer.send_item(item)
        if index == 0:
            case.vec_post(f"{mark}_first")
    case.vec_post(f"{mark}_last")
    span = pacer.slots - start - pacer.last_slots
    case.cycles(f"{mark}_first", f"{mark}_last", span, span)


def plain_items(case, ctx, gen_, link, count, last="end", tones=None):
    """Vectors of a link with PRIOR clear, as the dicts of ``prior_vectors``."""
    tones, y = link.draw(count, tones)
    items = []
    for i in range(count):
        tlast = i == count - 1 if last == "end" else (i + 1) % last == 0 or i == count - 1
        items.append({"ctx": ctx, "tone": int(tones[i]), "gen": gen_, "y": y[i], "tlast": tlast,
                      "prior": False, "lanes": link.nrx})
    return items


def shuffle_contexts(case, parts):
    """The items of every context dealt in a random order that keeps each context's own order."""
    order = case.rng.permutation(np.repeat(np.arange(len(parts)), [len(p) for p in parts]))
    cursors = [iter(p) for p in parts]
    return [next(cursors[int(index)]) for index in order]


# Four contexts whose bins mix one- and two-slot K: stream shape, mode (K, M)
# and bins 1 to 3
RATE_SHAPES = [
    (4, [QAM16] * 4, 18.0, (16, 2), [(12, 1), (8, 2), (4, 3)]),
    (2, [QAM64, QPSK], 20.0, (4, 1), [(10, 0), (6, 2), (16, 4)]),
    (1, [QAM256], 26.0, (9, 0), [(2, 0), (14, 1), (1, 2)]),
    (3, [QPSK] * 3, 10.0, (6, 0), [(8, 3), (9, 6), (3, 1)]),
]


def rate_links(case, shapes, length):
    """Links, settings with thresholds at the quartiles of their metrics, and the pacer."""
    pacer = SlotPacer(case)
    specs = []
    for ctx, (nss, mods, snr, (k, m), bins) in enumerate(shapes):
        link = Link(case, nss, mods, snr, length)
        metrics = tone_metrics(case, link)
        setting = Adaptive(k, m, spread_thresholds(metrics), bins).fit(case.build, link.nss)
        pacer.set_tones(ctx, setting.tone_modes(metrics)[1])
        specs.append((link, setting))
    return specs, pacer


def adapt_rate_case(name, build, prior, count):
    case = Case(name, build)
    specs, pacer = rate_links(case, RATE_SHAPES, min(64, build.tones // top.NCTX))
    if prior:
        specs = [(link, setting, {"ext": ctx & 1, "llr_scale": 12 + 4 * ctx})
                 for ctx, (link, setting) in enumerate(specs)]
    adapt_setup(case, specs)
    choice = case.rng.integers(0, len(specs), count)
    parts = []
    for ctx, (link, *_) in enumerate(specs):
        share = int(np.sum(choice == ctx))
        if prior:
            parts.append(iter(prior_vectors(case, ctx, 0, link, share, last=100, send=False)))
        else:
            parts.append(iter(plain_items(case, ctx, 0, link, share, last=100)))
    items = [next(parts[int(ctx)]) for ctx in choice]
    send_run(case, pacer, items, "run")
    for item in items:
        if item["prior"]:
            case.prior_beat(*beat_of_item(item))
    case.orders = 1
    return adapt_finish(case)


def adapt_rate_mixed_bins(name, build=top.DEFAULT):
    """Every bin of four contexts in every packet, one- and two-slot tones interleaved at full rate."""
    return adapt_rate_case(name, build, False, 10000 if build == top.DEFAULT else 2000)


def adapt_rate_mixed_bins_prior(name, build=top.DEFAULT):
    """As adapt_rate_mixed_bins with PRIOR set and a beat on every vector."""
    return adapt_rate_case(name, build, True, 10000 if build == top.DEFAULT else 2000)


def adapt_threshold_edges(name, build=top.DEFAULT):
    """Tones whose metric equals a threshold, and the same tones with the threshold one LSB above.

    Contexts 0 and 1 hold one channel and contexts 2 and 3 another at fewer
    streams. The even context sets T_b to the metric of a tone t_b, so t_b
    is in bin b. The odd one sets every threshold one LSB higher, so t_b
    falls to bin b - 1. The edge tones are sent several times each.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)
    shapes = [
        (4, [QAM16] * 4, 18.0, (16, 2), [(12, 1), (6, 3), (2, 8)]),
        (2, [QAM64, QAM16], 22.0, (3, 1), [(9, 0), (16, 2), (5, 4)]),
    ]
    writes = []
    for pair, (nss, mods, snr, (k, m), bins) in enumerate(shapes):
        link = Link(case, nss, mods, snr, length)
        metrics = tone_metrics(case, link)
        values = np.unique(metrics)
        edges = [int(values[int(share * (len(values) - 1))]) for share in (0.25, 0.5, 0.75)]
        if len(set(edges)) != 3:
            raise top.CaseError(f"{name}: the channel gives fewer than three distinct metrics")
        edge_tones = [int(np.flatnonzero(metrics == t)[0]) for t in edges]
        tones = np.concatenate([np.arange(length), np.repeat(edge_tones, 4)])
        for thresh in (edges, [t + 1 for t in edges]):
            writes.append((link, Adaptive(k, m, thresh, bins).fit(build, link.nss), tones))
    return adapt_each_context(case, writes)


def adapt_each_context(case, writes):
    """One write per context of ``(link, setting, tones)``, then those tones of every context shuffled."""
    length = max(link.length for link, _, _ in writes)
    for ctx, (link, setting, _) in enumerate(writes):
        program_adaptive(case, ctx, link, setting, base=ctx * length, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, (link, _, _) in enumerate(writes):
        case.chan_write(ctx, 0, link)
    for ctx in range(len(writes)):
        case.wait_ready(ctx, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    parts = [plain_items(case, ctx, 0, link, len(tones), tones=case.rng.permutation(tones))
             for ctx, (link, _, tones) in enumerate(writes)]
    for item in shuffle_contexts(case, parts):
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"])
    return adapt_finish(case)


def adapt_unordered_thresholds(name, build=top.DEFAULT):
    """One channel on four contexts, each with its thresholds at the quartiles in another order.

    Decreasing thresholds leave bins 1 and 2 empty, and equal T1 and T2
    leave bin 1 empty. The unused T3 of context 3 is the field's top, which
    no tone of this channel reaches.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)
    link = Link(case, 2, [QAM16, QAM16], 18.0, length)
    low, mid, high = spread_thresholds(tone_metrics(case, link))
    bins = [(12, 1), (4, 2), (8, 0)]
    orders = [(high, mid, low), (low, high, mid), (mid, low, high), (mid, mid, THRESH_FIELD)]
    tones = np.tile(np.arange(length), 2)
    return adapt_each_context(case, [(link, Adaptive(16, 2, thresh, bins).fit(build, link.nss), tones)
                                     for thresh in orders])


def adapt_bin_extremes(name, build=top.DEFAULT):
    """Bins at K of 1 and K_MAX, at M of 0 and of the full depth, and bins with equal K and M.

    Bins 1 and 2 of context 1, and bins 2 and 3 of context 2, have the same
    K and M, so their records differ only in the bin field and their counts
    by bin.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)
    k_max = build.k_max
    shapes = [
        (4, [QAM16] * 4, 18.0, (6, 2), [(1, 0), (k_max, 8), (5, 3)]),
        (2, [QAM64, QPSK], 22.0, (9, 0), [(6, 2), (6, 2), (1, 4)]),
        (1, [QAM256], 26.0, (k_max, 0), [(1, 2), (16, 0), (16, 0)]),
    ]
    writes = []
    for nss, mods, snr, (k, m), bins in shapes:
        link = Link(case, nss, mods, snr, length)
        setting = Adaptive(k, m, spread_thresholds(tone_metrics(case, link)), bins).fit(build, link.nss)
        writes.append((link, setting, np.concatenate([np.arange(length), case.rng.integers(0, length, 120)])))
    return adapt_each_context(case, writes)


def adapt_near_singular(name, build=top.DEFAULT):
    """Near-singular channels at the N0 floor in adaptive contexts.

    Context 0 has T1 at 0, which every tone reaches, and context 1 has T1
    one LSB above its weakest tone's metric, so that tone alone stays in
    bin 0. The other thresholds sit at the median and the top metric of
    each channel.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)
    links = [
        Link(case, 4, [QAM16] * 4, 60.0, length, channel="nearsing"),
        Link(case, 2, [QAM64] * 2, 60.0, length, channel="nearsing"),
    ]
    bins = [[(16, 0), (8, 2), (2, 8)], [(16, 1), (12, 0), (4, 4)]]
    for ctx, link in enumerate(links):
        metrics = tone_metrics(case, link, n0=top.N0_MIN)
        first = 0 if ctx == 0 else int(np.min(metrics)) + 1
        thresh = [first, int(np.median(metrics)), int(np.max(metrics))]
        setting = Adaptive(8, 2 * ctx, thresh, bins[ctx]).fit(build, link.nss)
        program_adaptive(case, ctx, link, setting, base=ctx * length, arm_gen=0, n0=top.N0_MIN)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, link in enumerate(links):
        case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    for ctx, link in enumerate(links):
        case.vectors(ctx, 0, link, 150)
    return adapt_finish(case)


def adapt_drain_rewrite(name, build=top.DEFAULT):
    """A context rewritten with new thresholds and bins while its last vectors drain, then with ADAPT clear.

    Every write of context 0 carries the same channel, so only its bins
    change the records. The host writes each new setting while the vectors
    of the write before are still detected, and the first beat of each
    rewrite is accepted right behind the packet's tlast vector, in DRAIN.
    Context 1 streams throughout.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)
    link = Link(case, 2, [QAM16, QAM16], 18.0, length)
    other = Link(case, 1, [QAM64], 20.0, length)
    low, mid, high = spread_thresholds(tone_metrics(case, link))
    settings = [
        Adaptive(2, 0, [low, mid, high], [(12, 1), (4, 2), (16, 4)]),
        Adaptive(10, 2, [high, low, mid], [(3, 1), (16, 0), (8, 4)]),
        Adaptive(5, 1, [low, mid, high], [(3, 1), (16, 0), (8, 4)], on=False),
    ]
    settings = [s.fit(build, link.nss) for s in settings]
    other_setting = Adaptive(6, 1, spread_thresholds(tone_metrics(case, other)), [(16, 0), (1, 2), (9, 1)])
    program_adaptive(case, 0, link, settings[0], base=0, arm_gen=0)
    program_adaptive(case, 1, other, other_setting.fit(build, other.nss), base=length, arm_gen=0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(0, 0, link)
    case.chan_write(1, 0, other)

    others = plain_items(case, 1, 0, other, 500)
    for gen_, setting in enumerate(settings):
        if gen_:
            case.apb_wait(f"streaming{gen_ - 1}")
            program_adaptive(case, 0, link, setting, base=0, arm_gen=gen_)
            case.apb_post(f"rearmed{gen_}")
            case.chan_wait(f"rearmed{gen_}")
            case.chan_wait(f"drained{gen_ - 1}")
            case.chan_write(0, gen_, link)
        else:
            case.vec_wait("configured")
        own = plain_items(case, 0, gen_, link, 120)
        for i, item in enumerate(own):
            case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"])
            if i == 20:
                case.vec_post(f"streaming{gen_}")
            if i % 2:
                mate = others.pop(0)
                case.vec_raw(mate["ctx"], mate["tone"], mate["gen"], mate["y"], False)
        case.vec_post(f"drained{gen_}")
    for mate in others:
        case.vec_raw(mate["ctx"], mate["tone"], mate["gen"], mate["y"], mate is others[-1])
    case.apb_count("REC", case.vector_count())
    read_active(case, 0, settings[-1])
    case.read(ctx_addr(0, top.R_STATE), top.READY | 2 << 4, STATE_MASK)
    return adapt_finish(case)


def adapt_error_records(name, build=top.DEFAULT):
    """RANGE, STALE, HOLD and NOCHAN records between detected vectors of an adaptive context.

    Every bin of context 0 takes two slots, so a detected vector delays the
    next one by a cycle, and each error record, which reads no entry, takes
    one slot. The head vector of the next generation expires after exactly
    the hold limit, and its generation answers NOCHAN from the second cycle
    after the expiry.
    """
    case = Case(name, build)
    hold = 48
    link = Link(case, 2, [QAM16, QAM16], 18.0, 16)
    metrics = tone_metrics(case, link)
    setting = Adaptive(16, 0, spread_thresholds(metrics), [(12, 1), (9, 2), (16, 4)]).fit(build, link.nss)
    pacer = SlotPacer(case)
    pacer.set_tones(0, setting.tone_modes(metrics)[1])
    adapt_setup(case, [(link, setting)], hold_limit=hold)

    tones, y = link.draw(40)
    draws = iter(zip(tones.tolist(), y))

    def detected(count, tlast=False):
        for i in range(count):
            tone, vector = next(draws)
            pacer.send(0, tone, 0, vector, tlast and i == count - 1)

    detected(4)
    pacer.send(0, link.length + 3, 0, next(draws)[1], reads_entry=False)
    detected(2)
    for stale_gen in (2, 3):
        tone, vector = next(draws)
        pacer.send(0, tone, stale_gen, vector, reads_entry=False)
        detected(2)
    tone, vector = next(draws)
    pacer.send(0, tone, 1, vector, reads_entry=False, wait=hold)
    tone, vector = next(draws)
    pacer.send(0, tone, 1, vector, tlast=True, reads_entry=False, wait=1)
    detected(6, tlast=True)
    case.orders = 1
    return adapt_finish(case, top.ST_NOCHAN | top.ST_STALE | top.ST_RANGE | top.ST_HOLD)


def adapt_prior_mismatch(name, build=top.DEFAULT):
    """PRIOR mismatches on one- and two-slot tones of an adaptive context.

    A vector whose own outcome is OK still reads its entry when it meets a
    beat that does not match, so it takes its tone's slots and its PRIOR
    record carries bin 0. Each tone of six, alternately two-slot and
    one-slot, has a vector that takes its beat and one whose beat is lost,
    which meets the next tone's beat and leaves it refused for that tone's
    first vector. A packet whose second beat is for a tone that none of its
    vectors has then gives two mismatches, the vector that refuses the beat
    and the next one that consumes it, while a vector with PRIOR clear
    behind them is detected and the second one's own beat is dropped as
    late. A RANGE vector whose beat is lost reads no entry and takes one
    slot. The vector that then consumes the refused beat joins the late
    list, so the tail after it takes tones that differ from one vector to
    the next.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QPSK], 18.0, 16)
    metrics = tone_metrics(case, link)
    setting = Adaptive(4, 1, spread_thresholds(metrics), [(12, 0), (6, 2), (16, 4)]).fit(build, link.nss)
    tone_k = setting.tone_modes(metrics)[1]
    pacer = SlotPacer(case)
    pacer.set_tones(0, tone_k)
    adapt_setup(case, [(link, setting)])
    # a build with K_MAX of 8 or less has one-slot tones alone, which are
    # then split in two so that neighbouring picks still differ
    one = [t for t in range(link.length) if tone_k[t] <= ONE_SLOT_K]
    two = [t for t in range(link.length) if tone_k[t] > ONE_SLOT_K]
    if not two:
        one, two = one[::2], one[1::2]
    picks = [t for pair in zip((two * 3)[:3], (one * 3)[:3]) for t in pair]
    beats = []
    expected = []
    drops = {}

    # packets of one vector, the second one of each tone without its beat
    for tone in picks:
        kept, lost = prior_vectors(case, 0, 0, link, 2, tones=np.array([tone, tone]), last=1, send=False)
        pacer.send_item(kept)
        expected.append(case.vector_count())
        pacer.send_item(lost)
        beats.append(beat_of_item(kept))

    # a packet whose second beat is for an unused tone, with a vector of
    # PRIOR clear behind the vector that consumes it
    items = prior_vectors(case, 0, 0, link, 6, tones=np.array(picks), send=False)
    clear = plain_items(case, 0, 0, link, 1, tones=np.array([picks[0]]))[0]
    clear["tlast"] = False
    packet_beats = [beat_of_item(item) for item in items]
    packet_beats[1][1] = next(t for t in range(link.length) if t not in picks)
    beats += packet_beats
    for index, item in enumerate(items):
        if index in (1, 2):
            expected.append(case.vector_count())
        if index == 2:
            drops[case.vector_count()] = 1
        pacer.send_item(item)
        if index == 2:
            pacer.send_item(clear)

    # a RANGE vector without its beat
    item = prior_vectors(case, 0, 0, link, 1, tones=np.array([0]), send=False)[0]
    item["tone"] = link.length
    expected.append(case.vector_count())
    pacer.send_item(item, reads_entry=False)

    tail = prior_vectors(case, 0, 0, link, 8, tones=np.arange(8) % link.length, send=False)
    for item in tail:
        pacer.send_item(item)
    beats += [beat_of_item(item) for item in tail]
    for beat in beats:
        case.prior_beat(*beat)
    case.orders = 1
    return expect_prior_records(adapt_finish(case, top.ST_PRIOR), expected, drops)


def adapt_reset_mid_traffic(name, build=top.DEFAULT):
    """Reset while one- and two-slot vectors of two adaptive contexts are in flight.

    A third context holds an armed adaptive mode for a write that never
    comes. After the reset every adaptive register reads 0, read right
    behind the testbench's first access, and context 0 is written at once
    with the reset mode, so its records carry bin 0. Context 1 is set up
    again with other bins, and its vectors are detected with them.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)
    specs, pacer = rate_links(case, RATE_SHAPES[:2], length)
    pending = Link(case, 1, [QAM64], 20.0, length)
    program_adaptive(case, 2, pending, Adaptive(4, 1, [1, 2, 3], [(9, 0), (2, 2), (1, 1)]).fit(build, 1),
                     base=2 * length, arm_gen=1)
    adapt_setup(case, specs)
    choice = case.rng.integers(0, len(specs), 300)
    parts = [iter(plain_items(case, ctx, 0, link, int(np.sum(choice == ctx)), last=50))
             for ctx, (link, _) in enumerate(specs)]
    for index, ctx in enumerate(choice):
        pacer.send_item(next(parts[int(ctx)]))
        if index == 150:
            case.vec_post("mid")
    case.reset_after = ("mid", build.latency // 2)
    case.apb_count("REC", case.vector_count())
    case.orders = 1
    case.next_phase()

    for ctx in range(3):
        for offset in A_SHADOW + A_READ_ONLY:
            case.read(adapt_addr(ctx, offset), 0)
    plain = Link(case, 1, [QPSK], 10.0, 64)
    case.chan_write(0, 0, plain)
    case.vectors(0, 0, plain, 40, last=20)
    case.vec_post("plain_sent")

    link = specs[1][0]
    metrics = tone_metrics(case, link)
    setting = Adaptive(12, 0, spread_thresholds(metrics, (0.1, 0.4, 0.9)), [(4, 2), (16, 1), (1, 0)])
    setting = setting.fit(build, link.nss)
    program_adaptive(case, 1, link, setting, base=64, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(1, 0)
    case.apb_post("ready")
    case.chan_wait("configured")
    case.chan_write(1, 0, link)
    case.vec_wait("ready")
    case.vectors(1, 0, link, 60)
    case.apb_count("REC", case.vector_count())
    read_active(case, 0, RESET_ADAPTIVE)
    read_active(case, 1, setting)
    return adapt_finish(case)


def adapt_invalid_commit(name, build=top.DEFAULT):
    """Bins with K of 0, K above K_MAX and M above 2 NSS refused with ADAPT set, accepted with it clear.

    Each refused write keeps the active copies of the write before it and
    answers its vectors NOCHAN. The accepted writes include bins at K_MAX,
    at K of 1 and at M of 2 NSS.
    """
    case = Case(name, build)
    nss = min(2, build.nss_max)
    k_max = build.k_max
    good = [(k_max, 2 * nss), (1, 0), (min(8, k_max), nss)]
    steps = [
        (True, [(0, 1), good[1], good[2]], False),
        (True, [good[0], (k_max + 1, 1), good[2]], False),
        (True, [good[0], good[1], (2, 2 * nss + 1)], False),
        (False, [(0, 1), (k_max + 1, 1), (2, 2 * nss + 1)], True),
        (True, good, True),
        (True, [(0x1F, 0), good[1], good[2]], False),
        (True, [good[0], (1, 0xF), good[2]], False),
        (True, [good[2], good[0], good[1]], True),
    ]
    active = RESET_ADAPTIVE
    for i, (on, bins, valid) in enumerate(steps):
        gen_ = i % 4
        link = Link(case, nss, [QAM16] * nss, 18.0, 8)
        setting = Adaptive(min(4, k_max), 1, spread_thresholds(tone_metrics(case, link)), bins, on)
        if i:
            case.apb_wait(f"sent{i - 1}")
        program_adaptive(case, 0, link, setting, base=0, arm_gen=gen_)
        case.apb_post(f"armed{i}")
        if valid:
            case.wait_ready(0, gen_)
            active = setting
        else:
            case.poll(ctx_addr(0, top.R_STATE), top.EMPTY | 1 << 6 | gen_ << 8, 0x343)
        read_active(case, 0, active)

        case.chan_wait(f"armed{i}")
        if i:
            case.chan_wait(f"sent{i - 1}")
        case.chan_write(0, gen_, link)
        if valid:
            case.vectors(0, gen_, link, link.length, tones=np.arange(link.length))
        else:
            _, y = link.draw(2)
            case.vec_raw(0, 1, gen_, y[0])
            case.vec_raw(0, 2, gen_, y[1], True)
        case.vec_post(f"sent{i}")
    return adapt_finish(case, top.ST_NOCHAN | top.ST_MODE)


def adapt_registers(name, build=top.DEFAULT):
    """Reset values, field masks, strobes, refused accesses, commits and the bin counts.

    Context 1 commits bins that would be invalid with ADAPT clear, so they
    are copied unchecked. A commit without ARM keeps the active copies, and
    CNT_CLEAR clears every bin count.
    """
    case = Case(name, build)
    length = min(32, build.tones // top.NCTX)

    # reset values and holes
    for ctx in range(top.NCTX):
        for offset in A_SHADOW + A_READ_ONLY:
            case.read(adapt_addr(ctx, offset), 0)
        for offset in A_UNMAPPED:
            refused_read(case, adapt_addr(ctx, offset))

    # field masks, in the shadow alone
    case.write(adapt_addr(1, A_ADAPT), MASK32)
    case.read(adapt_addr(1, A_ADAPT), 1)
    for offset in A_THRESH:
        case.write(adapt_addr(1, offset), MASK32)
        case.read(adapt_addr(1, offset), THRESH_FIELD)
    case.write(adapt_addr(1, A_BINS), MASK32)
    case.read(adapt_addr(1, A_BINS), BINS_FIELD)
    for offset in A_READ_ONLY:
        case.read(adapt_addr(1, offset), 0)

    # read-only and unmapped words refuse writes of any strobes
    for offset in A_READ_ONLY + A_UNMAPPED:
        case.write_error(adapt_addr(2, offset), 0x12345678)
    write_bytes_error(case, adapt_addr(2, A_CNT_BIN[1]), MASK32, 0x1)
    write_bytes_error(case, adapt_addr(3, A_ACTIVE_BINS), MASK32, 0x0)
    for offset in A_READ_ONLY:
        case.read(adapt_addr(2, offset), 0)
    refused_read(case, adapt_addr(2, A_UNMAPPED[0]))

    # strobes keep the bytes whose strobe is low
    case.write(adapt_addr(3, A_THRESH[0]), 0x00123456)
    write_bytes(case, adapt_addr(3, A_THRESH[0]), 0xFFFFABFF, 0x2, 5)
    case.read(adapt_addr(3, A_THRESH[0]), 0x0012AB56)
    write_bytes(case, adapt_addr(3, A_THRESH[0]), MASK32, 0x4)
    case.read(adapt_addr(3, A_THRESH[0]), 0x007FAB56)
    write_bytes(case, adapt_addr(3, A_ADAPT), 0x01, 0x0)
    case.read(adapt_addr(3, A_ADAPT), 0)
    write_bytes(case, adapt_addr(3, A_ADAPT), 0xFFFFFF01, 0x1, 2)
    case.read(adapt_addr(3, A_ADAPT), 1)
    write_bytes(case, adapt_addr(3, A_ADAPT), 0, 0xE)
    case.read(adapt_addr(3, A_ADAPT), 1)
    case.write(adapt_addr(3, A_BINS), bins_value([(4, 1), (8, 2), (12, 3)]))
    write_bytes(case, adapt_addr(3, A_BINS), MASK32, 0x8)
    case.read(adapt_addr(3, A_BINS), bins_value([(4, 1), (8, 2), (28, 15)]))
    write_bytes(case, adapt_addr(3, A_BINS), 0, 0x3)
    case.read(adapt_addr(3, A_BINS), bins_value([(0, 0), (0, 2), (28, 15)]))

    # commits: context 0 adaptive, context 1 with ADAPT clear and every bin
    # field at its top
    link0 = Link(case, 2, [QAM16, QPSK], 18.0, length)
    link1 = Link(case, 1, [QAM64], 20.0, length)
    setting0 = Adaptive(6, 1, spread_thresholds(tone_metrics(case, link0)), [(16, 2), (2, 0), (9, 4)])
    setting0 = setting0.fit(build, link0.nss)
    setting1 = Adaptive(3, 2, [THRESH_FIELD] * 3, [(0x1F, 0xF)] * 3, on=False)
    program_adaptive(case, 0, link0, setting0, base=0, arm_gen=0)
    case.program(1, link1, k=setting1.k, m=setting1.m, base=length)
    case.write(adapt_addr(1, A_ADAPT), 0)
    case.arm(1, 0)
    case.apb_post("configured")
    case.wait_ready(0, 0)
    case.wait_ready(1, 0)
    read_active(case, 0, setting0)
    read_active(case, 1, setting1)

    # a new shadow without ARM is not taken by the next write
    changed = Adaptive(setting0.k, setting0.m, [0, 0, 0], [(1, 0)] * 3)
    write_adaptive(case, 0, changed)
    case.read(adapt_addr(0, A_THRESH[1]), 0)
    read_active(case, 0, setting0)
    case.apb_post("ready")

    case.chan_wait("configured")
    case.chan_write(0, 0, link0)
    case.chan_write(1, 0, link1)
    case.vec_wait("ready")
    case.vectors(0, 0, link0, 60, last="none")
    _, y = link0.draw(1)
    case.vec_raw(0, link0.length, 0, y[0], True)
    case.vectors(1, 0, link1, 40)
    case.vec_post("first_sent")

    # counts of OK records by bin, then CNT_CLEAR
    case.apb_count("REC", case.vector_count())
    case.read(CNT_RECORDS)
    read_bin_counts(case, (0, 1))
    case.write(top.CTRL, 1)
    read_bin_counts(case)
    case.apb_post("cleared")

    # the next write of context 0 keeps its active copies
    case.chan_wait("first_sent")
    case.chan_write(0, 1, link0)
    case.vec_wait("cleared")
    case.vectors(0, 1, link0, 30)
    case.apb_count("REC", case.vector_count())
    read_active(case, 0, setting0)
    return adapt_finish(case, top.ST_RANGE)


# ----------------------------------------------------------------------------
# Adaptive reset, metric limits and slot counts at READY
# ----------------------------------------------------------------------------
def read_adaptive_reset(case, contexts=range(top.NCTX)):
    """Every adaptive register of the contexts at its reset value, 0."""
    for ctx in contexts:
        for offset in A_SHADOW + A_READ_ONLY:
            case.read(adapt_addr(ctx, offset), 0)


def adapt_reset_every_register(name, build=top.DEFAULT):
    """Every adaptive register of every context read at 0 right after reset, at power-on and mid-traffic.

    Before the mid-traffic reset every context holds a committed adaptive
    mode, a different shadow and counts in every bin, and contexts 0 and 2
    hold an ARM for a write that never comes. The reset falls among
    vectors of all four contexts. After it, context 1 is written with its
    mode alone, so its records carry bin 0, and context 3 is set up again
    with bins of its own.
    """
    case = Case(name, build)
    length = min(16, build.tones // top.NCTX)
    read_adaptive_reset(case)

    # committed modes with every bin in use
    specs, _ = rate_links(case, RATE_SHAPES, length)
    for ctx, (link, setting) in enumerate(specs):
        used = np.unique(setting.tone_modes(tone_metrics(case, link))[0])
        if len(used) != adapt.NBIN:
            raise top.CaseError(f"{name}: context {ctx} leaves bins {sorted(set(range(4)) - set(used))} empty")
    adapt_setup(case, specs)
    parts = [plain_items(case, ctx, 0, link, 2 * length, last=length,
                         tones=case.rng.permutation(np.tile(np.arange(length), 2)))
             for ctx, (link, _) in enumerate(specs)]
    for item in shuffle_contexts(case, parts):
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"])
    case.apb_count("REC", case.vector_count())
    read_bin_counts(case)

    # new shadows, unlike the active copies, and two pending ARMs
    for ctx, (link, setting) in enumerate(specs):
        read_active(case, ctx, setting)
        shadow = Adaptive(setting.k, setting.m, [t + 3 for t in setting.thresh[::-1]], setting.bins[::-1])
        write_adaptive(case, ctx, shadow)
        case.read(adapt_addr(ctx, A_THRESH[0]), shadow.thresh[0])
        case.read(adapt_addr(ctx, A_BINS), bins_value(shadow.bins))
    for ctx in (0, 2):
        case.arm(ctx, 1)
    case.apb_post("shadowed")

    # reset among the vectors of every context
    case.vec_wait("shadowed")
    parts = [plain_items(case, ctx, 0, link, 60, last=20) for ctx, (link, _) in enumerate(specs)]
    for index, item in enumerate(shuffle_contexts(case, parts)):
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"])
        if index == 120:
            case.vec_post("mid")
    case.reset_after = ("mid", build.latency // 2)
    case.apb_count("REC", case.vector_count())
    case.orders = 1
    case.next_phase()

    read_adaptive_reset(case)
    for ctx in range(top.NCTX):
        case.read(ctx_addr(ctx, top.R_ARM), 0)
    plain = specs[1][0]
    case.program(1, plain, k=4, m=1, base=length, arm_gen=0)
    link = specs[3][0]
    metrics = tone_metrics(case, link)
    setting = Adaptive(6, 0, spread_thresholds(metrics, (0.2, 0.5, 0.8)), [(2, 2), (16, 0), (1, 5)])
    setting = setting.fit(build, link.nss)
    program_adaptive(case, 3, link, setting, base=3 * length, arm_gen=0)
    case.apb_post("configured")
    case.wait_ready(1, 0)
    case.wait_ready(3, 0)
    case.apb_post("ready")
    case.chan_wait("configured")
    case.chan_write(1, 0, plain)
    case.chan_write(3, 0, link)
    case.vec_wait("ready")
    parts = [plain_items(case, 1, 0, plain, 40, last=20), plain_items(case, 3, 0, link, 40, last=20)]
    for item in shuffle_contexts(case, parts):
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"])
    case.apb_count("REC", case.vector_count())
    read_active(case, 1, RESET_ADAPTIVE)
    read_active(case, 3, setting)
    return adapt_finish(case)


def floor_channel(case, length, rows):
    """Tones of five kinds in turn: column 0 zero, column 1 zero, both zero, equal columns and i.i.d."""
    h = gen.iid_channel(case.rng, length, nrx=rows)[:, :, : case.build.nss_max]
    kind = np.arange(length) % 5
    h[kind == 0, :, 0] = 0
    h[kind == 1, :, 1] = 0
    h[kind == 2, :, :2] = 0
    h[kind == 3, :, 1] = h[kind == 3, :, 0]
    return h


def adapt_floor_metric(name, build=top.DEFAULT):
    """Tones at the smallest metric the store can hold, against thresholds of 0, 1 and one LSB apart.

    A zero column keeps r~_pp at sigma in level units, and at the N0 floor
    that is the smallest metric of any tone: 5 for 4096-QAM and 40 for
    64-QAM. A metric of 0 cannot occur. The 64-QAM value lies exactly on a
    rounding boundary (39.5 rounded up). Contexts 0 and 1 hold a 4096-QAM
    and QPSK channel, contexts 2 and 3 a 64-QAM and 16-QAM one, and each
    pair places its floor tones on both sides of a threshold.
    """
    case = Case(name, build)
    length = min(30, build.tones // top.NCTX)
    rows = min(4, build.nrx_max)
    deep = Link(case, 2, [QAM4096, QPSK], 60.0, length, h=floor_channel(case, length, rows))
    tie = Link(case, 2, [QAM64, QAM16], 60.0, length, h=floor_channel(case, length, rows))
    floors = []
    for link in (deep, tie):
        metrics = tone_metrics(case, link, n0=top.N0_MIN)
        floor = int(np.min(metrics))
        if np.any(metrics[0::5] != floor) or np.any(metrics[2::5] != floor) or np.min(metrics[1::5]) <= floor:
            raise top.CaseError(f"{name}: the zero-column tones are not alone at the floor metric")
        floors.append(floor)
    deep_floor, tie_floor = floors
    level = (fd.noise_terms(top.N0_MIN)[0] << fq.SIGMA_SHIFT) * fq.STEP[QAM64]
    if level % (1 << 20) != 1 << 19 or (level + (1 << 19)) >> 20 != tie_floor:
        raise top.CaseError(f"{name}: the 64-QAM floor metric is not on a rounding tie")
    shapes = [
        (deep, (16, 1), [1, 0, deep_floor + 1], [(12, 2), (3, 0), (8, 4)]),
        (deep, (2, 0), [deep_floor, deep_floor + 1, THRESH_FIELD], [(16, 3), (1, 0), (4, 1)]),
        (tie, (8, 2), [1, tie_floor, tie_floor + 1], [(6, 1), (16, 4), (2, 0)]),
        (tie, (4, 4), [0, tie_floor + 1, THRESH_FIELD], [(9, 0), (1, 2), (16, 1)]),
    ]
    for ctx, (link, (k, m), thresh, bins) in enumerate(shapes):
        setting = Adaptive(k, m, thresh, bins).fit(build, link.nss)
        program_adaptive(case, ctx, link, setting, base=ctx * length, arm_gen=0, n0=top.N0_MIN)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, (link, *_) in enumerate(shapes):
        case.chan_write(ctx, 0, link)
    for ctx in range(top.NCTX):
        case.wait_ready(ctx, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    parts = []
    for ctx, (link, *_) in enumerate(shapes):
        tones = np.concatenate([np.arange(length), np.arange(0, length, 5), case.rng.integers(0, length, 50)])
        parts.append(plain_items(case, ctx, 0, link, len(tones), last=40, tones=case.rng.permutation(tones)))
    for item in shuffle_contexts(case, parts):
        case.vec_raw(item["ctx"], item["tone"], item["gen"], item["y"], item["tlast"], lanes=item["lanes"])
    return adapt_finish(case)


def full_scale_channel(case, length, rows):
    """Tones of four kinds in turn, at full scale and below.

    The kinds are every sample at -2^15 on both parts, random signs at
    2^15 - 1, random signs at half scale, and i.i.d. at four times unit power.
    """
    scale = ((1 << 15) - 1) / float(1 << gen.FRAC_BITS)
    shape = (length, rows, case.build.nss_max)
    signs = case.rng.choice([-1.0, 1.0], shape + (2,))
    kind = np.arange(length) % 4
    h = 4.0 * gen.iid_channel(case.rng, length, nrx=rows)[:, :, : case.build.nss_max]
    h[kind == 0] = -(1 << 15) / float(1 << gen.FRAC_BITS) * (1 + 1j)
    h[kind == 1] = scale * (signs[kind == 1, ..., 0] + 1j * signs[kind == 1, ..., 1])
    h[kind == 2] = 0.5 * scale * (signs[kind == 2, ..., 0] + 1j * signs[kind == 2, ..., 1])
    return h


def adapt_full_scale_metric(name, build=top.DEFAULT):
    """The largest metrics of full-scale channels against thresholds of 2^23 - 1 and 2^23 - 2.

    A one-stream QPSK tone whose every sample is -2^15 on both parts, on
    every antenna and at the largest N0, gives the largest metric a tone
    can have (about 6.6 x 10^6), so no tone reaches the saturated 2^23 - 1.
    Contexts 0 and 1 take that metric as a threshold and as a threshold one
    LSB above. Context 2 has the same channel at a smaller N0 with T1 of 0,
    and context 3 four streams with the top thresholds around its median.
    """
    case = Case(name, build)
    length = 16
    nrx = build.nrx_max
    top_field = THRESH_FIELD
    channel = full_scale_channel(case, length, nrx)
    n0_top = MASK32
    n0_mid = 1 << 20
    single = Link(case, 1, [QPSK], 20.0, length, h=channel, nrx=nrx)
    wide = Link(case, 4, [QPSK] * 4, 20.0, length, h=channel, nrx=nrx)
    metrics = tone_metrics(case, single, n0=n0_top)
    highest = int(np.max(metrics))
    second = int(np.max(metrics[metrics < highest]))
    if np.any(metrics[0::4] != highest) or highest >= top_field - 1:
        raise top.CaseError(f"{name}: the full-scale tones do not give the largest metric")
    wide_median = int(np.median(tone_metrics(case, wide, n0=n0_top)))
    shapes = [
        (single, n0_top, (16, 0), [top_field, top_field - 1, highest], [(2, 1), (12, 2), (1, 0)]),
        (single, n0_top, (1, 2), [second, highest + 1, top_field - 1], [(9, 0), (4, 2), (16, 1)]),
        (single, n0_mid, (8, 1), [0, top_field - 1, top_field], [(3, 2), (16, 0), (1, 1)]),
        (wide, n0_top, (4, 2), [top_field - 1, wide_median, top_field], [(16, 8), (1, 3), (6, 0)]),
    ]
    for ctx, (link, n0, (k, m), thresh, bins) in enumerate(shapes):
        setting = Adaptive(k, m, thresh, bins).fit(build, link.nss)
        program_adaptive(case, ctx, link, setting, base=ctx * length, arm_gen=0, n0=n0, clip=100)
    case.apb_post("configured")
    case.chan_wait("configured")
    for ctx, (link, *_) in enumerate(shapes):
        case.chan_write(ctx, 0, link)
    for ctx in range(top.NCTX):
        case.wait_ready(ctx, 0)
    case.apb_post("ready")
    case.vec_wait("ready")
    low, high = -(1 << 15), (1 << 15) - 1
    for ctx, (link, *_) in enumerate(shapes):
        for tone in range(length):
            corners = case.rng.choice([low, high], (nrx, 2))
            case.vec_raw(ctx, tone, 0, corners, lanes=nrx)
            case.vec_raw(ctx, tone, 0, np.full((nrx, 2), low), lanes=nrx)
        case.vectors(ctx, 0, link, 30)
    return adapt_finish(case)


def adapt_slot_first_ready(name, build=top.DEFAULT):
    """The slot count of the last tone of a write read in the first cycle of READY, over four rewrites.

    The vector at the head of the stream is for tone LENGTH - 1 of the next
    generation, so it is held until its write is READY and is accepted in
    the first cycle of READY. Every vector behind it follows back to back
    with the wait of the slots before it. The rewrites move tone LENGTH - 1
    between one and two slots: T1 at its metric and then one LSB above,
    ADAPT clear at K 16, and T1 of 0 with K1 of 2.
    """
    case = Case(name, build)
    length = 16
    last = length - 1
    link = Link(case, 2, [QAM16, QAM16], 18.0, length)
    metrics = tone_metrics(case, link)
    edge = int(metrics[last])
    unused = [THRESH_FIELD, THRESH_FIELD]
    settings = [
        Adaptive(4, 1, [edge] + unused, [(12, 2), (1, 0), (16, 4)]),
        Adaptive(4, 1, [edge + 1] + unused, [(12, 2), (1, 0), (16, 4)]),
        Adaptive(16, 2, [edge] + unused, [(2, 0), (1, 0), (3, 4)], on=False),
        Adaptive(16, 0, [0] + unused, [(2, 3), (16, 0), (16, 4)]),
    ]
    pacer = SlotPacer(case)
    for gen_, setting in enumerate(settings):
        setting = setting.fit(build, link.nss)
        if gen_:
            case.apb_wait(f"admitted{gen_ - 1}")
        program_adaptive(case, 0, link, setting, arm_gen=gen_)
        case.apb_post(f"armed{gen_}")

        # every write but the first waits for the vectors of the one before
        case.chan_wait(f"armed{gen_}")
        if gen_:
            case.chan_wait(f"sent{gen_ - 1}")
        timed_write(case, 0, gen_, link, f"write{gen_}", waits=gen_ > 0)

        pacer.set_tones(0, setting.tone_modes(metrics)[1])
        pacer.pause()
        tones = np.concatenate([[last, last, last - 1, last], case.rng.integers(0, length, 20), [last]])
        items = plain_items(case, 0, gen_, link, len(tones), tones=tones)
        for index, item in enumerate(items):
            pacer.send_item(item)
            if index == 0:
                case.vec_post(f"admitted{gen_}")
        ready_check(case, f"write{gen_}", f"admitted{gen_}", length)
        case.vec_post(f"sent{gen_}")
    case.orders = 1
    return adapt_finish(case)


def adapt_cnt_bin_cycle(name, build=top.DEFAULT):
    """The cycle from which CNT_BINb reads a record sent in cycle L, and CNT_CLEAR beside its event.

    The timing is that of ``cnt_records_cycle``: the host posts ``go`` in
    cycle c, the vector is accepted in c + 1 and its record leaves in
    L = c + 1 + LATENCY, so the send is an event of cycle L + 1. A read with
    cycle 2 in L + 2 returns the bin count before it and one in L + 3 the
    count after it, each step on a tone of another bin. A CNT_CLEAR write
    whose cycle 2 is L + 1 leaves the bin count at 0, and one whose cycle 2
    is L leaves it at 1 while the admission of cycle c + 2 is cleared.
    """
    case = Case(name, build)
    link = Link(case, 2, [QAM16, QPSK], 18.0, 16)
    metrics = tone_metrics(case, link)
    setting = Adaptive(2, 0, spread_thresholds(metrics), [(1, 1), (3, 2), (4, 0)]).fit(build, link.nss)
    bins = setting.tone_modes(metrics)[0]
    tone_of = [int(np.flatnonzero(bins == b)[0]) for b in range(adapt.NBIN)]
    latency = build.latency
    adapt_setup(case, [(link, setting)])

    def one_vector(tag, b, order=None):
        case.vec_wait(f"go_{tag}")
        if order is not None:
            case.vec.append(("O", order))
        case.vec_pace(0)
        _, y = link.draw(1, np.array([tone_of[b]]))
        case.vec_raw(0, tone_of[b], 0, y[0], True)
        case.vec_post(f"sent_{tag}")
        case.cycles(f"go_{tag}", f"sent_{tag}", 1, 1)

    def go(tag):
        case.apb_count("REC", case.vector_count())
        case.idle(8)
        case.apb_post(f"go_{tag}")

    # CNT_CLEAR one cycle ahead of the send event. The model takes the clear
    # before the vector, so these counts are given from the counter rule.
    go("clear_early")
    case.idle(latency - 2)
    case.write(top.CTRL, 1)
    case.apb_post("cleared_early")
    case.apb_count("REC", case.vector_count() + 1)
    spec_read(case, adapt_addr(0, A_CNT_BIN[1]), 1)
    spec_read(case, CNT_RECORDS, 1)
    spec_read(case, CNT_VECTORS, 0)
    spec_read(case, ctx_addr(0, top.R_CNT_CTX), 0)
    one_vector("clear_early", 1, order="cleared_early")

    # the model's counts meet the design's again
    case.write(top.CTRL, 1)
    read_bin_counts(case, (0,))

    # CNT_CLEAR in the cycle of the send event
    go("clear_same")
    case.idle(latency - 1)
    case.apb_model_order("sent_clear_same")
    case.write(top.CTRL, 1)
    case.apb_count("REC", case.vector_count() + 1)
    case.read(adapt_addr(0, A_CNT_BIN[2]), 0)
    case.read(CNT_RECORDS, 0)
    case.read(CNT_VECTORS, 0)
    one_vector("clear_same", 2)

    # reads on either side of the count
    counts = [0] * adapt.NBIN
    for tag, cycle_two, counted, b in (("l2", 2, False, 3), ("l3", 3, True, 0), ("l4", 4, True, 1)):
        go(tag)
        case.idle(latency + cycle_two - 2)
        spec_read(case, adapt_addr(0, A_CNT_BIN[b]), counts[b] + int(counted))
        counts[b] += 1
        case.apb_count("REC", case.vector_count() + 1)
        case.idle(8)
        case.read(adapt_addr(0, A_CNT_BIN[b]), counts[b])
        one_vector(tag, b)
    case.orders = 1
    return adapt_finish(case)


ADAPT_CASES = {
    "adapt_threshold_edges": adapt_threshold_edges,
    "adapt_unordered_thresholds": adapt_unordered_thresholds,
    "adapt_rate_mixed_bins": adapt_rate_mixed_bins,
    "adapt_rate_mixed_bins_prior": adapt_rate_mixed_bins_prior,
    "adapt_bin_extremes": adapt_bin_extremes,
    "adapt_near_singular": adapt_near_singular,
    "adapt_drain_rewrite": adapt_drain_rewrite,
    "adapt_error_records": adapt_error_records,
    "adapt_prior_mismatch": adapt_prior_mismatch,
    "adapt_reset_mid_traffic": adapt_reset_mid_traffic,
    "adapt_invalid_commit": adapt_invalid_commit,
    "adapt_registers": adapt_registers,
    "adapt_reset_every_register": adapt_reset_every_register,
    "adapt_floor_metric": adapt_floor_metric,
    "adapt_full_scale_metric": adapt_full_scale_metric,
    "adapt_slot_first_ready": adapt_slot_first_ready,
    "adapt_cnt_bin_cycle": adapt_cnt_bin_cycle,
}
SCENARIOS.update(ADAPT_CASES)
SCENARIOS.update({"reduced_" + name: on_reduced(scenario) for name, scenario in ADAPT_CASES.items()})

# The K_MAX 8 corner keeps no slot table: every bin takes one slot
ADAPT_BUILDS = {
    "k8": (top.Build(2, 8, 128, 8), ["adapt_rate_mixed_bins", "adapt_threshold_edges", "adapt_bin_extremes",
                                     "adapt_invalid_commit"]),
}
SCENARIOS.update({f"{build_name}_{name}": on_build(ADAPT_CASES[name], build)
                  for build_name, (build, names) in ADAPT_BUILDS.items() for name in names})
