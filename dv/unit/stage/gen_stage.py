#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_stage.py: detection stage vectors from the fixed-point model
# ----------------------------------------------------------------------------
"""Writes the slot file read by tb_stage.

Directed cases carry expected values worked out by hand from the Datca-MLD
Algorithm Specification (sections 6.1 to 6.6, 9.3 and 9.4); each is also
checked against the fixed-point model and the prior reference below, and a
disagreement stops the script. Random cases take their survivors from the
model.

Prior sums and penalty bands come from a reference of one stage written from
the specification's text: the K-best ranking of section 6.3 with each
survivor's parent kept, the flipped level of section 6.4 found by a search
over the axis, and the Gray labels of section 7.2. Its survivors must equal
the model's, or the script stops.

Record lines (integers, whitespace separated):

  S name stage gap two_slot second nss k m ped_shift
  L mods[P] rdiag[P] (roff_re roff_im)[NOFF]
  R h_re[6] cost_re[6] h_im[6] cost_im[6]    priors of the stage's position
  I n valid ped sym[P][2] c[P][2] prior      input survivor and prior sum
  P n p pen_re[6] pen_im[6]                  input penalties of position p
  E n valid ped sym[P][2] c[P][2] prior      expected survivor and prior sum
  Q n p band_re[6] band_im[6]                expected penalty band of position p
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from dmd_model import fixed_det as fd  # noqa: E402

C_MAX = (1 << 25) - 1
C_MIN = -(1 << 25)
PED_MAX = (1 << 18) - 1
P_MAX = 130047
BITS_MAX = 6


# ----------------------------------------------------------------------------
# Build geometry
# ----------------------------------------------------------------------------
class Build:
    def __init__(self, nss_max, k_max):
        self.p = nss_max
        self.k_max = k_max
        self.par = min(k_max, 8)
        self.slots = 2 if k_max > 8 else 1
        self.width = self.par * self.slots
        self.noff = nss_max * (nss_max - 1) // 2


def empty_survivors(b, n=1):
    return {
        "valid": np.zeros((n, b.width), dtype=bool),
        "ped": np.zeros((n, b.width), dtype=np.int64),
        "sym": np.zeros((n, b.width, b.p, 2), dtype=np.int64),
        "c": np.zeros((n, b.width, b.p, 2), dtype=np.int64),
        "pen": np.zeros((n, b.width, b.p, 2, 6), dtype=np.int64),
        "prior": np.zeros((n, b.width), dtype=np.int64),
        "pairs": np.zeros((n, 2, 2, BITS_MAX), dtype=np.int64),
    }


def make_lattice(b, mods, rdiag, roff):
    roff_arr = np.zeros((1, max(b.noff, 1), 2), dtype=np.int64)
    for index, (re, im) in roff.items():
        roff_arr[0, index] = (re, im)
    return {
        "perm": np.arange(b.p, dtype=np.int64)[None],
        "mods": np.asarray(mods, dtype=np.int64)[None],
        "rdiag": np.asarray(rdiag, dtype=np.int64)[None],
        "roff": roff_arr,
    }


def make_meta(nss, k, m, ped_shift, n=1):
    return {
        "nss": np.full(n, nss, dtype=np.int64),
        "k": np.full(n, k, dtype=np.int64),
        "m": np.full(n, m, dtype=np.int64),
        "ped_shift": np.full(n, ped_shift, dtype=np.int64),
    }


def roff_index(i, j):
    return j * (j - 1) // 2 + i


# ----------------------------------------------------------------------------
# Writer
# ----------------------------------------------------------------------------
class Writer:
    def __init__(self, b):
        self.b = b
        self.lines = []
        self.slots = 0

    def _surv(self, tag, n, surv, row, s):
        sym = " ".join(str(int(v)) for v in surv["sym"][row, s].reshape(-1))
        c = " ".join(str(int(v)) for v in surv["c"][row, s].reshape(-1))
        self.lines.append(f"{tag} {n} {int(surv['valid'][row, s])} {int(surv['ped'][row, s])} {sym} {c} "
                          f"{int(surv['prior'][row, s])}")

    def _pen(self, tag, n, surv, row, s, only_nonzero):
        for p in range(self.b.p):
            pen = surv["pen"][row, s, p]
            if only_nonzero and not np.any(pen):
                continue
            values = " ".join(str(int(v)) for v in pen.reshape(-1))
            self.lines.append(f"{tag} {n} {p} {values}")

    def vector(self, name, stage, meta, lattice, surv_in, surv_out, row=0, gap=0):
        """One vector: one slot, or two when K is above 8."""
        b = self.b
        k = int(meta["k"][row])
        two = k > 8
        for slot in range(2 if two else 1):
            self.lines.append(
                f"S {name} {stage} {gap if slot == (1 if two else 0) else 0} {int(two)} {slot} "
                f"{int(meta['nss'][row])} {k} {int(meta['m'][row])} {int(meta['ped_shift'][row])}")
            mods = " ".join(str(int(v)) for v in lattice["mods"][row])
            rdiag = " ".join(str(int(v)) for v in lattice["rdiag"][row])
            roff = " ".join(str(int(v)) for v in lattice["roff"][row, :b.noff].reshape(-1))
            self.lines.append(f"L {mods} {rdiag} {roff}")
            pairs = surv_in["pairs"][row]
            self.lines.append("R " + " ".join(str(int(v)) for axis in range(2)
                                              for v in list(pairs[axis, 0]) + list(pairs[axis, 1])))
            for n in range(b.par):
                s = slot * b.par + n
                self._surv("I", n, surv_in, row, s)
                self._pen("P", n, surv_in, row, s, True)
                self._surv("E", n, surv_out, row, s)
                self._pen("Q", n, surv_out, row, s, False)
            self.slots += 1

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


# ----------------------------------------------------------------------------
# Prior reference of one stage, from the specification's text
# ----------------------------------------------------------------------------
MODEL_FIELDS = ("valid", "ped", "sym", "c", "pen")


def label_bits(a, bits):
    """Gray label bits of level a, MSB first (section 7.2)."""
    index = (a + (1 << bits) - 1) // 2
    gray = index ^ (index >> 1)
    return [(gray >> (bits - 1 - j)) & 1 for j in range(bits)]


def prior_cost(a, bits, pairs):
    """cost(a) of section 9.3; pairs is [h[6], P[6]] of the axis."""
    label = label_bits(a, bits)
    return sum(int(pairs[1][j]) for j in range(bits) if label[j] != int(pairs[0][j]))


def spec_increment(c, r, a, ped_shift):
    """inc of section 6.2."""
    m = abs(c - r * a) >> (ped_shift >> 1)
    return min(PED_MAX, (m * m) >> (12 + (ped_shift & 1)))


def spec_children(c, r, bits, count):
    """Section 6.1: the exact slice, then Schnorr-Euchner order inside the axis."""
    top = (1 << bits) - 1
    a0 = max(-top, min(top, 2 * (c // (2 * r)) + 1))
    delta = 1 if c >= r * a0 else -1
    out = [a0]
    step = 1
    while len(out) < min(count, top + 1):
        for side in (1, -1):
            level = a0 + 2 * delta * side * step
            if -top <= level <= top and len(out) < count:
                out.append(level)
        step += 1
    return out


def spec_flip(c, r, a0, bits, j):
    """Flipped level a_j of section 6.4, by a search over the axis."""
    top = (1 << bits) - 1
    own = label_bits(a0, bits)[j]
    best = None
    for level in range(-top, top + 1, 2):
        if label_bits(level, bits)[j] == own:
            continue
        distance = abs(level - a0) // 2
        on_side = (level > a0) == (c >= r * a0)
        rank = (distance, 0 if on_side else 1)
        if best is None or rank < best[0]:
            best = (rank, level)
    return best[1]


def spec_band(c, r, a0, bits, ped_shift, pairs):
    """Penalty band b_j of section 9.4 for a zero-forcing axis."""
    band = [0] * BITS_MAX
    inc0 = spec_increment(c, r, a0, ped_shift)
    for j in range(bits):
        flipped = spec_flip(c, r, a0, bits, j)
        inc = spec_increment(c, r, flipped, ped_shift)
        delta = prior_cost(flipped, bits, pairs) - prior_cost(a0, bits, pairs)
        band[j] = PED_MAX if inc == PED_MAX else min(PED_MAX, inc - inc0 + delta)
    return band


def spec_layer(parents, term_of, ped_of, r, bits, k, ped_shift, zf, width):
    """One layer over parents in rank order, each (parent, level, ped) or None.

    A K-best layer ranks candidates by PED, then parent rank, then child rank
    (section 6.3); a zero-forcing layer keeps every parent's first child.
    """
    if zf:
        out = []
        for rank, parent in enumerate(parents):
            if parent is None:
                out.append(None)
                continue
            c = term_of(rank)
            a0 = spec_children(c, r, bits, 1)[0]
            out.append((rank, a0, min(PED_MAX, ped_of(rank) + spec_increment(c, r, a0, ped_shift))))
        return out
    candidates = []
    for rank, parent in enumerate(parents):
        if parent is None:
            continue
        c = term_of(rank)
        for child, level in enumerate(spec_children(c, r, bits, k)):
            ped = min(PED_MAX, ped_of(rank) + spec_increment(c, r, level, ped_shift))
            candidates.append((ped, rank, child, level))
    candidates.sort()
    out = [(rank, level, ped) for ped, rank, child, level in candidates[:k]]
    return out + [None] * (width - len(out))


def spec_stage(b, meta, lattice, surv, row, stage):
    """Survivors, prior sums and bands of one vector through one stage.

    Returns (valid, ped, sym, prior, band) lists in output rank order.
    """
    p = b.p - stage
    nss, k, m, ped_shift = (int(meta[f][row]) for f in ("nss", "k", "m", "ped_shift"))
    bits = int(lattice["mods"][row, p]) + 1
    r = int(lattice["rdiag"][row, p])
    pairs = surv["pairs"][row]
    width = b.width
    prior_in = [int(v) for v in surv["prior"][row]]
    if p < b.p - nss:
        return None, prior_in, [[[0] * BITS_MAX, [0] * BITS_MAX] for _ in range(width)]

    zf = [fd.layer_index(p, axis, b.p) >= 2 * nss - m for axis in (0, 1)]
    inputs = [n if surv["valid"][row, n] else None for n in range(width)]
    c_in = surv["c"][row]

    re = spec_layer(inputs, lambda n: int(c_in[n, p, 0]), lambda n: int(surv["ped"][row, n]),
                    r, bits, k, ped_shift, zf[0], width)
    im = spec_layer(re, lambda t: int(c_in[re[t][0], p, 1]), lambda t: re[t][2],
                    r, bits, k, ped_shift, zf[1], width)

    valid, ped, sym, prior, band = [], [], [], [], []
    for u in range(width):
        if im[u] is None:
            valid.append(False)
            ped.append(0)
            sym.append((0, 0))
            prior.append(0)
            band.append([[0] * BITS_MAX, [0] * BITS_MAX])
            continue
        t, a_im, im_ped = im[u]
        n, a_re, _ = re[t]
        valid.append(True)
        ped.append(im_ped)
        sym.append((a_re, a_im))
        total = prior_in[n] + prior_cost(a_re, bits, pairs[0]) + prior_cost(a_im, bits, pairs[1])
        prior.append(min(PED_MAX, total))
        levels = (a_re, a_im)
        band.append([spec_band(int(c_in[n, p, axis]), r, levels[axis], bits, ped_shift, pairs[axis])
                     if zf[axis] else [0] * BITS_MAX for axis in (0, 1)])
    return (valid, ped, sym), prior, band


def expect_priors(name, b, meta, lattice, surv_in, surv_out, row, stage):
    """Fills the expected prior sums and bands of one vector into surv_out.

    Stops when the reference's survivors differ from the model's, or when its
    band without priors differs from the model's penalty other than at a
    saturated flip.
    """
    p = b.p - stage
    found, prior, band = spec_stage(b, meta, lattice, surv_in, row, stage)
    surv_out["prior"][row] = prior
    if found is None:
        return
    valid, ped, sym = found
    bare = dict(surv_in)
    bare["pairs"] = np.zeros_like(surv_in["pairs"])
    _, _, band_bare = spec_stage(b, meta, lattice, bare, row, stage)
    for u in range(b.width):
        if bool(surv_out["valid"][row, u]) != valid[u]:
            sys.exit(f"case {name} stage {stage}: reference survivor {u} validity differs from the model")
        if not valid[u]:
            continue
        if int(surv_out["ped"][row, u]) != ped[u] or tuple(surv_out["sym"][row, u, p]) != sym[u]:
            sys.exit(f"case {name} stage {stage}: reference survivor {u} differs from the model")
        pen = surv_out["pen"][row, u, p]
        for axis in range(2):
            for j in range(BITS_MAX):
                if band_bare[u][axis][j] != pen[axis, j] and band_bare[u][axis][j] != PED_MAX:
                    sys.exit(f"case {name} stage {stage}: band without priors {band_bare[u][axis]} "
                             f"differs from the model's penalty {pen[axis].tolist()}")
    surv_out["pen"][row, :, p] = np.asarray(band, dtype=np.int64)


def random_priors(b, rng, surv, lattice, nss, stage):
    """Random pairs of the stage's position and input prior sums, in place.

    Costs are zero, small, anywhere up to the largest P or at the extremes.
    Bits past the axis, and every bit of an inactive position, carry the zero
    of section 9.2 or, in half of the vectors, garbage the stage must ignore.
    """
    n = surv["valid"].shape[0]
    p = b.p - stage
    for row in range(n):
        kind = rng.integers(0, 5)
        h = rng.integers(0, 2, (2, BITS_MAX))
        if kind == 0:
            cost = np.zeros((2, BITS_MAX), dtype=np.int64)
        elif kind == 1:
            cost = rng.integers(0, 2000, (2, BITS_MAX))
        elif kind == 2:
            cost = rng.choice([0, 1, P_MAX - 1, P_MAX], (2, BITS_MAX))
        else:
            cost = rng.integers(0, P_MAX + 1, (2, BITS_MAX))
        bits = int(lattice["mods"][row, p]) + 1
        active = p >= b.p - int(nss[row])
        if rng.random() < 0.5:
            h[:, bits:] = 0
            cost[:, bits:] = 0
            if not active:
                h[:] = 0
                cost[:] = 0
        surv["pairs"][row, :, 0] = h
        surv["pairs"][row, :, 1] = cost
        style = rng.integers(0, 4)
        if style == 0:
            surv["prior"][row] = 0
        elif style == 1:
            surv["prior"][row] = PED_MAX - rng.integers(0, 1 << 12, b.width)
        else:
            surv["prior"][row] = rng.integers(0, PED_MAX + 1, b.width)


# ----------------------------------------------------------------------------
# Hand-checked cases
# ----------------------------------------------------------------------------
def expect(b, rows):
    """Expected survivor dict from hand rows (ped, a_re, a_im, c, pen)."""
    out = empty_survivors(b)
    for s, row in enumerate(rows):
        if row is None:
            continue
        out["valid"][0, s] = True
        out["ped"][0, s] = row["ped"]
        out["sym"][0, s, b.p - 1] = (row["a_re"], row["a_im"])
        for p, value in row.get("c", {}).items():
            out["c"][0, s, p] = value
        for (p, axis, j), value in row.get("pen", {}).items():
            out["pen"][0, s, p, axis, j] = value
    return out


def model_stage(meta, lattice, surv, index):
    """The model's stage over the fields it knows."""
    got, _ = fd.stage(meta, lattice, {f: surv[f] for f in MODEL_FIELDS}, index)
    out = {key: np.array(value, copy=True) for key, value in got.items()}
    out["prior"] = surv["prior"].copy()
    out["pairs"] = surv["pairs"].copy()
    return out


def compare_priors(name, b, got, want):
    """Stop when the prior reference disagrees with a hand-checked expectation."""
    p = b.p - 1
    for s in range(b.width):
        if not want["valid"][0, s]:
            continue
        if got["prior"][0, s] != want["prior"][0, s] or not np.array_equal(got["pen"][0, s, p],
                                                                            want["pen"][0, s, p]):
            sys.exit(f"case {name}: reference survivor {s} prior {got['prior'][0, s]} band "
                     f"{got['pen'][0, s, p].tolist()} differs from the hand values")


def compare_model(name, b, got, want):
    """Stop when the model disagrees with a hand-checked expectation."""
    for s in range(b.width):
        if bool(got["valid"][0, s]) != bool(want["valid"][0, s]):
            sys.exit(f"case {name}: model survivor {s} validity differs from the hand value")
        if not want["valid"][0, s]:
            continue
        for field in ("ped", "sym", "c", "pen"):
            if not np.array_equal(got[field][0, s], want[field][0, s]):
                sys.exit(f"case {name}: model survivor {s} {field} {got[field][0, s].tolist()} "
                         f"differs from the hand value {want[field][0, s].tolist()}")


def root_survivors(b, c_by_position):
    surv = empty_survivors(b)
    surv["valid"][0, 0] = True
    for p, value in c_by_position.items():
        surv["c"][0, :, p] = value
    return surv


def hand_cases(b, w):
    """Stage 1 cases on the last position, one active stream.

    QPSK, r = 6400 (100 y LSB), PED_SHIFT = 8 (t = 4, s = 12), c = (-3200, 640):
      Re: a0 = -1 (k = -1), delta = +1. e(-1) = 3200, m = 200, inc = 40000 >> 12 = 9.
          e(+1) = -9600, m = 600, inc = 360000 >> 12 = 87.
      Im: a0 = +1, delta = -1. e(+1) = -5760, m = 360, inc = 129600 >> 12 = 31.
          e(-1) = 7040, m = 440, inc = 193600 >> 12 = 47.
      Penalties: Re 87 - 9 = 78, Im 47 - 31 = 16 (not 47).
    Couplings to the two positions below: r = (1000, -300) with c = (5000, -7000),
    and r = (-1000, 0) with c = (33554421, 0), which saturates for a_re = +1.
    """
    p = b.p - 1
    near, far = p - 1, p - 2
    roff = {}
    cs = {p: (-3200, 640)}
    if near >= 0:
        roff[roff_index(near, p)] = (1000, -300)
        cs[near] = (5000, -7000)
    if far >= 0:
        roff[roff_index(far, p)] = (-1000, 0)
        cs[far] = (33554421, 0)
    lat = make_lattice(b, [0] * b.p, [64] * (b.p - 1) + [6400], roff)
    surv_in = root_survivors(b, cs)

    def coupled(a_re, a_im):
        # father terms after the update of section 6.5, worked out for each level pair
        table = {
            (-1, 1): ((5700, -8300), (33553421, 1000)),
            (1, 1): ((3700, -7700), (33554431, 1000)),
            (-1, -1): ((6300, -6300), (33553421, -1000)),
            (1, -1): ((4300, -5700), (33554431, -1000)),
        }
        out = {p: cs[p]}
        if near >= 0:
            out[near] = table[(a_re, a_im)][0]
        if far >= 0:
            out[far] = table[(a_re, a_im)][1]
        return out

    def row(ped, a_re, a_im, pen=None):
        return {"ped": ped, "a_re": a_re, "a_im": a_im, "c": coupled(a_re, a_im), "pen": pen or {}}

    cases = [
        # M odd: Re K-best, Im zero-forcing, Im penalty 16
        ("o1_m1_k2", 2, 1, [row(40, -1, 1, {(p, 1, 0): 16}), row(118, 1, 1, {(p, 1, 0): 16})]),
        # M = full depth: the root keeps one child on both axes
        ("m_full", 2, 2, [row(40, -1, 1, {(p, 0, 0): 78, (p, 1, 0): 16})]),
        # M = 0, K = 2: the two smallest of 40, 56, 118, 134
        ("m0_k2", 2, 0, [row(40, -1, 1), row(56, -1, -1)]),
        # K = 1
        ("k1", 1, 0, [row(40, -1, 1)]),
        # K = 4: every candidate survives, in PED order
        ("k4", 4, 0, [row(40, -1, 1), row(56, -1, -1), row(118, 1, 1), row(134, 1, -1)]),
    ]
    for index, (name, k, m, rows) in enumerate(cases):
        if k > b.k_max:
            continue
        meta = make_meta(1, k, m, 8)
        want = expect(b, rows)
        got = model_stage(meta, lat, surv_in, 1)
        compare_model(name, b, got, want)
        expect_priors(name, b, meta, lat, surv_in, got, 0, 1)
        compare_priors(name, b, got, want)
        w.vector(100 + index, 1, meta, lat, surv_in, want)

    # The same channel with priors (section 9). Re: h = 1, P = 100, so a0 = -1
    # (label 0) costs 100 and its flip +1 nothing; Im: h = 1, P = 50, so
    # a0 = +1 costs nothing and its flip -1 costs 50. With a root prior sum
    # of 1000: S = 1100, Re band 78 - 100 = -22, Im band 16 + 50 = 66.
    surv_prior = {key: value.copy() for key, value in surv_in.items()}
    surv_prior["prior"][0, :] = 1000
    surv_prior["pairs"][0, 0] = [[1] + [0] * 5, [100] + [0] * 5]
    surv_prior["pairs"][0, 1] = [[1] + [0] * 5, [50] + [0] * 5]
    prior_cases = [
        ("m_full_prior", 2, 2, [row(40, -1, 1, {(p, 0, 0): 78, (p, 1, 0): 16})], [1100],
         {(p, 0, 0): -22, (p, 1, 0): 66}),
        # Re +1 costs 7 and Im +1 costs 300 with h = 0, and a root sum of 1000
        ("k4_prior", 4, 0, [row(40, -1, 1), row(56, -1, -1), row(118, 1, 1), row(134, 1, -1)],
         [1300, 1000, 1307, 1007], {}),
    ]
    for index, (name, k, m, rows, prior, band) in enumerate(prior_cases):
        if k > b.k_max:
            continue
        if name == "k4_prior":
            surv_prior["pairs"][0, 0] = [[0] * 6, [7] + [0] * 5]
            surv_prior["pairs"][0, 1] = [[0] * 6, [300] + [0] * 5]
        meta = make_meta(1, k, m, 8)
        want = expect(b, rows)
        want["prior"][0, :len(prior)] = prior
        got = model_stage(meta, lat, surv_prior, 1)
        compare_model(name, b, got, want)
        for (position, axis, j), value in band.items():
            want["pen"][0, 0, position, axis, j] = value
        expect_priors(name, b, meta, lat, surv_prior, got, 0, 1)
        compare_priors(name, b, got, want)
        w.vector(105 + index, 1, meta, lat, surv_prior, want)

    # 4096-QAM, full-scale c, r = 1000, PED_SHIFT = 0: every child saturates at
    # PED_MAX while children past K = 4 are invalid. Re children 63, 61, 59, 57,
    # Im children -63, -61, -59, -57; ties keep the first Re survivor.
    lat = make_lattice(b, [5] * b.p, [64] * (b.p - 1) + [1000], {})
    cs = {p: (C_MAX, C_MIN)}
    surv_in = root_survivors(b, cs)
    kk = min(4, b.k_max)
    rows = [{"ped": PED_MAX, "a_re": 63, "a_im": a, "c": cs} for a in (-63, -61, -59, -57)[:kk]]
    meta = make_meta(1, kk, 0, 0)
    want = expect(b, rows)
    got = model_stage(meta, lat, surv_in, 1)
    compare_model("full_scale", b, got, want)
    expect_priors("full_scale", b, meta, lat, surv_in, got, 0, 1)
    compare_priors("full_scale", b, got, want)
    w.vector(110, 1, meta, lat, surv_in, want)

    if b.k_max < 16 or near < 0:
        return
    # Two-slot vector, K = 16, 16-QAM, r = 6400, PED_SHIFT = 8, c = (1000, -9000).
    # Re: a0 = 1, delta = -1, children 1, -1, 3, -3 with inc 27, 52, 315, 388.
    # Im: a0 = -1 (9000 > 6400), delta = -1, children -1, -3, 1, 3 with inc 6, 99, 225, 757.
    # All 16 sums are distinct; r = (100, 10) to the position below with c = 0 gives
    # c = (-100 a_re + 10 a_im, -10 a_re - 100 a_im) at the position below.
    lat = make_lattice(b, [1] * b.p, [64] * (b.p - 1) + [6400], {roff_index(near, p): (100, 10)})
    cs = {p: (1000, -9000)}
    surv_in = root_survivors(b, cs)
    order = [(33, 1, -1), (58, -1, -1), (126, 1, -3), (151, -1, -3), (252, 1, 1), (277, -1, 1),
             (321, 3, -1), (394, -3, -1), (414, 3, -3), (487, -3, -3), (540, 3, 1), (613, -3, 1),
             (784, 1, 3), (809, -1, 3), (1072, 3, 3), (1145, -3, 3)]
    rows = [{"ped": ped, "a_re": a_re, "a_im": a_im,
             "c": {p: cs[p], near: (-100 * a_re + 10 * a_im, -10 * a_re - 100 * a_im)}}
            for ped, a_re, a_im in order]
    meta = make_meta(1, 16, 0, 8)
    want = expect(b, rows)
    got = model_stage(meta, lat, surv_in, 1)
    compare_model("two_slot", b, got, want)
    expect_priors("two_slot", b, meta, lat, surv_in, got, 0, 1)
    compare_priors("two_slot", b, got, want)
    w.vector(111, 1, meta, lat, surv_in, want)


# ----------------------------------------------------------------------------
# Random cases from the model
# ----------------------------------------------------------------------------
def random_batch(b, rng, n, full_scale=False, deep=False):
    """Random modes, or with ``deep`` every stream active and few ZF layers."""
    nss = np.full(n, b.p) if deep else rng.integers(1, b.p + 1, n)
    k = rng.integers(1, b.k_max + 1, n)
    m = np.array([rng.integers(0, (3 if deep else 2 * v) + 1) for v in nss])
    ped_shift = rng.integers(0, 28, n)
    meta = {"nss": nss, "k": k, "m": m, "ped_shift": ped_shift}
    mods = rng.integers(0, 6, (n, b.p))
    rdiag = np.exp2(rng.uniform(10, 22.9, (n, b.p))).astype(np.int64)
    roff = np.zeros((n, max(b.noff, 1), 2), dtype=np.int64)
    if b.noff:
        scale = np.exp2(rng.uniform(4, 23, (n, b.noff, 1)))
        roff[:, :b.noff] = np.clip(rng.normal(0, 1, (n, b.noff, 2)) * scale, -(1 << 23), (1 << 23) - 1)
    lattice = {"perm": np.tile(np.arange(b.p), (n, 1)), "mods": mods, "rdiag": rdiag, "roff": roff}
    top = (np.int64(1) << (mods + 1)) - 1
    level = 2 * rng.integers(0, 64, (n, b.p, 2)) - 63
    level = np.clip(level, -top[..., None], top[..., None])
    noise = rng.normal(0, 1, (n, b.p, 2)) * rdiag[..., None] * rng.uniform(0, 1.5, (n, 1, 1))
    c = level * rdiag[..., None] + noise
    if full_scale:
        c = rng.choice([C_MIN, C_MAX], (n, b.p, 2)) + 0 * c
    c = np.clip(np.round(c), C_MIN, C_MAX).astype(np.int64)
    surv = fd.root(c, b.width)
    surv["prior"] = np.zeros((n, b.width), dtype=np.int64)
    surv["pairs"] = np.zeros((n, 2, 2, BITS_MAX), dtype=np.int64)
    return meta, lattice, surv


def slice_rows(meta, lattice, surv, rows):
    return ({key: value[rows] for key, value in meta.items()},
            {key: value[rows] for key, value in lattice.items()},
            {key: value[rows] for key, value in surv.items()})


def random_cases(b, w, rng, count, full_scale=False, deep=False, name_base=1000):
    meta, lattice, surv = random_batch(b, rng, count, full_scale, deep)
    inputs = []
    outputs = []
    for s in range(1, b.p + 1):
        surv = {key: value.copy() for key, value in surv.items()}
        random_priors(b, rng, surv, lattice, meta["nss"], s)
        out = model_stage(meta, lattice, surv, s)
        for row in range(count):
            expect_priors(name_base + row, b, meta, lattice, surv, out, row, s)
        inputs.append(surv)
        outputs.append(out)
        surv = out
    for row in range(count):
        for s in range(1, b.p + 1):
            w.vector(name_base + row, s, meta, lattice, inputs[s - 1], outputs[s - 1], row,
                     gap=int(rng.integers(0, 2)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--nss-max", type=int, default=4)
    parser.add_argument("--k-max", type=int, default=16)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    b = Build(args.nss_max, args.k_max)
    w = Writer(b)
    rng = np.random.default_rng(args.seed)
    hand_cases(b, w)
    random_cases(b, w, rng, args.count)
    random_cases(b, w, rng, args.count, deep=True, name_base=3000)
    random_cases(b, w, rng, max(args.count // 8, 2), full_scale=True, name_base=5000)
    w.save(args.out)
    print(f"{w.slots} slots written to {args.out}")


if __name__ == "__main__":
    main()
