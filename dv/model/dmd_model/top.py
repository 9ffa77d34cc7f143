# ----------------------------------------------------------------------------
# top.py: transaction-level model of the detector ports
# ----------------------------------------------------------------------------
"""Transaction-level model of dmd_top.

The model consumes the three input scripts of a test case (APB program,
channel beats, vector beats) and predicts every record in order. Cycle
timing is not modelled: the scripts advance one operation at a time in an
order that respects their barriers, and a held vector expires (when a hold
limit is set) only once no script can make progress and its context has no
write pending or open. A case is valid when its records do not depend on
that order, which ``run_checked`` tests by replaying the scripts in several
random orders.

Script operations are tuples:

* APB: ``("W", addr, data)``, ``("E", addr, data)``, either with the
  strobes and the protection bits appended, ``("R", addr, data, mask)`` with
  ``data`` None to take the model's value, ``("F", addr, data, mask)`` for a
  read that completes with PSLVERR, ``("P", addr, data, mask)``, ``("D",
  cycles)``, ``("B", name)``, ``("A", name)``, ``("C", "CHAN" | "VEC" |
  "REC", count)``, ``("I", level)`` for the level of ``irq`` and ``("S",
  addr, data, mask)``. ``S`` is a read whose value the case gives from the
  cycles of the Interface Specification where the model, which has none,
  would differ. It is written as an ``R`` line and not compared here.
* Streams (channel, vector and prior): ``("T", tuser, tlast, tdata)`` for a beat, ``("G", cycles)``,
  ``("P", low, high)``, ``("A", name)`` and ``("B", name)``. ``P`` gives the
  testbench the wait of the next beat and is no operation here.
* Any script: ``("O", name)`` waits like ``("A", name)`` in the model only and
  is not written to the case files. It gives the model the order that the
  testbench reaches by cycle alignment, for a case that places two operations
  in chosen cycles.

Each stored tone keeps the bin, K and M that the active mode of its context
gives it when the write commits (``adapt.py``), and every vector that reads
its entry is detected with them. ``Record.slots`` is the vector's slot count,
and ``channel_tone_modes`` gives a case script the same tone modes before the
model runs.

The prior stream's beats enter a FIFO of ``PRIOR_DEPTH`` beats, so its script
stops while the FIFO is full. A beat is marked as a repeat when it is
accepted, if its tag and data equal those of the beat accepted last since
reset. A vector with PRIOR set waits while the FIFO is empty. A head beat is
late while the owed count is not zero or its tag equals a firm entry of the
late list, and it is dropped as soon as it is there, so the head the model
shows a vector is never late. A head beat that repeats or equals the oldest
entry while that entry is weak is suspect and is never refused. Weak entries
are always older than firm ones. Any other mismatched head beat is
refused once and stays, marked, and the next vector with PRIOR set consumes
it, matching or not. ``Model.pairing`` holds, per vector, what it did at the
head (``-``, ``T``, ``K``, ``M`` or ``N``) and the late beats dropped after
it, which count against the latest vector with PRIOR set.
"""

import random
from dataclasses import dataclass

import numpy as np

from . import adapt as ad
from . import fixed_det as fd
from . import fixed_qrd as fq

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
NCTX = 4
NRX_MAX = 8
NRX_LIMIT = 8
LABEL_BITS = 12
STAT_MAX = 0xFFFF
MASK32 = 0xFFFFFFFF

EMPTY, READY, DRAIN, WRITE = 0, 1, 2, 3
OK, NOCHAN, STALE, RANGE, HOLD, PRIOR = 0, 1, 2, 3, 4, 5

ST_NOCHAN, ST_STALE, ST_RANGE, ST_HOLD, ST_CHAN, ST_MODE, ST_PRIOR = (1 << i for i in range(7))
ST_FIELDS = 0x7F
STATUS_OF_RECORD = {NOCHAN: ST_NOCHAN, STALE: ST_STALE, RANGE: ST_RANGE, HOLD: ST_HOLD, PRIOR: ST_PRIOR}
COUNTER_OF_RECORD = {NOCHAN: "nochan", STALE: "stale", RANGE: "range", HOLD: "hold", PRIOR: "prior"}

# prior stream: FIFO depth, late list entries, owed count limit, the PRIOR bit
# of a vector tuser and the gain range
PRIOR_DEPTH = 4
LATE_DEPTH = 4
OWED_MAX = 0xFFFF
VEC_PRIOR_BIT = 15
GAIN_W = 18
GAIN_MAX = (1 << GAIN_W) - 1

# global register offsets
ID, BUILD, LATENCY, CTRL, STATUS, IRQ_ENABLE, HOLD_LIMIT = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018
COUNTERS = {
    0x020: "vectors",
    0x024: "records",
    0x028: "writes",
    0x02C: "nochan",
    0x030: "stale",
    0x034: "range",
    0x038: "hold",
    0x03C: "chan",
    0x040: "mode",
    0x044: "saturated",
    0x048: "clipped",
    0x04C: "prior",
}
ID_VALUE = 0x444D4401

# context register offsets
CTX_BASE, CTX_STRIDE = 0x100, 0x40
R_MODE, R_N0, R_LLR, R_LABEL0, R_LABEL1, R_STORE, R_ARM = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18
R_STATE, R_SIGMA, R_DERIVED, R_ACTIVE_MODE, R_ACTIVE_N0, R_CNT_CTX = 0x1C, 0x20, 0x24, 0x28, 0x2C, 0x30
R_NRX, R_ACTIVE_NRX, R_PRIOR_GAIN = 0x34, 0x38, 0x3C
SHADOW_MASK = {
    R_MODE: 0x1FF77777,
    R_N0: MASK32,
    R_LLR: 0x00017FFF,
    R_LABEL0: MASK32,
    R_LABEL1: 0x0FFFFFFF,
    R_STORE: 0x0FFF07FF,
    R_ARM: 0x00000031,
    R_NRX: 0x0000000F,
}
SHADOW_RESET = {
    R_MODE: 0x00100001,
    R_N0: 0x00000100,
    R_LLR: 0x00007F10,
    R_LABEL0: 0x76543210,
    R_LABEL1: 0x0000BA98,
    R_STORE: 0x00400000,
}
ACTIVE_FIELDS = (R_MODE, R_N0, R_LLR, R_LABEL0, R_LABEL1, R_STORE, R_NRX)
N0_MIN = 16

# adaptive context register offsets
ADAPT_BASE, ADAPT_STRIDE = 0x200, 0x40
R_ADAPT, R_THRESH1, R_THRESH2, R_THRESH3, R_BINS = 0x00, 0x04, 0x08, 0x0C, 0x10
R_ACTIVE_ADAPT, R_ACTIVE_THRESH1, R_ACTIVE_THRESH2, R_ACTIVE_THRESH3, R_ACTIVE_BINS = 0x14, 0x18, 0x1C, 0x20, 0x24
R_CNT_BIN0, R_CNT_BIN1, R_CNT_BIN2, R_CNT_BIN3 = 0x28, 0x2C, 0x30, 0x34
R_THRESH = (R_THRESH1, R_THRESH2, R_THRESH3)
R_CNT_BIN = (R_CNT_BIN0, R_CNT_BIN1, R_CNT_BIN2, R_CNT_BIN3)
ADAPT_SHADOW_MASK = {
    R_ADAPT: 0x00000001,
    R_THRESH1: ad.THRESH_MASK,
    R_THRESH2: ad.THRESH_MASK,
    R_THRESH3: ad.THRESH_MASK,
    R_BINS: 0x1FF7FDFF,
}
# an active copy sits 0x14 above its shadow field
ADAPT_ACTIVE_OFFSET = R_ACTIVE_ADAPT - R_ADAPT

# The adaptive fields share the context's shadow and active dicts, keyed by
# their address offset from the context block so that they never meet an
# offset of the block itself.
ADAPT_KEY = ADAPT_BASE - CTX_BASE

# latency budget in cycles
# ingress: store address register, then the RAM read
LAT_STORE_READ = 3
LAT_INGRESS = 1 + LAT_STORE_READ
# the rotation takes one more cycle above four antennas
LAT_ROTATION = 4
LAT_ROTATION_WIDE = 5
LAT_ENUMERATE = 8
LAT_GATHER = 2
LAT_UPDATE = 2
# a later stage starts its diagonal multiples in the last update cycle of the one before
LAT_OVERLAP = 1
LAT_LLR = 10
LAT_OUTPUT = 1


class CaseError(RuntimeError):
    """The scripts contradict the model (a broken or timing-dependent case)."""


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Build:
    """Build parameters of the design."""

    nss_max: int = 4
    k_max: int = 16
    tones: int = 2048
    llr_w: int = 8
    nrx_max: int = NRX_MAX

    def __post_init__(self):
        if not self.nss_max <= self.nrx_max <= NRX_LIMIT:
            raise ValueError(f"NRX_MAX must lie in NSS_MAX..{NRX_LIMIT}")

    @property
    def par(self):
        return min(self.k_max, 8)

    @property
    def latency(self):
        select = (self.par - 1).bit_length() + (2 if self.k_max > 8 else 0)
        stage1 = LAT_ENUMERATE + LAT_GATHER + select + LAT_UPDATE
        stage = LAT_ENUMERATE - LAT_OVERLAP + select + LAT_GATHER + select + LAT_UPDATE
        rotation = LAT_ROTATION_WIDE if self.nrx_max > 4 else LAT_ROTATION
        return LAT_INGRESS + rotation + stage1 + (self.nss_max - 1) * stage + LAT_LLR + LAT_OUTPUT

    @property
    def qr_elements(self):
        return -(-self.nrx_max // 4)

    @property
    def qr_latency(self):
        """Cycles from a tone's entry into the QR unit to its store write, without the frame wait."""
        return 19 * self.nrx_max + 2 * self.qr_elements + 40 * self.nss_max - 7

    @property
    def rec_data_w(self):
        bits = self.nss_max * LABEL_BITS * (self.llr_w + 1)
        return (bits + 7) // 8 * 8

    @property
    def rec_user_w(self):
        return 2 + 11 + 2 + 3 + 3 * 16 + 2

    @property
    def config_name(self):
        if self == Build():
            return "default"
        if self == REDUCED:
            return "reduced"
        return f"custom {self.nss_max} {self.k_max} {self.tones} {self.llr_w} {self.nrx_max}"

    @property
    def prior_data_w(self):
        return self.nss_max * LABEL_BITS * self.llr_w

    def build_register(self):
        return (
            (self.nss_max & 7)
            | (self.nrx_max & 0xF) << 4
            | (self.k_max & 0x1F) << 8
            | (self.tones & 0xFFF) << 16
            | (self.llr_w & 0xF) << 28
        )

    def shadow_reset(self):
        """Reset value of every shadow register, NRX being NRX_MAX."""
        adaptive = {ADAPT_KEY + offset: 0 for offset in ADAPT_SHADOW_MASK}
        return {**SHADOW_RESET, R_NRX: self.nrx_max, **adaptive}


DEFAULT = Build()
REDUCED = Build(2, 4, 128, 8)

# the named builds of streams and antennas run on the reduced build's other parameters
ANTENNA_BUILDS = {
    f"ss{nss}_rx{nrx}": Build(nss, 4, 128, 8, nrx) for nss, nrx in ((1, 1), (2, 3), (4, 5), (4, 4), (1, 8))
}


# ----------------------------------------------------------------------------
# Field helpers
# ----------------------------------------------------------------------------
def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def tuser_fields(tuser):
    """``(ctx, tone, gen)`` of a channel or vector tuser."""
    return field(tuser, 0, 2), field(tuser, 2, 11), field(tuser, 13, 2)


def make_tuser(ctx, tone, gen, prior=False):
    """Channel, vector or prior tuser; ``prior`` sets the PRIOR bit of a vector."""
    return (ctx & 3) | (tone & 0x7FF) << 2 | (gen & 3) << 13 | int(bool(prior)) << VEC_PRIOR_BIT


def prior_gain(n0, llr_scale):
    """G of an N0 and LLR_SCALE (Algorithm Specification, section 9.1)."""
    factor = fd.noise_terms(n0)[2] * llr_scale
    return GAIN_MAX if factor == 0 else min(GAIN_MAX, (1 << 32) // factor)


def prior_llrs(tdata, build):
    """A priori LLRs ``(NSS_MAX, 12)`` of a prior beat, in the record's layout."""
    width = build.llr_w
    out = np.zeros((build.nss_max, LABEL_BITS), dtype=np.int64)
    for s in range(build.nss_max):
        for b in range(LABEL_BITS):
            raw = field(tdata, (LABEL_BITS * s + b) * width, width)
            out[s, b] = raw - (1 << width) if raw >> (width - 1) else raw
    return out


def prior_word(llrs, build):
    """Prior beat of ``(NSS_MAX, 12)`` LLRs, the inverse of ``prior_llrs``."""
    width = build.llr_w
    word = 0
    for s in range(build.nss_max):
        for b in range(LABEL_BITS):
            word |= (int(llrs[s][b]) & ((1 << width) - 1)) << ((LABEL_BITS * s + b) * width)
    return word


def samples_of(tdata, lanes=NRX_MAX):
    """Complex samples of the ``lanes`` lanes of a beat as ``(lanes, 2)`` ints."""
    out = np.zeros((lanes, 2), dtype=np.int64)
    for r in range(lanes):
        for part in (0, 1):
            raw = field(tdata, 32 * r + 16 * part, 16)
            out[r, part] = raw - (1 << 16) if raw & 0x8000 else raw
    return out


def beat_of(samples):
    """Beat of complex samples ``(lanes, 2)``, lane 0 in the low bits."""
    word = 0
    for r in range(len(samples)):
        for part in (0, 1):
            word |= (int(samples[r][part]) & 0xFFFF) << (32 * r + 16 * part)
    return word


@dataclass
class Mode:
    """Decoded view of a MODE/LLR/LABEL/STORE/N0 register set."""

    nss: int
    mods: tuple
    k: int
    m: int
    n0: int
    llr_scale: int
    clip: int
    label_map: tuple
    label_inv: tuple
    base: int
    length: int
    nrx: int = 4
    ext: int = 0
    adapt: ad.Adapt = ad.Adapt()

    @classmethod
    def of(cls, regs):
        mode = regs[R_MODE]
        label = regs[R_LABEL0] | (regs[R_LABEL1] & 0xFFFF) << 32
        bin_k, bin_m = ad.bins_fields(regs.get(ADAPT_KEY + R_BINS, 0))
        adapt = ad.Adapt(
            on=regs.get(ADAPT_KEY + R_ADAPT, 0) & 1,
            thresh=tuple(regs.get(ADAPT_KEY + offset, 0) for offset in R_THRESH),
            bin_k=bin_k,
            bin_m=bin_m,
        )
        return cls(
            nss=field(mode, 0, 3),
            mods=tuple(field(mode, 4 + 4 * i, 3) for i in range(4)),
            k=field(mode, 20, 5),
            m=field(mode, 25, 4),
            n0=regs[R_N0],
            llr_scale=field(regs[R_LLR], 0, 8),
            clip=field(regs[R_LLR], 8, 7),
            label_map=tuple(field(label, 4 * k, 4) for k in range(LABEL_BITS)),
            label_inv=tuple(field(regs[R_LABEL1], 16 + k, 1) for k in range(LABEL_BITS)),
            base=field(regs[R_STORE], 0, 11),
            length=field(regs[R_STORE], 16, 12),
            nrx=field(regs.get(R_NRX, 4), 0, 4),
            ext=field(regs[R_LLR], 16, 1),
            adapt=adapt,
        )

    @property
    def gain(self):
        return prior_gain(self.n0, self.llr_scale)

    def tone_modes(self, rdiag):
        """Metric, bin, K and M of tones stored with ``rdiag`` under this mode."""
        return self.adapt.tone_modes(rdiag, self.nss, self.k, self.m)


# ----------------------------------------------------------------------------
# Adaptive setting of a case
# ----------------------------------------------------------------------------
def adapt_addr(ctx, offset):
    """Address of a register of the adaptive block of context ``ctx``."""
    return ADAPT_BASE + ADAPT_STRIDE * ctx + offset


def bin_counter_addrs(ctx=None):
    """Addresses of CNT_BIN0..3 of one context, or of every context."""
    contexts = range(NCTX) if ctx is None else (ctx,)
    return [adapt_addr(c, offset) for c in contexts for offset in R_CNT_BIN]


def adapt_registers(setting):
    """Shadow registers ``{offset: value}`` of an ``adapt.Adapt`` setting."""
    values = {R_ADAPT: int(setting.on) & 1, R_BINS: ad.bins_value(setting.bin_k, setting.bin_m)}
    for offset, threshold in zip(R_THRESH, setting.thresh):
        values[offset] = int(threshold) & ad.THRESH_MASK
    return dict(sorted(values.items()))


def channel_tone_modes(build, h_int, nss, mods, n0, k, m, setting=ad.Adapt(), nrx=None):
    """Metric, bin, K and M that a write of ``h_int`` ``(n, rows, P, 2)`` stores.

    A case script can take each tone's slots from it before the model runs.
    ``nrx`` defaults to NRX_MAX, the reset value.
    """
    h = np.asarray(h_int, dtype=np.int64)
    wide = np.zeros((h.shape[0], build.nrx_max, build.nss_max, 2), dtype=np.int64)
    wide[:, : h.shape[1], : h.shape[2]] = h
    nrx = build.nrx_max if nrx is None else nrx
    entry = fq.qr_entry(wide, nss, list(mods), fd.noise_terms(n0)[0], nrx=nrx)
    return setting.tone_modes(entry["rdiag"], nss, k, m)


@dataclass
class Context:
    """Per-context state of the model."""

    shadow: dict
    active: dict
    arm: int = 0
    last_gen: int = None
    state: int = EMPTY
    gen: int = 0
    failed: bool = False
    failed_gen: int = 0
    count: int = 0
    pkt_vectors: int = 0
    pkt_errors: int = 0
    pkt_saturated: int = 0
    bin_counts: list = None

    def __post_init__(self):
        if self.bin_counts is None:
            self.bin_counts = [0] * ad.NBIN


@dataclass
class Record:
    """One record before and after detection."""

    ctx: int
    tone: int
    gen: int
    last: int
    status: int
    mode: Mode = None
    entry: dict = None
    y: np.ndarray = None
    llr: np.ndarray = None
    hard: np.ndarray = None
    saturated: int = 0
    clipped: int = 0
    stats: tuple = (0, 0, 0)
    key: tuple = ()
    prior: np.ndarray = None
    tone_mode: tuple = None

    @property
    def bin(self):
        """Bin of the record: its tone's when detected, else 0."""
        return self.tone_mode[0] if self.status == OK and self.tone_mode is not None else 0

    @property
    def slots(self):
        """Slots of the vector: its tone's when it read its entry, else one."""
        return int(ad.tone_slots(self.tone_mode[1])) if self.tone_mode is not None else 1


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
class Model:
    """State of the detector between script operations."""

    def __init__(self, build=DEFAULT):
        self.build = build
        self.reset()

    def reset(self):
        reset = self.build.shadow_reset()
        self.contexts = [Context(dict(reset), dict(reset)) for _ in range(NCTX)]
        self.status = 0
        self.irq_enable = 0
        self.hold_limit = 0
        self.counters = dict.fromkeys(COUNTERS.values(), 0)
        self.records = []
        self.pending = 0
        self.chan_beats = 0
        self.vec_beats = 0
        n = self.build.tones
        p = self.build.nss_max
        self.store = {
            "perm": np.zeros((n, p), dtype=np.int64),
            "mods": np.zeros((n, p), dtype=np.int64),
            "rdiag": np.zeros((n, p), dtype=np.int64),
            "roff": np.zeros((n, p * (p - 1) // 2, 2), dtype=np.int64),
            "qh": np.zeros((n, p, self.build.nrx_max, 2), dtype=np.int64),
        }
        self.tone_modes = {name: np.zeros(n, dtype=np.int64) for name in ("bin", "k", "m")}
        self.version = np.zeros(n, dtype=np.int64)
        self.writes = 0
        self.chin = {"state": "idle"}
        self.prior_fifo = []
        self.prior_beats = 0
        self.last_beat = None
        self.refused = False
        self.late = []
        self.owed = 0
        self.late_owner = None
        self.pairing = []

    # ------------------------------------------------------------------
    # Counters and status
    # ------------------------------------------------------------------
    def count(self, name, amount=1):
        self.counters[name] = (self.counters[name] + amount) & MASK32

    def count_bin(self, record):
        """CNT_BINb of a record with status OK."""
        if record.status == OK:
            counts = self.contexts[record.ctx].bin_counts
            counts[record.bin] = (counts[record.bin] + 1) & MASK32

    def flag(self, bit):
        self.status |= bit

    # ------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------
    def _ctx_reg(self, addr):
        if CTX_BASE <= addr < CTX_BASE + NCTX * CTX_STRIDE:
            return (addr - CTX_BASE) // CTX_STRIDE, (addr - CTX_BASE) % CTX_STRIDE
        return None, None

    @staticmethod
    def _adapt_reg(addr):
        if ADAPT_BASE <= addr < ADAPT_BASE + NCTX * ADAPT_STRIDE:
            return (addr - ADAPT_BASE) // ADAPT_STRIDE, (addr - ADAPT_BASE) % ADAPT_STRIDE
        return None, None

    def _adapt_read(self, ctx, offset):
        c = self.contexts[ctx]
        if offset in ADAPT_SHADOW_MASK:
            return c.shadow[ADAPT_KEY + offset], False
        if offset - ADAPT_ACTIVE_OFFSET in ADAPT_SHADOW_MASK:
            return c.active[ADAPT_KEY + offset - ADAPT_ACTIVE_OFFSET], False
        if offset in R_CNT_BIN:
            return c.bin_counts[R_CNT_BIN.index(offset)], False
        return 0, True

    def apb_read(self, addr):
        """``(data, error)`` of a read."""
        self.flush()
        if addr & 3:
            return 0, True
        if addr == ID:
            return ID_VALUE, False
        if addr == BUILD:
            return self.build.build_register(), False
        if addr == LATENCY:
            return self.build.latency & 0xFF, False
        if addr == CTRL:
            return 0, False
        if addr == STATUS:
            return self.status, False
        if addr == IRQ_ENABLE:
            return self.irq_enable, False
        if addr == HOLD_LIMIT:
            return self.hold_limit, False
        if addr in COUNTERS:
            return self.counters[COUNTERS[addr]], False
        ctx, offset = self._adapt_reg(addr)
        if ctx is not None:
            return self._adapt_read(ctx, offset)
        ctx, offset = self._ctx_reg(addr)
        if ctx is None:
            return 0, True
        c = self.contexts[ctx]
        if offset in SHADOW_MASK and offset != R_ARM:
            return c.shadow[offset], False
        if offset == R_ARM:
            return c.arm, False
        if offset == R_STATE:
            failed = c.failed_gen if c.failed else 0
            return c.state | c.gen << 4 | int(c.failed) << 6 | failed << 8, False
        if offset == R_SIGMA:
            return fd.noise_terms(c.shadow[R_N0])[0], False
        if offset == R_DERIVED:
            _, shift, inv = fd.noise_terms(c.shadow[R_N0])
            return shift | inv << 8, False
        if offset == R_ACTIVE_MODE:
            return c.active[R_MODE], False
        if offset == R_ACTIVE_N0:
            return c.active[R_N0], False
        if offset == R_ACTIVE_NRX:
            return c.active[R_NRX], False
        if offset == R_CNT_CTX:
            return c.count, False
        if offset == R_PRIOR_GAIN:
            return prior_gain(c.shadow[R_N0], field(c.shadow[R_LLR], 0, 8)), False
        return 0, True

    def apb_write(self, addr, data, strb=0xF):
        """Write with strobes ``strb``. Returns the error flag."""
        self.flush()
        data &= MASK32
        if addr & 3:
            return True
        if strb != 0xF:
            return self._apb_write_bytes(addr, data, strb)
        if addr == CTRL:
            if data & 1:
                self.counters = dict.fromkeys(self.counters, 0)
                for c in self.contexts:
                    c.count = 0
                    c.bin_counts = [0] * ad.NBIN
            return False
        if addr == STATUS:
            self.status &= ~data & ST_FIELDS
            return False
        if addr == IRQ_ENABLE:
            self.irq_enable = data & ST_FIELDS
            return False
        if addr == HOLD_LIMIT:
            self.hold_limit = data & 0xFFFFFF
            return False
        if addr in (ID, BUILD, LATENCY) or addr in COUNTERS:
            return True
        ctx, offset = self._adapt_reg(addr)
        if ctx is not None:
            if offset not in ADAPT_SHADOW_MASK:
                return True
            self.contexts[ctx].shadow[ADAPT_KEY + offset] = data & ADAPT_SHADOW_MASK[offset]
            return False
        ctx, offset = self._ctx_reg(addr)
        if ctx is None:
            return True
        c = self.contexts[ctx]
        if offset == R_N0:
            if data < N0_MIN:
                return True
            c.shadow[R_N0] = data
            return False
        if offset == R_ARM:
            if data & 1 and not self._arm_allowed(c, field(data, 4, 2)):
                return True
            c.arm = data & SHADOW_MASK[R_ARM]
            return False
        if offset in SHADOW_MASK:
            c.shadow[offset] = data & SHADOW_MASK[offset]
            return False
        return True

    def _apb_write_bytes(self, addr, data, strb):
        """Write with some strobes low: the bytes whose strobe is low are kept."""
        keep = sum(0xFF << (8 * i) for i in range(4) if not strb >> i & 1)
        ctx, offset = self._ctx_reg(addr)
        if addr in (ID, BUILD, LATENCY) or addr in COUNTERS:
            return True
        adapt_ctx, adapt_offset = self._adapt_reg(addr)
        if adapt_ctx is not None:
            if adapt_offset not in ADAPT_SHADOW_MASK:
                return True
            old, _ = self.apb_read(addr)
            return self.apb_write(addr, old & keep | data & ~keep)
        if addr in (CTRL, STATUS):
            # a low strobe writes zero into a write-one register, which does nothing
            return self.apb_write(addr, data & ~keep)
        if addr in (IRQ_ENABLE, HOLD_LIMIT):
            old, _ = self.apb_read(addr)
            return self.apb_write(addr, old & keep | data & ~keep)
        if ctx is None:
            return True
        if offset == R_ARM:
            if not strb & 1:
                return False
            return self.apb_write(addr, data)
        if offset == R_N0:
            raise CaseError("N0 written with some strobes low")
        if offset in SHADOW_MASK:
            old, _ = self.apb_read(addr)
            return self.apb_write(addr, old & keep | data & ~keep)
        return True

    # ------------------------------------------------------------------
    # Channel stream
    # ------------------------------------------------------------------
    @staticmethod
    def _arm_allowed(c, arm_gen):
        """An ARM may name only the next two generations after the last write."""
        return c.last_gen is None or arm_gen in ((c.last_gen + 1) & 3, (c.last_gen + 2) & 3)

    @staticmethod
    def _arm_event(c, gen, committed):
        """ARM at a commit or failure of generation ``gen``, which becomes the last write."""
        if c.arm & 1:
            arm_gen = field(c.arm, 4, 2)
            if committed and arm_gen == gen:
                c.active = dict(c.shadow)
                c.arm = 0
            elif arm_gen not in ((gen + 1) & 3, (gen + 2) & 3):
                c.arm = 0
        c.last_gen = gen

    def _fail_write(self, ctx, gen, bit, counter):
        c = self.contexts[ctx]
        self._arm_event(c, gen, committed=False)
        c.state = EMPTY
        c.failed = True
        c.failed_gen = gen
        self.flag(bit)
        self.count(counter)

    def _mode_valid(self, ctx, mode):
        b = self.build
        if mode.nss == 0 or mode.nss > b.nss_max:
            return False
        if mode.nrx == 0 or mode.nrx > b.nrx_max or mode.nrx < mode.nss:
            return False
        if any(mode.mods[n] > 5 for n in range(mode.nss)):
            return False
        if mode.k == 0 or mode.k > b.k_max:
            return False
        if mode.m > 2 * mode.nss:
            return False
        if not mode.adapt.valid(mode.nss, b.k_max):
            return False
        if mode.length == 0 or mode.base + mode.length > b.tones:
            return False
        for other, c in enumerate(self.contexts):
            if other == ctx or c.state == EMPTY:
                continue
            act = Mode.of(c.active)
            if mode.base < act.base + act.length and act.base < mode.base + mode.length:
                return False
        return True

    def _commit(self, ctx, gen):
        """Commit of a write's first beat. Returns False when refused."""
        c = self.contexts[ctx]
        armed = bool(c.arm & 1) and field(c.arm, 4, 2) == gen
        regs = c.shadow if armed else c.active
        if not self._mode_valid(ctx, Mode.of(regs)):
            self._fail_write(ctx, gen, ST_MODE, "mode")
            return False
        self._arm_event(c, gen, committed=True)
        c.state = WRITE
        c.gen = gen
        c.failed = False
        return True

    def _store_tones(self, write):
        if not write["tones"]:
            return
        mode = write["mode"]
        h = np.stack(write["tones"])
        sigma = fd.noise_terms(mode.n0)[0]
        entry = fq.qr_entry(h, mode.nss, list(mode.mods), sigma, nrx=mode.nrx)
        addr = mode.base + np.arange(write["stored"], write["stored"] + len(write["tones"]))
        for name, value in entry.items():
            self.store[name][addr] = value
        tone_modes = mode.tone_modes(entry["rdiag"])
        for name, value in self.tone_modes.items():
            value[addr] = tone_modes[name]
        self.writes += 1
        self.version[addr] = self.writes
        write["stored"] += len(write["tones"])
        write["tones"] = []

    def chan_beat(self, tuser, tlast, tdata):
        self.chan_beats += 1
        ctx, tone, gen = tuser_fields(tuser)
        chin = self.chin
        if chin["state"] == "drop":
            if (ctx, gen) == (chin["ctx"], chin["gen"]):
                if tlast:
                    self.chin = {"state": "idle"}
                return
            self.chin = chin = {"state": "idle"}
        if chin["state"] == "open":
            if (ctx, gen) != (chin["ctx"], chin["gen"]):
                self._store_tones(chin)
                self._fail_write(chin["ctx"], chin["gen"], ST_CHAN, "chan")
                self.chin = chin = {"state": "idle"}
            else:
                self._open_beat(tone, tlast, tdata)
                return

        # first beat of a write
        # the beats after an error are dropped up to the next tlast, even
        # when the failing beat carries tlast itself
        if tone != 0:
            self._fail_write(ctx, gen, ST_CHAN, "chan")
            self.chin = {"state": "drop", "ctx": ctx, "gen": gen}
            return
        if not self._commit(ctx, gen):
            self.chin = {"state": "drop", "ctx": ctx, "gen": gen}
            return
        self.chin = {
            "state": "open",
            "ctx": ctx,
            "gen": gen,
            "mode": Mode.of(self.contexts[ctx].active),
            "tone": 0,
            "beat": 0,
            "columns": [],
            "tones": [],
            "stored": 0,
        }
        self._open_beat(tone, tlast, tdata)

    def _open_beat(self, tone, tlast, tdata):
        chin = self.chin
        nss_max = self.build.nss_max
        length = chin["mode"].length
        final = chin["tone"] == length - 1 and chin["beat"] == nss_max - 1
        error = tone != chin["tone"] or bool(tlast) != final
        if error:
            self._store_tones(chin)
            self._fail_write(chin["ctx"], chin["gen"], ST_CHAN, "chan")
            self.chin = {"state": "drop", "ctx": chin["ctx"], "gen": chin["gen"]}
            return
        chin["columns"].append(samples_of(tdata, self.build.nrx_max))
        chin["beat"] += 1
        if chin["beat"] == nss_max:
            chin["tones"].append(np.stack(chin["columns"], axis=1))
            chin["columns"] = []
            chin["beat"] = 0
            chin["tone"] += 1
        if final:
            self._store_tones(chin)
            c = self.contexts[chin["ctx"]]
            c.state = READY
            self.count("writes")
            self.chin = {"state": "idle"}

    def stored_tone_mode(self, ctx, tone):
        """``(bin, K, M)`` stored for a tone of the context's active range."""
        addr = Mode.of(self.contexts[ctx].active).base + tone
        return tuple(int(value[addr]) for value in self.tone_modes.values())

    def write_open(self, ctx):
        """True while a write of the context is pending or in WRITE."""
        return self.chin["state"] == "open" and self.chin["ctx"] == ctx

    # ------------------------------------------------------------------
    # Vector stream
    # ------------------------------------------------------------------
    def prior_ready(self):
        """True when a beat can be taken. A late head never waits here."""
        return bool(self.prior_fifo)

    def prior_beat(self, tuser, tlast, tdata):
        """A prior beat accepted into the FIFO. Returns False while the FIFO is full."""
        if len(self.prior_fifo) >= PRIOR_DEPTH:
            return False
        beat = (tuser_fields(tuser), tdata)
        self.prior_fifo.append((tuser, int(tlast), tdata, beat == self.last_beat))
        self.last_beat = beat
        self.prior_beats += 1
        self._drop()
        return True

    def _late_tags(self, weak):
        return [tag for tag, entry_weak in self.late if entry_weak == weak]

    def _drop(self):
        """Late beats dropped from the head. The list is kept oldest first."""
        while self.prior_fifo:
            tag = tuser_fields(self.prior_fifo[0][0])
            if self.owed:
                # Owed beats belong to vectors older than every entry, so the
                # count drops them whatever their tag and leaves the list.
                self.owed -= 1
            elif tag in self._late_tags(weak=False):
                # the oldest equal firm entry and every older one, firm or weak
                oldest = self.late.index((tag, False))
                del self.late[: oldest + 1]
            else:
                return
            self.prior_fifo.pop(0)
            self.pairing[self.late_owner][1] += 1

    def _join_late(self, tag, expiry=False, weak=False):
        """A vector joins the list. Pushing out a firm entry at an expiry
        without a beat owes a beat."""
        if len(self.late) == LATE_DEPTH:
            _, pushed_weak = self.late.pop(0)
            if expiry and not pushed_weak:
                self.owed = min(OWED_MAX, self.owed + 1)
        self.late.append((tag, weak))

    def _oldest_weak(self, tag):
        """The oldest entry is weak and equals ``tag``."""
        return bool(self.late) and self.late[0] == (tag, True)

    def head_suspect(self):
        """The head beat repeats or equals the oldest entry while that entry
        is weak. The head is never late here."""
        tuser, _, _, repeat = self.prior_fifo[0]
        return repeat or self._oldest_weak(tuser_fields(tuser))

    def vec_decision(self, tuser):
        """``"held"`` or the record status of the vector at the head.

        A vector with PRIOR set waits for a beat (rule P1), and then the
        rules of section 5.2 give its own outcome.
        """
        if field(tuser, VEC_PRIOR_BIT, 1) and not self.prior_ready():
            return "held"
        return self.rule_decision(tuser)

    def rule_decision(self, tuser):
        """``"held"`` or the record status by the rules of section 5.2 alone."""
        ctx, _, gen = tuser_fields(tuser)
        c = self.contexts[ctx]
        if c.failed and c.failed_gen == gen:
            return NOCHAN
        if c.state == EMPTY:
            return "held"
        if c.state in (READY, DRAIN):
            if gen == c.gen:
                return OK
            if gen == (c.gen + 1) & 3:
                return "held"
            return STALE
        if gen in (c.gen, (c.gen + 1) & 3):
            return "held"
        return STALE

    def admit(self, tuser, tlast, tdata, status, beat=True):
        """Admission with ``status``. A vector with PRIOR set meets the head
        beat unless ``beat`` is False (an expiry without a beat)."""
        ctx, tone, gen = tuser_fields(tuser)
        c = self.contexts[ctx]
        record = Record(ctx, tone, gen, int(tlast), status)
        mismatch = False
        if not field(tuser, VEC_PRIOR_BIT, 1):
            self.pairing.append(["-", 0])
        elif not beat:
            record.status = status = PRIOR
            self.pairing.append(["N", 0])
            self._join_late((ctx, tone, gen), expiry=True)
        else:
            beat_user, _, beat_data, _ = self.prior_fifo[0]
            beat_tag = tuser_fields(beat_user)
            mismatch = beat_tag != (ctx, tone, gen)
            kind = "T"
            if mismatch:
                kind = "M" if self.refused or self.head_suspect() else "K"
            else:
                record.prior = prior_llrs(beat_data, self.build)

            # A beat is taken only while the owed count is zero, so only the
            # list changes. The weak entries are the beats still expected if
            # a refused beat belonged to no vector, in order.
            if kind == "K":
                self.late = [entry for entry in self.late if not entry[1]]
                self._join_late((ctx, tone, gen))
            elif self._oldest_weak(beat_tag):
                del self.late[0]
                self.late = [(entry_tag, not mismatch) for entry_tag, _ in self.late]
                self._join_late((ctx, tone, gen), weak=not mismatch)
            elif not mismatch and self.refused:
                # The refusing vector joined last, and no beat can be
                # dropped while a refused beat is at the head.
                self.late = [(self.late[-1][0], True)]
                self._join_late((ctx, tone, gen))
            elif not mismatch:
                self.late.clear()
            else:
                self.late = [entry for entry in self.late if not entry[1]]
                self._join_late((ctx, tone, gen))

            # a refused beat stays at the head for the next vector
            self.refused = kind == "K"
            if kind != "K":
                self.prior_fifo.pop(0)
            self.pairing.append([kind, 0])
        if field(tuser, VEC_PRIOR_BIT, 1):
            self.late_owner = len(self.pairing) - 1
        if status == OK:
            mode = Mode.of(c.active)
            if tone >= mode.length:
                record.status = RANGE
            else:
                addr = mode.base + tone
                record.mode = mode
                record.entry = {name: value[addr].copy() for name, value in self.store.items()}
                record.y = samples_of(tdata, self.build.nrx_max)
                record.tone_mode = tuple(int(value[addr]) for value in self.tone_modes.values())
                record.key = (tuple(vars(mode).values()), addr, int(self.version[addr]), record.tone_mode)
                if record.prior is not None:
                    record.key += (record.prior.tobytes(),)
        # a mismatch keeps the effects of the vector's own outcome but its record
        if mismatch:
            record.status = PRIOR
            record.prior = None
        if record.status != OK:
            self.flag(STATUS_OF_RECORD[record.status])
            self.count(COUNTER_OF_RECORD[record.status])
        if status == HOLD:
            c.failed = True
            c.failed_gen = gen
        self.count("vectors")
        self.count("records")
        self.count_bin(record)
        c.count = (c.count + 1) & MASK32
        self.vec_beats += 1
        self.records.append(record)
        self._drop()

    # ------------------------------------------------------------------
    # Detection, statistics and record counters
    # ------------------------------------------------------------------
    def flush(self):
        """Detect every record not yet detected and update the statistics."""
        todo = self.records[self.pending :]
        if not todo:
            return
        detect_records(todo, self.build)
        for record in todo:
            c = self.contexts[record.ctx]
            c.pkt_vectors = min(STAT_MAX, c.pkt_vectors + 1)
            c.pkt_errors = min(STAT_MAX, c.pkt_errors + (record.status != OK))
            c.pkt_saturated = min(STAT_MAX, c.pkt_saturated + record.saturated)
            if record.last:
                record.stats = (c.pkt_vectors, c.pkt_errors, c.pkt_saturated)
                c.pkt_vectors = c.pkt_errors = c.pkt_saturated = 0
            self.count("saturated", record.saturated)
            self.count("clipped", record.clipped)
        self.pending = len(self.records)


# ----------------------------------------------------------------------------
# Batch detection of records
# ----------------------------------------------------------------------------
def detect_records(records, build):
    """Fill ``llr``, ``hard``, ``saturated`` and ``clipped`` of records."""
    ok = [r for r in records if r.status == OK]
    zero_priors = np.zeros((build.nss_max, LABEL_BITS), dtype=np.int64)
    groups = {}
    for record in ok:
        groups.setdefault(record.tone_mode[1], []).append(record)
    for k, group in groups.items():
        n = len(group)
        terms = [fd.noise_terms(r.mode.n0) for r in group]
        meta = {
            "nss": np.array([r.mode.nss for r in group]),
            "k": np.full(n, k),
            "m": np.array([r.tone_mode[2] for r in group]),
            "ped_shift": np.array([t[1] for t in terms]),
            "llr_factor": np.array([t[2] * r.mode.llr_scale for t, r in zip(terms, group)]),
            "clip": np.array([r.mode.clip for r in group]),
            "label_map": np.array([r.mode.label_map for r in group]),
            "label_inv": np.array([r.mode.label_inv for r in group]),
            "priors": np.stack([r.prior if r.prior is not None else zero_priors for r in group]),
            "gain": np.array([r.mode.gain for r in group]),
            "ext": np.array([r.mode.ext if r.prior is not None else 0 for r in group]),
        }
        lattice = {name: np.stack([r.entry[name] for r in group]) for name in group[0].entry}
        y = np.stack([r.y for r in group])
        out = fd.detect(meta, lattice, lattice["qh"], y, build.llr_w, width=k)
        for i, record in enumerate(group):
            record.llr = out["llr"][i]
            record.hard = out["hard"][i]
            record.saturated = int(out["sat_count"][i])
            record.clipped = int(out["clip_count"][i])


def record_words(record, build):
    """``(tuser, tlast, tdata)`` integers of a record."""
    tuser = record.ctx | record.tone << 2 | record.gen << 13 | record.status << 15 | record.bin << 66
    if record.last:
        vectors, errors, saturated = record.stats
        tuser |= vectors << 18 | errors << 34 | saturated << 50
    tdata = 0
    if record.status == OK:
        width = build.llr_w
        hard_base = LABEL_BITS * build.nss_max * width
        for s in range(build.nss_max):
            for b in range(LABEL_BITS):
                index = LABEL_BITS * s + b
                tdata |= (int(record.llr[s, b]) & ((1 << width) - 1)) << (index * width)
                tdata |= int(record.hard[s, b]) << (hard_base + index)
    return tuser, record.last, tdata


# ----------------------------------------------------------------------------
# Script runner
# ----------------------------------------------------------------------------
class Runner:
    """Advances the four scripts against a model."""

    def __init__(self, apb, chan, vec, build=DEFAULT, order=None, prior=()):
        self.model = Model(build)
        self.scripts = {"apb": list(apb), "chan": list(chan), "vec": list(vec), "prior": list(prior)}
        self.position = dict.fromkeys(self.scripts, 0)
        self.posted = set()
        self.reads = []
        self.random = random.Random(order) if order is not None else None

    def step(self, name):
        """Run one operation of a script. Returns True on progress."""
        script = self.scripts[name]
        index = self.position[name]
        if index >= len(script):
            return False
        op = script[index]
        kind = op[0]
        model = self.model
        if kind in ("A", "O"):
            if op[1] not in self.posted:
                return False
        elif kind == "B":
            self.posted.add(op[1])
        elif kind in ("G", "D") or (kind == "P" and name != "apb"):
            pass
        elif name == "apb":
            if not self._apb(op):
                return False
        elif name == "chan":
            model.chan_beat(op[1], op[2], op[3])
        elif name == "prior":
            if not model.prior_beat(op[1], op[2], op[3]):
                return False
        else:
            decision = model.vec_decision(op[1])
            if decision == "held":
                return False
            model.admit(op[1], op[2], op[3], decision)
        self.position[name] = index + 1
        return True

    def _apb(self, op):
        model = self.model
        kind = op[0]
        if kind in ("W", "E"):
            error = model.apb_write(op[1], op[2], *op[3:4])
            if error != (kind == "E"):
                raise CaseError(f"APB write {op[1]:03x} {op[2]:08x}: PSLVERR {int(error)}, case expects {int(kind == 'E')}")
            return True
        if kind == "R":
            data, error = model.apb_read(op[1])
            if error:
                raise CaseError(f"APB read {op[1]:03x} would complete with PSLVERR")
            self.reads.append((op[1], data & op[3]))
            if op[2] is not None and (data & op[3]) != (op[2] & op[3]):
                raise CaseError(f"APB read {op[1]:03x}: model {data:08x}, case expects {op[2]:08x}")
            return True
        if kind == "F":
            data, error = model.apb_read(op[1])
            if not error or (data & op[3]) != (op[2] & op[3]):
                raise CaseError(f"APB read {op[1]:03x}: model {data:08x} PSLVERR {int(error)}, case expects a refusal")
            return True
        if kind == "S":
            model.flush()
            return True
        if kind == "I":
            return True
        if kind == "P":
            data, _ = model.apb_read(op[1])
            return (data & op[3]) == (op[2] & op[3])
        if kind == "C":
            have = {"CHAN": model.chan_beats, "VEC": model.vec_beats, "REC": len(model.records)}[op[1]]
            return have >= op[2]
        raise CaseError(f"unknown APB operation {op!r}")

    def done(self):
        return all(self.position[n] >= len(s) for n, s in self.scripts.items())

    def run(self):
        names = ["apb", "chan", "vec", "prior"]
        while not self.done():
            if self.random is None:
                progress = False
                for name in names:
                    while self.step(name):
                        progress = True
                if progress:
                    continue
            else:
                ready = [n for n in names if self._can_step(n)]
                if ready:
                    self.step(self.random.choice(ready))
                    continue
            if not self._expire():
                where = {n: self.scripts[n][self.position[n]] if self.position[n] < len(self.scripts[n]) else None for n in names}
                raise CaseError(f"scripts deadlock at {where}")
        self.model.flush()
        return self.model.records

    def _can_step(self, name):
        script = self.scripts[name]
        index = self.position[name]
        if index >= len(script):
            return False
        op = script[index]
        if op[0] in ("A", "O"):
            return op[1] in self.posted
        if name == "vec" and op[0] == "T":
            return self.model.vec_decision(op[1]) != "held"
        if name == "prior" and op[0] == "T":
            return len(self.model.prior_fifo) < PRIOR_DEPTH
        if name == "apb" and op[0] in ("P", "C"):
            snapshot = self.position["apb"]
            if self._apb(op):
                # condition met: the step itself will repeat the check
                self.position["apb"] = snapshot
                return True
            return False
        return True

    def _expire(self):
        """Hold expiry of the vector at the head once nothing else moves."""
        model = self.model
        index = self.position["vec"]
        script = self.scripts["vec"]
        if model.hold_limit == 0 or index >= len(script) or script[index][0] != "T":
            return False
        op = script[index]
        if model.vec_decision(op[1]) != "held":
            return False
        # a vector with PRIOR set that waits for a beat expires without one,
        # whatever its context does, and its generation does not fail
        if field(op[1], VEC_PRIOR_BIT, 1) and not model.prior_ready():
            model.admit(op[1], op[2], op[3], PRIOR, beat=False)
            self.position["vec"] = index + 1
            return True
        # the hold count stays while the context's write is pending or open
        if model.write_open(tuser_fields(op[1])[0]):
            return False
        model.admit(op[1], op[2], op[3], HOLD)
        self.position["vec"] = index + 1
        return True


def run(apb, chan, vec, build=DEFAULT, prior=()):
    """Records and APB read values of a case in the model's own order."""
    runner = Runner(apb, chan, vec, build, prior=prior)
    records = runner.run()
    return records, runner.reads, runner.model


def signature(records, reads, pairing=()):
    """What a timing-independent case must reproduce in every order."""
    return [(r.ctx, r.tone, r.gen, r.last, r.status, r.key) for r in records], reads, pairing


def run_checked(apb, chan, vec, build=DEFAULT, orders=2, prior=()):
    """``run`` plus replays in random orders, which must agree."""
    records, reads, model = run(apb, chan, vec, build, prior)
    expected = signature(records, reads, model.pairing)
    for seed in range(1, orders + 1):
        runner = Runner(apb, chan, vec, build, order=seed, prior=prior)
        got = runner.run()
        if signature(got, runner.reads, runner.model.pairing) != expected:
            raise CaseError(f"records depend on the order of the scripts (replay {seed})")
    return records, reads, model
