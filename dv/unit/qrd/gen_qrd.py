#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_qrd.py: QR unit stimulus and expected entries
# ----------------------------------------------------------------------------
"""Writes the stimulus and the expected entries of the QR unit testbench.

Files in ``--out``:

* ``stim.txt``: a line with the tone count and the first tone of the burst,
  then one tone a line, ``gap phase ctx addr last nss nrx mod0..mod3 sigma``
  and Re and Im of h(r, j) for j = 0 to N - 1 and r = 0 to M - 1. Lanes at or
  above NRX hold random values, which no output may depend on. A tone with
  gap 0 starts a new phase and is sent once the unit is empty.
* ``modes.txt``: the phase count, then for every phase and context the
  active fields the output stage reads, ``adapt T1 T2 T3 K1 M1 K2 M2 K3 M3 K
  M BASE``.
* ``exp_mode.txt``: per tone the model's ``bin K M`` and the slot table write,
  ``tone two`` (store address minus BASE, and K above 8).
* ``exp_float.txt``: per tone ``perm mods``, then ``value tol`` for every
  r~_pp, ``re im tol`` for every r~_ij and ``re im`` for every Q1^H
  element followed by the Q tolerance of every row, all in store LSBs.
* ``exp_exact.txt``: per tone the entry fields of the fixed-point model. The
  script fails unless they equal those of its own copy of the reference
  procedure of the QR Arithmetic Specification, section 8.

With ``--bin-edges`` the tones run in four phases. In each phase one context
has its thresholds exactly at the metrics of three tones and another has them
one LSB above, so every bin is seen at its threshold and one LSB below it. A
third context has unordered thresholds and the fourth has ADAPT clear, and
the roles rotate over the contexts from phase to phase. Half of the phases
take their edge tones from tones with NSS below NSS_MAX whose inactive
positions hold a smaller r~_pp than the active ones.

With ``--corners`` the scenario tones are followed by one phase per corner
tone of the bin decision, which is sent to every context with its thresholds
at the tone's metric and one LSB above it, in rotating roles. The corners are
a level exactly on a rounding boundary, found by the model among 64-QAM tones
of one stream, a negative level, a metric saturated at 2^23 - 1 and levels of
2^23 - 1 and 2^23 - 2 beside a threshold of 2^23 - 1. The array never gives
a negative or saturated diagonal, so those tones have diagonal words forced
at the output stage's input (``force.txt``, ``send p word``), and their
r~_pp come from the model's level units applied to the forced words.

The float values come from the sorted MMSE QR of the rows below NRX in double
precision, taken with the exact ordering of the reference procedure.

Tolerances. A CORDIC operation leaves a residual angle below 2^-15, and its
16 truncating micro-rotations and the rounded compensation add at most 17
LSB of the working format (2^-10 y LSB for R words). A word passes through at
most 2 (NRX + N - 1) operations, so the backward error of the decomposition
is at most E = 2 (NRX - 1 + N) (2^-15 ||A|| + 17 x 2^-10) with
A = [H_perm; sigma I]. Row p of Q1^H is the direction of column p after the
earlier columns are projected out, so to first order it moves by E / m_p,
where m_p is the smallest of r_00 to r_pp. Then r_ij = q_i^H a_j moves by
E (1 + ||a_j|| / m_i). The output rounding adds one LSB.
"""

import argparse
import importlib
import inspect
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from dmd_model import adapt  # noqa: E402

STEP = (46341, 20724, 10112, 5026, 2510, 1254)
NCTX = 4
PHASES = 4
TONE_W = 11
K_MAX = 16
TWO_SLOT_K = 8
RD_W = 23
RO_W = 24
Q_W = 18
RD_MAX = (1 << RD_W) - 1
RO_LIM = 1 << (RO_W - 1)
ANGLE = 2.0**-15
ROUND_R = 17 * 2.0**-10
TONES = 2048


# ----------------------------------------------------------------------------
# Reference procedure of the QR Arithmetic Specification, section 8
# ----------------------------------------------------------------------------
# Written from the specification alone, on a batch of tones, as a second
# implementation beside the model: the rows at or above each tone's NRX take
# no step.
KINV = 10188014
ITERATIONS = 16


def compensate(t):
    return (t * KINV + (1 << 23)) >> 24


def vectoring(x, y):
    directions = []
    for i in range(ITERATIONS):
        d = np.where(y < 0, 1, -1)
        x, y = x - d * (y >> i), y + d * (x >> i)
        directions.append(d)
    return x, directions


def rotation(x, y, directions):
    for i, d in enumerate(directions):
        x, y = x - d * (y >> i), y + d * (x >> i)
    return x, y


def rotate_pair(x, y, directions, apply):
    a, b = rotation(x, y, directions)
    return np.where(apply, compensate(a), x), np.where(apply, compensate(b), y)


def ordering(h, nss, nrx, mods):
    """``(perm, pos_mods, hz)`` with hz the zeroed tone ``(n, M, N, 2)``."""
    n, m, nss_max, _ = h.shape
    col = np.arange(nss_max)[None, None, :, None]
    row = np.arange(m)[None, :, None, None]
    hz = np.where((col < nss[:, None, None, None]) & (row < nrx[:, None, None, None]), h, 0)
    norms = np.sum(hz[..., 0] ** 2 + hz[..., 1] ** 2, axis=1)
    perm = np.zeros((n, nss_max), dtype=np.int64)
    pos_mods = np.zeros((n, nss_max), dtype=np.int64)
    for t in range(n):
        s = int(nss[t])
        for j in range(nss_max):
            if j < s:
                rank = sum(1 for k in range(s)
                           if norms[t, k] < norms[t, j] or (norms[t, k] == norms[t, j] and k < j))
                perm[t, nss_max - s + rank] = j
            else:
                perm[t, j - s] = j
        for p in range(nss_max - s, nss_max):
            pos_mods[t, p] = mods[t, perm[t, p]]
    return perm, pos_mods, hz


def reference_entry(h, nss, nrx, mods, sigma):
    """Entry fields for a batch: h ``(n, M, N, 2)``, nss, nrx, sigma ``(n,)``."""
    h = np.asarray(h, dtype=np.int64)
    n, m, nss_max, _ = h.shape
    perm, pos_mods, hz = ordering(h, nss, nrx, mods)
    h_perm = np.take_along_axis(hz, perm[:, None, :, None], axis=2)

    r_re = np.zeros((n, nss_max, nss_max), dtype=np.int64)
    r_im = np.zeros((n, nss_max, nss_max), dtype=np.int64)
    z_re = np.zeros((n, nss_max, m), dtype=np.int64)
    z_im = np.zeros((n, nss_max, m), dtype=np.int64)
    for p in range(nss_max):
        r_re[:, p, p] = sigma << 6
    for row in range(m):
        enter = row < nrx
        u_re = h_perm[:, row, :, 0] << 10
        u_im = h_perm[:, row, :, 1] << 10
        v_re = np.zeros((n, m), dtype=np.int64)
        v_re[:, row] = 1 << 18
        v_im = np.zeros((n, m), dtype=np.int64)
        for p in range(nss_max):
            phase = enter & ~((u_im[:, p] == 0) & (u_re[:, p] >= 0))
            sign = np.where(phase & (u_re[:, p] < 0), -1, 1)[:, None]
            u_re, u_im, v_re, v_im = u_re * sign, u_im * sign, v_re * sign, v_im * sign
            x, d = vectoring(u_re[:, p], u_im[:, p])
            for k in range(p + 1, nss_max):
                u_re[:, k], u_im[:, k] = rotate_pair(u_re[:, k], u_im[:, k], d, phase)
            for c in range(m):
                v_re[:, c], v_im[:, c] = rotate_pair(v_re[:, c], v_im[:, c], d, phase)
            u_re[:, p] = np.where(phase, compensate(x), u_re[:, p])
            u_im[:, p] = np.where(phase, 0, u_im[:, p])

            real = enter & (u_re[:, p] != 0)
            x, d = vectoring(r_re[:, p, p], u_re[:, p])
            for k in range(p + 1, nss_max):
                r_re[:, p, k], u_re[:, k] = rotate_pair(r_re[:, p, k], u_re[:, k], d, real)
                r_im[:, p, k], u_im[:, k] = rotate_pair(r_im[:, p, k], u_im[:, k], d, real)
            for c in range(m):
                z_re[:, p, c], v_re[:, c] = rotate_pair(z_re[:, p, c], v_re[:, c], d, real)
                z_im[:, p, c], v_im[:, c] = rotate_pair(z_im[:, p, c], v_im[:, c], d, real)
            r_re[:, p, p] = np.where(real, compensate(x), r_re[:, p, p])
            u_re[:, p] = 0
            u_im[:, p] = 0

    active = np.arange(nss_max)[None, :] >= (nss_max - nss)[:, None]
    step = np.where(active, np.asarray(STEP, dtype=np.int64)[pos_mods], 1 << 16)
    half = 1 << 19
    diag = np.diagonal(r_re, axis1=1, axis2=2)
    rdiag = np.clip((diag * step + half) >> 20, 0, RD_MAX)
    roff = np.zeros((n, max(0, nss_max * (nss_max - 1) // 2), 2), dtype=np.int64)
    for j in range(1, nss_max):
        for i in range(j):
            index = j * (j - 1) // 2 + i
            for part, source in ((0, r_re), (1, r_im)):
                value = (source[:, i, j] * step[:, j] + half) >> 20
                roff[:, index, part] = np.clip(value, -RO_LIM, RO_LIM - 1)
    qh = np.stack([z_re, z_im], axis=-1)
    qh = np.clip((qh + 2) >> 2, -(1 << (Q_W - 1)), (1 << (Q_W - 1)) - 1)
    return {"perm": perm, "mods": pos_mods, "rdiag": rdiag, "roff": roff, "qh": qh}


def model_entry(fixed, h, nss, nrx, mods, sigma):
    """The model's entries, or None if its qr_entry takes no NRX."""
    params = inspect.signature(fixed.qr_entry).parameters
    if "nrx" not in params:
        return None
    return fixed.qr_entry(h, nss, mods, sigma, nrx=nrx)


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def sigma_of(n0):
    return math.isqrt(int(n0) * 256)


def clip16(values):
    return np.clip(np.rint(values), -(1 << 15), (1 << 15) - 1).astype(np.int64)


def cgauss(rng, shape):
    return (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)


def to_int(hc, scale):
    return clip16(np.stack([hc.real * scale, hc.imag * scale], axis=-1))


def channel(rng, kind, m, nss_max, scale):
    """One tone ``(M, N, 2)`` of the given kind."""
    if kind == "iid":
        hc = cgauss(rng, (m, nss_max))
    elif kind.startswith("corr"):
        rho = float(kind[4:]) / 100
        idx = np.arange(m)
        root = np.linalg.cholesky(rho ** np.abs(idx[:, None] - idx[None, :]))
        hc = root @ cgauss(rng, (m, nss_max))
    elif kind.startswith("rank"):
        rank = int(kind[4:])
        hc = cgauss(rng, (m, rank)) @ cgauss(rng, (rank, nss_max)) / math.sqrt(rank)
    else:
        raise ValueError(kind)
    return to_int(hc, scale)


def scenario_tones(rng, m, nss_max, count):
    """List of (h (M, N, 2), nss, nrx, n0) tones."""
    tones = []

    def garbage(h, nrx):
        h = h.copy()
        h[nrx:] = rng.integers(-(1 << 15), 1 << 15, size=h[nrx:].shape)
        return h

    # every NRX from NSS to M, every kind, small and large noise
    kinds = ("iid", "corr70", "corr95", "rank1", "rank2")
    for nss in range(nss_max, 0, -1):
        for nrx in range(nss, m + 1):
            for kind in kinds:
                for t in range(count):
                    scale = [3000, 9000][t % 2]
                    h = garbage(channel(rng, kind, m, nss_max, scale), nrx)
                    n0 = 16 if t % 3 == 0 else int(rng.integers(16, 1 << 24))
                    tones.append((h, nss, nrx, n0))

    # equal column norms: columns are unit multiples of column 0
    for t in range(count):
        base = clip16(rng.normal(0, 6000, size=(m, 2)))
        h = np.zeros((m, nss_max, 2), dtype=np.int64)
        for j in range(nss_max):
            re, im = base[:, 0], base[:, 1]
            h[:, j, :] = [np.stack([re, im], 1), np.stack([-im, re], 1),
                          np.stack([-re, -im], 1), np.stack([im, -re], 1)][j % 4]
        nss = nss_max - (t % 2) if nss_max > 1 else 1
        tones.append((h, nss, m - (t % m) if m - (t % m) >= nss else m, 16 if t % 3 else 4000))

    # full scale on every antenna, at the floor and at the largest N0
    for t in range(4 * count):
        sign = rng.integers(0, 2, size=(m, nss_max, 2))
        h = np.where(sign == 1, (1 << 15) - 1, -(1 << 15)).astype(np.int64)
        if t % 4 == 0:
            h[:] = -(1 << 15)
        elif t % 4 == 1:
            # one column at the largest norm, 2^34 on eight antennas
            h[:, t % nss_max, :] = -(1 << 15)
        nss = nss_max - (t % nss_max) if t % 4 != 1 else nss_max
        nrx = m if t % 4 < 2 else int(rng.integers(nss, m + 1))
        n0 = [16, (1 << 32) - 1, 1 << 20][t % 3]
        tones.append((h, nss, nrx, n0))

    # zero channel, zero active column, rows of zeros
    tones.append((np.zeros((m, nss_max, 2), dtype=np.int64), nss_max, m, 16))
    h = clip16(rng.normal(0, 4000, size=(m, nss_max, 2)))
    h[:, 0, :] = 0
    tones.append((h, nss_max, m, 16))
    tones.append((h, nss_max, m, 100000))
    h = clip16(rng.normal(0, 4000, size=(m, nss_max, 2)))
    h[::2] = 0
    tones.append((h, nss_max, m, 16))
    return tones


def burst_tones(rng, m, nss_max):
    """A channel of TONES tones at M antennas, i.i.d. Rayleigh."""
    hc = cgauss(rng, (TONES, m, nss_max))
    h = to_int(hc, 6000)
    return [(h[t], nss_max, m, 1000) for t in range(TONES)]


# ----------------------------------------------------------------------------
# Float reference
# ----------------------------------------------------------------------------
def float_qr(hc, sigma, perm, nss, nrx, nss_max, m):
    """Sorted MMSE QR of the rows below NRX with the given ordering."""
    first = nss_max - nss
    h_perm = hc[:nrx, perm].copy()
    h_perm[:, :first] = 0.0
    ext = np.concatenate([h_perm, sigma * np.eye(nss_max)], axis=0)
    q, r = np.linalg.qr(ext)
    diag = np.diagonal(r)
    mag = np.abs(diag)
    phase = np.where(mag > 0, diag / np.where(mag > 0, mag, 1.0), 1.0)
    q = q * phase[None, :]
    r = np.triu(np.conj(phase)[:, None] * r)
    r[np.arange(nss_max), np.arange(nss_max)] = mag
    q1h = np.zeros((nss_max, m), dtype=np.complex128)
    q1h[:, :nrx] = np.conj(q[:nrx, :].T)
    return ext, r, q1h


def expected_float(h, sigma_int, nss, nrx, perm, pos_mods, nss_max, m):
    hc = h[..., 0].astype(np.float64) + 1j * h[..., 1].astype(np.float64)
    sigma = sigma_int / 16.0
    ext, r, q1h = float_qr(hc, sigma, perm, nss, nrx, nss_max, m)
    sv = np.linalg.svd(ext, compute_uv=False)
    err = 2 * (nrx - 1 + nss_max) * (ANGLE * sv[0] + ROUND_R)
    col = np.linalg.norm(ext, axis=0)
    pivot = np.minimum.accumulate(np.abs(np.diagonal(r)))
    d = [STEP[pos_mods[p]] / 65536.0 if p >= nss_max - nss else 1.0 for p in range(nss_max)]
    fields = []
    for p in range(nss_max):
        value = min(RD_MAX, max(0.0, r[p, p].real * d[p] * 64.0))
        fields += [value, err * (1.0 + col[p] / pivot[p]) * d[p] * 64.0 + 1.0]
    for j in range(1, nss_max):
        for i in range(j):
            scale = d[j] * 64.0
            re = min(RO_LIM - 1, max(-RO_LIM, r[i, j].real * scale))
            im = min(RO_LIM - 1, max(-RO_LIM, r[i, j].imag * scale))
            fields += [re, im, err * (1.0 + col[j] / pivot[i]) * scale + 1.0]
    for p in range(nss_max):
        for c in range(m):
            fields += [q1h[p, c].real * 65536.0, q1h[p, c].imag * 65536.0]
    for p in range(nss_max):
        fields.append(err / pivot[p] * 65536.0 + 1.0)
    return fields


def exact_fields(e, t, nss_max, m):
    noff = nss_max * (nss_max - 1) // 2
    out = [int(v) for v in e["perm"][t]] + [int(v) for v in e["mods"][t]]
    out += [int(v) for v in e["rdiag"][t]]
    for k in range(noff):
        out += [int(e["roff"][t][k][0]), int(e["roff"][t][k][1])]
    for p in range(nss_max):
        for c in range(m):
            out += [int(e["qh"][t][p][c][0]), int(e["qh"][t][p][c][1])]
    return out


# ----------------------------------------------------------------------------
# Active modes and tone modes
# ----------------------------------------------------------------------------
def make_mode(rng, nss_max, adapt_on, thresh):
    """Active fields of one context, every bin with a K of its own."""
    ks = rng.choice(np.arange(1, K_MAX + 1), size=4, replace=False)
    ms = rng.integers(0, 2 * nss_max + 1, size=4)
    return {"adapt": int(adapt_on), "thresh": [int(t) for t in thresh],
            "bin_k": [int(v) for v in ks[1:]], "bin_m": [int(v) for v in ms[1:]],
            "k": int(ks[0]), "m": int(ms[0]), "base": int(rng.integers(0, TONES))}


def mode_line(mode):
    words = [mode["adapt"]] + mode["thresh"]
    for b in range(3):
        words += [mode["bin_k"][b], mode["bin_m"][b]]
    words += [mode["k"], mode["m"], mode["base"]]
    return " ".join(str(w) for w in words)


def tone_mode(mode, metric, addr):
    """``(bin, K, M, slot tone, two)`` of a tone from the model's rules."""
    bins = adapt.tone_bin(np.asarray([metric]), mode["adapt"], mode["thresh"])
    k, m = adapt.tone_km(bins, mode["k"], mode["m"], mode["bin_k"], mode["bin_m"])
    tone = (addr - mode["base"]) & ((1 << TONE_W) - 1)
    return int(bins[0]), int(k[0]), int(m[0]), tone, int(k[0] > TWO_SLOT_K)


def random_modes(rng, nss_max, metric):
    """One phase: three adaptive contexts with thresholds at or one above
    tone metrics, in any order, and one context with ADAPT clear."""
    clear = int(rng.integers(0, NCTX))
    modes = []
    for c in range(NCTX):
        picks = rng.choice(metric, size=3) + rng.integers(0, 2, size=3)
        modes.append(make_mode(rng, nss_max, c != clear, np.minimum(picks, RD_MAX)))
    return [modes]


def edge_tones(rng, metric, pool, count):
    """``count`` tones of the pool with distinct metrics, by rising metric."""
    order = rng.permutation(pool)
    chosen, seen = [], set()
    for t in order:
        if int(metric[t]) not in seen:
            chosen.append(int(t))
            seen.add(int(metric[t]))
        if len(chosen) == count:
            break
    if len(chosen) < count:
        sys.exit("gen_qrd: too few tones with distinct metrics for the bin edges")
    return sorted(chosen, key=lambda t: int(metric[t]))


def bin_edge_plan(rng, nss_max, nss, rdiag, metric):
    """Modes of every phase and the tones sent, as (tone, phase, ctx)."""
    base = np.arange(len(metric))
    inner = (metric > 1) & (metric < RD_MAX - 1)
    inactive = np.arange(nss_max)[None, :] < (nss_max - nss)[:, None]
    hidden = np.where(inactive, rdiag, RD_MAX).min(axis=1) < metric
    phases, sends = [], []
    fillers = rng.permutation(base)
    for p in range(PHASES):
        narrow = base[inner & hidden]
        pool = narrow if (p % 2 == 1 and len(narrow) >= 6) else base[inner]
        x = edge_tones(rng, metric, pool, 3)
        z = edge_tones(rng, metric, base[inner], 3)
        mx = [int(metric[t]) for t in x]
        mz = [int(metric[t]) for t in z]
        unordered = ([mz[2], mz[1], mz[0]], [mz[1] + 1, mz[2], mz[0]],
                     [mz[0], mz[2] + 1, mz[1]], [0, mz[2], mz[0] + 1])[p]
        role_thresh = (mx, [v + 1 for v in mx], unordered, [0, 0, 0])
        modes = [None] * NCTX
        for role in range(NCTX):
            c = (role - p) % NCTX
            modes[c] = make_mode(rng, nss_max, role != 3, role_thresh[role])
        phases.append(modes)
        sent = []
        for role, tones in ((0, x), (1, x), (2, z), (3, x + z)):
            sent += [(t, p, (role - p) % NCTX) for t in tones]
        for t in fillers[p::PHASES]:
            sent.append((int(t), p, int(rng.integers(0, NCTX))))
        sends += [sent[i] for i in rng.permutation(len(sent))]
    return phases, sends


def edge_counts(phases, sends, nss_max, nss, rdiag, metric):
    """Tones at and one LSB below each threshold, and the special cases."""
    at = [0] * 3
    below = [0] * 3
    unordered = clear = hidden = 0
    for t, p, c in sends:
        mode = phases[p][c]
        thresh = mode["thresh"]
        if mode["adapt"]:
            for b in range(3):
                at[b] += int(metric[t]) == thresh[b]
                below[b] += int(metric[t]) == thresh[b] - 1
            unordered += thresh != sorted(thresh)
            every = int(rdiag[t].min())
            if nss[t] < nss_max and tone_mode(mode, every, 0)[0] != tone_mode(mode, metric[t], 0)[0]:
                hidden += 1
        elif tone_mode(dict(mode, adapt=1), metric[t], 0)[0] != 0:
            clear += 1
    return at, below, unordered, clear, hidden


# ----------------------------------------------------------------------------
# Corners of the bin decision
# ----------------------------------------------------------------------------
# 64-QAM puts a level on a rounding boundary once in 2^13 words, the best odds
# of any modulation
EDGE_MOD = 2
EDGE_POOL = 1 << 14
EDGE_BATCHES = 16
EDGE_TONES = 3
QPSK = 0
WORD_MAX = (1 << 28) - 1
WORD_MIN = -(1 << 28)


def on_boundary(fixed, word, step):
    """Level of ``word`` exactly half an LSB above a u23.6 value."""
    product = np.asarray(word, dtype=np.int64) * np.asarray(step, dtype=np.int64)
    return (product & ((1 << fixed.LEVEL_SHIFT) - 1)) == fixed.LEVEL_HALF


def word_of_level(fixed, value, step):
    """Smallest R word whose level is ``value``."""
    word = -(-(value * (1 << fixed.LEVEL_SHIFT) - fixed.LEVEL_HALF) // step)
    if int(fixed.level(word, step)) != value:
        sys.exit(f"gen_qrd: no R word gives level {value} at step {step}")
    return int(word)


def edge_search(rng, fixed, m, nss_max):
    """Tones of one 64-QAM stream whose level lies on a rounding boundary.

    The first is a zero channel at N0 16, whose diagonal is its SIGMA of 64
    (u20.4), a level of exactly 39.5 before rounding. The others are drawn in batches
    until enough are found."""
    rows = min(2, m)
    picks = []
    for batch in range(EDGE_BATCHES):
        h = np.zeros((EDGE_POOL, m, nss_max, 2), dtype=np.int64)
        h[:, :rows, 0, :] = rng.integers(-(1 << 15), 1 << 15, size=(EDGE_POOL, rows, 2))
        nrx = rng.integers(1, rows + 1, size=EDGE_POOL)
        n0 = rng.integers(16, 1 << 24, size=EDGE_POOL)
        if batch == 0:
            h[0] = 0
            n0[0] = 16
        sigma = np.array([sigma_of(v) for v in n0], dtype=np.int64)
        mods = np.full((EDGE_POOL, 4), EDGE_MOD, dtype=np.int64)
        diag, step = fixed.qr_diag(h, 1, mods, sigma, nrx=nrx)
        for t in np.flatnonzero(on_boundary(fixed, diag[:, -1], step[:, -1])):
            picks.append({"h": h[t], "nss": 1, "nrx": int(nrx[t]), "n0": int(n0[t]),
                          "mods": mods[t], "force": {}})
        if len(picks) >= EDGE_TONES:
            return picks[:EDGE_TONES]
    sys.exit("gen_qrd: the model gives too few 64-QAM tones on a rounding boundary")


def forced_tones(rng, fixed, m, nss_max):
    """Tones whose diagonal words are forced, every active stream QPSK."""
    step = STEP[QPSK]
    first = nss_max - 1
    every = range(nss_max)

    def tone(force, nss=nss_max):
        h = channel(rng, "iid", m, nss_max, 6000)
        return {"h": h, "nss": nss, "nrx": m, "n0": int(rng.integers(16, 1 << 20)),
                "mods": np.full(4, QPSK, dtype=np.int64), "force": force}

    def others(word):
        return {p: WORD_MAX for p in every if p != first} | {first: word}

    # negative levels of -1, the lowest word and one on a boundary
    tones = [
        tone(others(-(fixed.LEVEL_HALF // step) - 1)),
        tone(others(WORD_MIN)),
        tone(others(-fixed.LEVEL_HALF)),
    ]

    # a boundary, then saturated levels and levels at and below 2^23 - 1
    tones += [
        tone(others(3 * (1 << fixed.LEVEL_SHIFT) + fixed.LEVEL_HALF)),
        tone({p: WORD_MAX for p in every}),
        tone({p: word_of_level(fixed, RD_MAX + 1, step) for p in every}),
        tone(others(word_of_level(fixed, RD_MAX, step))),
        tone(others(word_of_level(fixed, RD_MAX - 1, step))),
    ]
    if nss_max > 1:
        tones.append(tone({first: WORD_MAX}, nss=1))
    return tones


def corner_modes(rng, nss_max, metric, phase):
    """Every context adaptive, with the metric as T1, T2, T3 or none of them
    and one LSB above it elsewhere."""
    at = int(metric)
    above = min(at + 1, RD_MAX)
    modes = [None] * NCTX
    for role in range(NCTX):
        thresh = [above] * 3
        if role < 3:
            thresh[role] = at
        modes[(role + phase) % NCTX] = make_mode(rng, nss_max, True, thresh)
    return modes


def corner_counts(corner_sends, phases):
    """Sends that reach each corner, from the model's levels."""
    counts = {"on a boundary at the metric": 0, "on a boundary, natural": 0,
              "negative at the metric": 0, "saturated, T 2^23 - 1": 0,
              "2^23 - 2, T 2^23 - 1": 0}
    for send in corner_sends:
        mode = phases[send["phase"]][send["ctx"]]
        active = send["active"]
        levels = send["level"][active]
        at_metric = send["rdiag"][active] == send["metric"]
        edges = send["edge"][active] & at_metric & (levels > 0) & (levels < RD_MAX)
        top = RD_MAX in mode["thresh"]
        counts["on a boundary at the metric"] += int(edges.any() and send["metric"] in mode["thresh"])
        counts["on a boundary, natural"] += int(edges.any() and not send["force"])
        counts["negative at the metric"] += int((levels < 0).any())
        counts["saturated, T 2^23 - 1"] += int((levels > RD_MAX).all() and top)
        counts["2^23 - 2, T 2^23 - 1"] += int(send["metric"] == RD_MAX - 1 and top)
    return counts


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--nss-max", type=int, default=4)
    parser.add_argument("--nrx-max", type=int, default=8)
    parser.add_argument("--count", type=int, default=3)
    parser.add_argument("--burst", action="store_true",
                        help="end with a channel of 2048 tones four cycles apart")
    parser.add_argument("--bin-edges", action="store_true",
                        help="four phases of thresholds at and one LSB above tone metrics")
    parser.add_argument("--corners", action="store_true",
                        help="one phase per corner tone of the bin decision, some forced")
    parser.add_argument("--model", default="dmd_model.fixed_qrd")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    nss_max, m = args.nss_max, args.nrx_max
    rng = np.random.default_rng(0x51D + 16 * m + nss_max)
    mode_rng = np.random.default_rng(0xB1D + 16 * m + nss_max)
    fixed = importlib.import_module(args.model)
    tones = scenario_tones(rng, m, nss_max, args.count)
    burst_first = len(tones)
    if args.burst:
        tones += burst_tones(rng, m, nss_max)
    corner_first = len(tones)
    corners = []
    if args.corners:
        corner_rng = np.random.default_rng(0xC0E + 16 * m + nss_max)
        corners = (edge_search(corner_rng, fixed, m, nss_max)
                   + forced_tones(corner_rng, fixed, m, nss_max))
        tones += [(c["h"], c["nss"], c["nrx"], c["n0"]) for c in corners]
    n = len(tones)

    h = np.stack([t[0] for t in tones])
    nss = np.array([t[1] for t in tones], dtype=np.int64)
    nrx = np.array([t[2] for t in tones], dtype=np.int64)
    sigma = np.array([sigma_of(t[3]) for t in tones], dtype=np.int64)
    mods = rng.integers(0, 6, size=(n, 4)).astype(np.int64)
    for i, c in enumerate(corners):
        mods[corner_first + i] = c["mods"]

    ref = model_entry(fixed, h, nss, nrx, mods, sigma)
    if ref is None:
        sys.exit(f"gen_qrd: {args.model}.qr_entry takes no NRX, the exact check cannot run")
    own = reference_entry(h, nss, nrx, mods, sigma)
    for key in own:
        if not np.array_equal(np.asarray(ref[key]), own[key]):
            sys.exit(f"gen_qrd: {args.model} and the reference procedure differ in {key}")
    os.makedirs(args.out, exist_ok=True)

    # Forced diagonal words take the model's level units in place of the array's
    forced = {}
    if corners:
        diag, step = fixed.qr_diag(h, nss, mods, sigma, nrx=nrx)
        level = fixed.level(diag, step)
        for i, c in enumerate(corners):
            t = corner_first + i
            for p, word in c["force"].items():
                forced[(t, p)] = word
                diag[t, p] = word
                level[t, p] = fixed.level(word, step[t, p])
                ref["rdiag"][t, p] = fixed.rdiag_of(word, step[t, p])
        edge = on_boundary(fixed, diag, step)
    rdiag = np.asarray(ref["rdiag"], dtype=np.int64)
    metric = adapt.tone_metric(rdiag, nss)

    if args.bin_edges:
        phases, sends = bin_edge_plan(mode_rng, nss_max, nss, rdiag, metric)
    elif args.corners:
        phases = random_modes(mode_rng, nss_max, metric[:corner_first])
        sends = [(t, 0, None) for t in range(corner_first)]
        for t in range(corner_first, n):
            phases.append(corner_modes(mode_rng, nss_max, metric[t], len(phases)))
            sends += [(t, len(phases) - 1, c) for c in range(NCTX)]
    else:
        phases = random_modes(mode_rng, nss_max, metric)
        sends = [(t, 0, None) for t in range(n)]

    stim_lines, float_lines, exact_lines, mode_lines, force_lines = [], [], [], [], []
    corner_sends = []
    placed = []
    float_cache = {}
    for index, (t, phase, ctx) in enumerate(sends):
        if args.bin_edges or phase > 0:
            gap = 0 if index == 0 or sends[index - 1][1] != phase else int(rng.integers(4, 12))
            addr = index % TONES
        elif t >= burst_first:
            gap = 4
            addr = t % TONES
        else:
            gap = 4 if t < burst_first // 2 else int(rng.integers(4, 12))
            addr = t % TONES
        if ctx is None:
            ctx = int(rng.integers(0, 4))
        placed.append((t, phase, ctx))
        words = [gap, phase, ctx, addr, int(rng.integers(0, 2)),
                 int(nss[t]), int(nrx[t])] + [int(v) for v in mods[t]] + [int(sigma[t])]
        for j in range(nss_max):
            for r in range(m):
                words += [int(h[t, r, j, 0]), int(h[t, r, j, 1])]
        stim_lines.append(" ".join(str(w) for w in words))

        if t not in float_cache:
            perm = [int(v) for v in ref["perm"][t]]
            pos_mods = [int(v) for v in ref["mods"][t]]
            fields = expected_float(h[t], int(sigma[t]), int(nss[t]), int(nrx[t]), perm,
                                    pos_mods, nss_max, m)
            for p in range(nss_max):
                if (t, p) in forced:
                    fields[2 * p:2 * p + 2] = [float(rdiag[t, p]), 0.5]
            float_cache[t] = (" ".join(str(v) for v in perm + pos_mods)
                              + " " + " ".join(f"{v:.4f}" for v in fields))
        float_lines.append(float_cache[t])
        exact_lines.append(" ".join(str(v) for v in exact_fields(ref, t, nss_max, m)))
        mode_lines.append(" ".join(str(v) for v in tone_mode(phases[phase][ctx], metric[t], addr)))
        force_lines += [f"{index} {p} {forced[(t, p)]}" for p in range(nss_max) if (t, p) in forced]
        if t >= corner_first and corners:
            corner_sends.append({
                "phase": phase, "ctx": ctx, "force": corners[t - corner_first]["force"],
                "active": np.arange(nss_max) >= nss_max - nss[t], "level": level[t],
                "edge": edge[t], "rdiag": rdiag[t], "metric": int(metric[t])})

    at, below, unordered, clear, hidden = edge_counts(phases, placed, nss_max, nss, rdiag, metric)
    bins = np.bincount([int(line.split()[0]) for line in mode_lines], minlength=4)
    print(f"gen_qrd: tones by bin {' '.join(str(v) for v in bins)}; at T1..T3 "
          f"{' '.join(str(v) for v in at)}, one LSB below {' '.join(str(v) for v in below)}; "
          f"{unordered} under unordered thresholds, {clear} reaching a bin with ADAPT clear, "
          f"{hidden} whose bin needs the active positions")
    if args.bin_edges:
        missing = [name for name, count in
                   (("at T1", at[0]), ("at T2", at[1]), ("at T3", at[2]),
                    ("below T1", below[0]), ("below T2", below[1]), ("below T3", below[2]),
                    ("unordered", unordered), ("ADAPT clear", clear)) if count == 0]
        if nss_max > 1 and hidden == 0:
            missing.append("active positions")
        if missing:
            sys.exit(f"gen_qrd: the bin edges miss {', '.join(missing)}")

    if args.corners:
        counts = corner_counts(corner_sends, phases)
        print("gen_qrd: corner sends: " + "; ".join(f"{v} {k}" for k, v in counts.items())
              + f"; {len(force_lines)} forced words")
        missing = [k for k, v in counts.items() if v == 0]
        if missing:
            sys.exit(f"gen_qrd: the corners miss {', '.join(missing)}")

    n_sent = len(sends)
    first = burst_first if args.burst else n_sent
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        f.write(f"{n_sent} {first}\n" + "\n".join(stim_lines) + "\n")
    with open(os.path.join(args.out, "modes.txt"), "w") as f:
        f.write(f"{len(phases)}\n"
                + "\n".join(mode_line(mode) for modes in phases for mode in modes) + "\n")
    with open(os.path.join(args.out, "exp_float.txt"), "w") as f:
        f.write("\n".join(float_lines) + "\n")
    with open(os.path.join(args.out, "exp_exact.txt"), "w") as f:
        f.write("\n".join(exact_lines) + "\n")
    with open(os.path.join(args.out, "exp_mode.txt"), "w") as f:
        f.write("\n".join(mode_lines) + "\n")
    force_path = os.path.join(args.out, "force.txt")
    if args.corners:
        with open(force_path, "w") as f:
            f.write("".join(line + "\n" for line in force_lines))
    elif os.path.exists(force_path):
        os.remove(force_path)
    print(f"gen_qrd: {n_sent} tones ({n_sent - first} in the burst), {len(phases)} phases, "
          f"NSS_MAX {nss_max}, NRX_MAX {m}, expected entries from {args.model}, equal to the "
          f"reference procedure, bins from the model's adapt")


if __name__ == "__main__":
    main()
