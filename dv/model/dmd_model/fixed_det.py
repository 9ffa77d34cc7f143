# ----------------------------------------------------------------------------
# fixed_det.py: bit-exact detection datapath model
# ----------------------------------------------------------------------------
"""Fixed-point detection of a batch of vectors.

All quantities are int64 NumPy arrays holding the integers of the formats of
the Datca-MLD Algorithm Specification. Arrays are vectorized over ``n``
vectors. ``P`` is NSS_MAX (taken from the lattice arrays) and ``S`` the
survivor width of a batch (the largest K in it).

``meta`` is a dict of per-vector arrays of shape ``(n,)``:

* ``nss``, ``k``, ``m``, ``ped_shift`` for the stages,
* ``llr_factor`` (F = N0_INV x LLR_SCALE), ``clip``, ``label_map``
  ``(n, 12)`` and ``label_inv`` ``(n, 12)`` for the LLR unit.

``lattice`` is a dict of the store entry terms:

* ``perm`` ``(n, P)`` original stream at each position,
* ``mods`` ``(n, P)`` modulation code at each position,
* ``rdiag`` ``(n, P)`` u23.6,
* ``roff`` ``(n, NOFF, 2)`` s24.6 (Re, Im) at index j (j - 1) / 2 + i.

``survivors`` is a dict:

* ``valid`` ``(n, S)`` bool,
* ``ped`` ``(n, S)`` u18.0,
* ``sym`` ``(n, S, P, 2)`` decided levels per position and axis (0 if not),
* ``c`` ``(n, S, P, 2)`` s26.6 father terms per position and axis,
* ``pen`` ``(n, S, P, 2, 6)`` zero-forcing penalties per label bit, MSB
  first (0 outside zero-forcing layers).

Fields of invalid survivors carry no meaning and should not be compared.
"""

import math

import numpy as np

from . import constellation as cst

PED_W = 18
PED_MAX = (1 << PED_W) - 1
C_W = 26
RD_W = 23
RO_W = 24
Q_W = 18
N0_MIN = 16
BITS_MAX = 6
LABEL_BITS = 12
RE = 0
IM = 1

# hypothesis value larger than any PED
NONE = 1 << 40


# ----------------------------------------------------------------------------
# Arithmetic helpers
# ----------------------------------------------------------------------------
def saturate(value, width):
    """Clamp to the signed range of ``width`` bits."""
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def noise_terms(n0):
    """``(SIGMA, PED_SHIFT, N0_INV)`` of an N0 value (u32.0, 16 or more)."""
    n0 = int(n0)
    if n0 < N0_MIN:
        raise ValueError("N0 below the floor")
    sigma = math.isqrt(n0 << 8)
    exponent = n0.bit_length() - 1
    return sigma, exponent - 4, (1 << (exponent + 16)) // n0


def prior_gain(n0, llr_scale):
    """Prior gain G (u18.8) of an N0 value and LLR_SCALE."""
    factor = noise_terms(n0)[2] * int(llr_scale)
    gain_max = (1 << 18) - 1
    return gain_max if factor == 0 else min(gain_max, (1 << 32) // factor)


def layer_index(position, axis, nss_max):
    """Real layer number of a position and axis in detection order."""
    return 2 * (nss_max - 1 - position) + axis


def _col(values):
    return np.asarray(values, dtype=np.int64)[:, None]


# ----------------------------------------------------------------------------
# Rotation
# ----------------------------------------------------------------------------
def rotate(qh, y):
    """Father terms of the root, ``c = Q1^H y``.

    ``qh`` is ``(n, P, M, 2)`` s18.16 (row p of Q1^H, column r, Re/Im) and
    ``y`` ``(n, M, 2)`` s16.0, with M the NRX_MAX lanes. The sum runs over
    every lane and is exact. Returns ``c`` ``(n, P, 2)`` s26.6, saturated.
    """
    qh = np.asarray(qh, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)[:, None, :, :]
    acc_re = np.sum(qh[..., 0] * y[..., 0] - qh[..., 1] * y[..., 1], axis=-1)
    acc_im = np.sum(qh[..., 0] * y[..., 1] + qh[..., 1] * y[..., 0], axis=-1)
    acc = np.stack([acc_re, acc_im], axis=-1)
    return saturate((acc + (1 << 9)) >> 10, C_W)


def root(c, width):
    """Root survivor list: slot 0 valid with PED 0, the father terms ``c``."""
    n, nss_max, _ = c.shape
    valid = np.zeros((n, width), dtype=bool)
    valid[:, 0] = True
    return {
        "valid": valid,
        "ped": np.zeros((n, width), dtype=np.int64),
        "sym": np.zeros((n, width, nss_max, 2), dtype=np.int64),
        "c": np.broadcast_to(c[:, None], (n, width, nss_max, 2)).copy(),
        "pen": np.zeros((n, width, nss_max, 2, BITS_MAX), dtype=np.int64),
    }


# ----------------------------------------------------------------------------
# Enumeration and increments
# ----------------------------------------------------------------------------
def exact_slice(c, r, bits):
    """First child ``a0`` and direction ``delta`` from exact comparisons.

    ``a0 = clamp(2k + 1)`` with ``2kr <= c < 2(k+1)r``. A zero ``r`` (never
    produced by a valid store entry) slices to the edge on the sign of c.
    """
    c, r, bits = np.broadcast_arrays(*(np.asarray(v, dtype=np.int64) for v in (c, r, bits)))
    top = (np.int64(1) << bits) - 1
    k = np.where(r > 0, c // np.maximum(2 * r, 1), np.where(c >= 0, 64, -65))
    a0 = np.clip(2 * k + 1, -top, top)
    delta = np.where(c >= r * a0, 1, -1)
    return a0, delta


def children(c, r, bits, count):
    """Schnorr-Euchner children, ``(..., count)`` levels and validity.

    Children past the ``2**bits`` levels of the axis are invalid (level 0).
    """
    a0, delta = exact_slice(c, r, bits)
    table, ok = _child_table(count)
    bits = np.broadcast_to(np.asarray(bits, dtype=np.int64), a0.shape)
    index = (a0 + (np.int64(1) << bits) - 1) >> 1
    key = (bits * 64 + index) * 2 + (delta > 0)
    return table[key], ok[key]


_TABLES = {}


def _child_table(count):
    """Children of every (bits, first child, direction), flattened."""
    if count not in _TABLES:
        bits = np.arange(cst.B_MAX + 1)[:, None, None]
        index = np.arange(64)[None, :, None]
        delta = np.array([-1, 1])[None, None, :]
        top = (1 << bits) - 1
        a0 = np.clip(2 * index - top, -top, top)
        levels, ok = _children_of(a0 + 0 * delta, delta + 0 * a0, bits + 0 * a0, count)
        _TABLES[count] = (levels.reshape(-1, count), ok.reshape(-1, count))
    return _TABLES[count]


def _children_of(a0, delta, bits, count):
    """Zig-zag list from the first child: alternate sides, then run out the longer one."""
    top = ((np.int64(1) << np.asarray(bits, dtype=np.int64)) - 1) + np.zeros_like(a0)
    ahead = ((top - delta * a0) >> 1)[..., None]
    behind = ((top + delta * a0) >> 1)[..., None]
    paired = np.minimum(ahead, behind)
    rank = np.arange(count, dtype=np.int64)
    alternating = rank <= 2 * paired
    distance = np.where(alternating, (rank + 1) >> 1, rank - paired)
    side = np.where(alternating, np.where(rank & 1, 1, -1), np.where(ahead > behind, 1, -1))
    side = np.where(rank == 0, 0, side)
    levels = a0[..., None] + 2 * delta[..., None] * side * distance
    valid = rank < ahead + behind + 1
    return np.where(valid, levels, 0), valid


def increment(c, r, a, ped_shift):
    """Child increment of section 6.2 (all arguments broadcast)."""
    ped_shift = np.asarray(ped_shift, dtype=np.int64)
    e = np.asarray(c, dtype=np.int64) - np.asarray(r, dtype=np.int64) * np.asarray(a, dtype=np.int64)
    m = np.abs(e) >> (ped_shift >> 1)
    m = np.minimum(m, (1 << 16) - 1)
    return np.minimum(PED_MAX, (m * m) >> (12 + (ped_shift & 1)))


def flip_neighbours(a0, bits, j):
    """Nearest levels on either side of ``a0``'s label run for label bit ``j``.

    Gray label bit ``j`` (MSB first) is bit ``q = bits - 1 - j`` of the
    label, which changes between level indices ``i`` and ``i + 1`` exactly
    when ``(i + 1) mod 2**(q+1) == 2**q``. Returns ``(left, left_ok, right,
    right_ok)`` as levels.
    """
    top = (np.int64(1) << bits) - 1
    index = (a0 + top) >> 1
    q = np.maximum(bits - 1 - j, 0)
    half = np.int64(1) << q
    run = half << 1
    start = half + ((index - half) // run) * run
    left = start - 1
    right = start + run
    count = top + 1
    return 2 * left - top, left >= 0, 2 * right - top, right < count


def flip_level(c, r, a0, bits, j):
    """Flipped level of label bit ``j`` by the rule of section 6.4.

    The nearer of the two run neighbours by level index, a tie going to the
    side of ``c``. For the sign bit this is the innermost level across zero.
    """
    left, left_ok, right, right_ok = flip_neighbours(a0, bits, j)
    above = np.asarray(c, dtype=np.int64) >= np.asarray(r, dtype=np.int64) * a0
    nearer_right = (right - a0) < (a0 - left)
    tie = (right - a0) == (a0 - left)
    take_right = right_ok & (~left_ok | nearer_right | (tie & above))
    return np.where(take_right, right, left)


def zf_penalties(c, r, bits, a0, ped_shift):
    """Penalties ``(..., 6)`` of a zero-forcing axis, bits at or above B zero."""
    inc0 = increment(c, r, a0, ped_shift)
    out = np.zeros(np.shape(a0) + (BITS_MAX,), dtype=np.int64)
    for j in range(BITS_MAX):
        used = j < bits
        flipped = flip_level(c, r, a0, bits, j)
        out[..., j] = np.where(used, increment(c, r, flipped, ped_shift) - inc0, 0)
    return out


# ----------------------------------------------------------------------------
# Layers
# ----------------------------------------------------------------------------
class OrderError(AssertionError):
    """A parent's child list is not sorted, which the merge network needs."""


def check_sorted(key):
    """Raise ``OrderError`` unless every list along the last axis is non-decreasing."""
    key = np.asarray(key)
    falls = np.diff(key, axis=-1) < 0
    if np.any(falls):
        where = tuple(int(i) for i in np.argwhere(falls)[0])
        raise OrderError(f"child list {where[:-1]} falls after rank {where[-1]}")


def _gather(array, parent):
    rows = np.arange(array.shape[0])[:, None]
    return array[rows, parent]


def kbest_layer(surv, position, axis, r, bits, k, ped_shift):
    """One K-best layer over a survivor dict (rows of one batch).

    ``r``, ``bits``, ``k`` and ``ped_shift`` are ``(n,)``. Returns the new
    survivor dict, ordered by (validity, PED, parent rank, child rank).
    """
    n, width = surv["ped"].shape
    term = surv["c"][:, :, position, axis]
    level, child_ok = children(term, _col(r), _col(bits), width)
    child_ok &= np.arange(width)[None, None, :] < _col(k)[:, :, None]
    inc = increment(term[..., None], _col(r)[:, :, None], level, _col(ped_shift)[:, :, None])
    cand_ped = np.minimum(PED_MAX, surv["ped"][..., None] + inc)
    cand_valid = surv["valid"][..., None] & child_ok
    check_sorted(np.where(cand_valid, cand_ped, PED_MAX + 1))
    cand_ped = cand_ped.reshape(n, -1)
    cand_valid = cand_valid.reshape(n, -1)

    key = np.where(cand_valid, cand_ped, PED_MAX + 1)
    select = np.argsort(key, axis=1, kind="stable")[:, :width]
    parent = select // width
    out = {"sym": _gather(surv["sym"], parent), "c": _gather(surv["c"], parent)}
    # penalties are nonzero only from the first zero-forcing layer on
    out["pen"] = _gather(surv["pen"], parent) if np.any(surv["pen"]) else surv["pen"]
    out["ped"] = np.take_along_axis(cand_ped, select, axis=1)
    out["valid"] = np.take_along_axis(cand_valid, select, axis=1) & (np.arange(width)[None, :] < _col(k))
    out["sym"][:, :, position, axis] = np.take_along_axis(level.reshape(n, -1), select, axis=1)
    return out


def zf_layer(surv, position, axis, r, bits, ped_shift):
    """One zero-forcing layer: every parent keeps its first child, in order."""
    term = surv["c"][:, :, position, axis]
    a0, _ = exact_slice(term, _col(r), _col(bits))
    out = dict(surv)
    out["ped"] = np.minimum(PED_MAX, surv["ped"] + increment(term, _col(r), a0, _col(ped_shift)))
    out["sym"] = surv["sym"].copy()
    out["sym"][:, :, position, axis] = a0
    out["pen"] = surv["pen"].copy()
    out["pen"][:, :, position, axis, :] = zf_penalties(term, _col(r), _col(bits), a0, _col(ped_shift))
    return out


def update(surv, lattice, position):
    """Subtract the interference of the decided position from later ones."""
    out = dict(surv)
    out["c"] = surv["c"].copy()
    a_re = surv["sym"][:, :, position, RE]
    a_im = surv["sym"][:, :, position, IM]
    base = position * (position - 1) // 2
    for i in range(position):
        r_re = _col(lattice["roff"][:, base + i, RE])
        r_im = _col(lattice["roff"][:, base + i, IM])
        c_re = surv["c"][:, :, i, RE]
        c_im = surv["c"][:, :, i, IM]
        out["c"][:, :, i, RE] = saturate(c_re - r_re * a_re + r_im * a_im, C_W)
        out["c"][:, :, i, IM] = saturate(c_im - r_im * a_re - r_re * a_im, C_W)
    return out


def _rows(surv, rows):
    if rows is None:
        return surv
    return {name: value[rows] for name, value in surv.items()}


def _put(dest, rows, src):
    if rows is None:
        dest.update(src)
        return
    for name, value in src.items():
        if dest[name] is value:
            continue
        dest[name] = dest[name].copy()
        dest[name][rows] = value


def _subset(mask):
    """Row selection of a mask, ``None`` meaning every row."""
    if np.all(mask):
        return None
    return np.nonzero(mask)[0]


def _pick(array, rows):
    return array if rows is None else array[rows]


def stage(meta, lattice, survivors, index=None):
    """One detection stage, returning ``(survivors, penalties)``.

    ``index`` (1 to P, default ``meta["stage"]``) selects position
    ``P - index``. Vectors whose NSS leaves the position inactive pass
    through unchanged. ``penalties`` is ``(n, S, 2, 6)``, the zero-forcing
    penalties of this position in the order of the returned survivors.
    """
    if index is None:
        index = int(meta["stage"])
    nss_max = lattice["rdiag"].shape[1]
    position = nss_max - index
    nss = np.asarray(meta["nss"], dtype=np.int64)
    m = np.asarray(meta["m"], dtype=np.int64)
    k = np.asarray(meta["k"], dtype=np.int64)
    ped_shift = np.asarray(meta["ped_shift"], dtype=np.int64)
    r = np.asarray(lattice["rdiag"][:, position], dtype=np.int64)
    bits = np.asarray(lattice["mods"][:, position], dtype=np.int64) + 1

    out = dict(survivors)
    active = position >= nss_max - nss
    for axis in (RE, IM):
        layer = layer_index(position, axis, nss_max)
        zf = active & (layer >= 2 * nss - m)
        kb = active & ~zf
        if np.any(kb):
            rows = _subset(kb)
            args = [_pick(v, rows) for v in (r, bits, k, ped_shift)]
            _put(out, rows, kbest_layer(_rows(out, rows), position, axis, *args))
        if np.any(zf):
            rows = _subset(zf)
            args = [_pick(v, rows) for v in (r, bits, ped_shift)]
            _put(out, rows, zf_layer(_rows(out, rows), position, axis, *args))
    if np.any(active):
        rows = _subset(active)
        sub = {"roff": _pick(lattice["roff"], rows)}
        _put(out, rows, update(_rows(out, rows), sub, position))
    return out, out["pen"][:, :, position].copy()


# ----------------------------------------------------------------------------
# LLR
# ----------------------------------------------------------------------------
def natural_llr(meta, lattice, survivors, llr_w):
    """Max-log LLRs and hard bits per position in natural bit order.

    Returns ``llr``, ``hard``, ``saturated`` and ``clipped`` arrays of shape
    ``(n, P, 12)``. Entries past ``2B`` and of inactive positions are 0.
    """
    valid = survivors["valid"]
    ped = survivors["ped"]
    n, width = ped.shape
    nss_max = lattice["rdiag"].shape[1]
    nss = np.asarray(meta["nss"], dtype=np.int64)
    m = np.asarray(meta["m"], dtype=np.int64)
    factor = _col(meta["llr_factor"])[:, 0]
    limit = (1 << (llr_w - 1)) - 1
    clip = np.minimum(np.asarray(meta["clip"], dtype=np.int64), limit)

    own = np.where(valid, ped, NONE)
    best = np.argmin(own, axis=1)
    rows = np.arange(n)

    llr = np.zeros((n, nss_max, LABEL_BITS), dtype=np.int64)
    hard = np.zeros((n, nss_max, LABEL_BITS), dtype=np.int64)
    saturated = np.zeros((n, nss_max, LABEL_BITS), dtype=bool)
    clipped = np.zeros((n, nss_max, LABEL_BITS), dtype=bool)
    for position in range(nss_max):
        bits = np.asarray(lattice["mods"][:, position], dtype=np.int64) + 1
        active = position >= nss_max - nss
        top = (np.int64(1) << bits) - 1
        for axis in (RE, IM):
            zf = active & (layer_index(position, axis, nss_max) >= 2 * nss - m)
            level = np.clip(survivors["sym"][:, :, position, axis], -top[:, None], top[:, None])
            label = cst.gray_label(level, bits[:, None])
            for j in range(BITS_MAX):
                used = active & (j < bits)
                shift = np.maximum(bits - 1 - j, 0)[:, None]
                bit = (label >> shift) & 1
                l0 = np.min(np.where(bit == 0, own, NONE), axis=1)
                l1 = np.min(np.where(bit == 1, own, NONE), axis=1)
                flipped = np.where(valid, np.minimum(PED_MAX, ped + survivors["pen"][:, :, position, axis, j]), NONE)
                l0 = np.where(zf, np.minimum(l0, np.min(np.where(bit == 1, flipped, NONE), axis=1)), l0)
                l1 = np.where(zf, np.minimum(l1, np.min(np.where(bit == 0, flipped, NONE), axis=1)), l1)

                both = (l0 < NONE) & (l1 < NONE)
                diff = np.where(both, l1 - l0, 0)
                mag = (np.abs(diff) * factor + (1 << 23)) >> 24
                value = np.sign(diff) * np.minimum(mag, limit)
                value = np.where(l0 >= NONE, -clip, np.where(l1 >= NONE, clip, value))

                column = axis * bits + j
                keep = used
                llr[rows[keep], position, column[keep]] = value[keep]
                hard[rows[keep], position, column[keep]] = bit[rows, best][keep]
                saturated[rows[keep], position, column[keep]] = (both & (mag > limit))[keep]
                clipped[rows[keep], position, column[keep]] = (~both)[keep]
    return llr, hard, saturated, clipped


def llr(meta, lattice, survivors, llr_w=8):
    """Output LLRs and hard bits in stream order after the label map.

    Returns a dict: ``llr`` and ``hard`` ``(n, P, 12)`` indexed by original
    stream and output bit, ``sat_count`` and ``clip_count`` ``(n,)`` over
    natural bits of active streams, and ``best`` ``(n,)`` the slot of the
    minimum-PED candidate.
    """
    nat_llr, nat_hard, saturated, clipped = natural_llr(meta, lattice, survivors, llr_w)
    n, nss_max, _ = nat_llr.shape
    nss = np.asarray(meta["nss"], dtype=np.int64)
    label_map = np.asarray(meta["label_map"], dtype=np.int64)
    label_inv = np.asarray(meta["label_inv"], dtype=np.int64)
    rows = np.arange(n)

    out_llr = np.zeros_like(nat_llr)
    out_hard = np.zeros_like(nat_hard)
    for position in range(nss_max):
        active = position >= nss_max - nss
        bits = np.asarray(lattice["mods"][:, position], dtype=np.int64) + 1
        stream = np.asarray(lattice["perm"][:, position], dtype=np.int64)
        for k in range(LABEL_BITS):
            source = label_map[:, k]
            present = active & (source < 2 * bits)
            index = np.minimum(source, LABEL_BITS - 1)
            value = nat_llr[rows, position, index]
            bit = nat_hard[rows, position, index]
            invert = label_inv[:, k] != 0
            value = np.where(invert, -value, value)
            bit = np.where(invert, 1 - bit, bit)
            out_llr[rows[present], stream[present], k] = value[present]
            out_hard[rows[present], stream[present], k] = bit[present]

    own = np.where(survivors["valid"], survivors["ped"], NONE)
    return {
        "llr": out_llr,
        "hard": out_hard,
        "sat_count": saturated.reshape(n, -1).sum(axis=1),
        "clip_count": clipped.reshape(n, -1).sum(axis=1),
        "best": np.argmin(own, axis=1),
    }


# ----------------------------------------------------------------------------
# Whole vector
# ----------------------------------------------------------------------------
def detect(meta, lattice, qh, y, llr_w=8, width=None, keep_stages=False):
    """Rotation, every stage and the LLR unit for a batch.

    ``width`` is the survivor width (default the largest K of the batch).
    Returns the ``llr`` dict with ``survivors`` (final list) added, and
    ``stages`` (the list after each stage) when ``keep_stages`` is set.
    """
    nss_max = lattice["rdiag"].shape[1]
    if width is None:
        width = int(np.max(meta["k"]))
    surv = root(rotate(qh, y), width)
    history = []
    for index in range(1, nss_max + 1):
        surv, _ = stage(meta, lattice, surv, index)
        if keep_stages:
            history.append(surv)
    result = llr(meta, lattice, surv, llr_w)
    result["survivors"] = surv
    if keep_stages:
        result["stages"] = history
    return result


def uniform_meta(n, nss, k, m, n0, llr_scale=16, clip=127, label_map=None, label_inv=None):
    """``meta`` for ``n`` vectors sharing one mode (identity labels by default)."""
    _, ped_shift, n0_inv = noise_terms(n0)
    label_map = np.arange(LABEL_BITS) if label_map is None else np.asarray(label_map)
    label_inv = np.zeros(LABEL_BITS, dtype=np.int64) if label_inv is None else np.asarray(label_inv)
    return {
        "nss": np.full(n, nss, dtype=np.int64),
        "k": np.full(n, k, dtype=np.int64),
        "m": np.full(n, m, dtype=np.int64),
        "ped_shift": np.full(n, ped_shift, dtype=np.int64),
        "llr_factor": np.full(n, n0_inv * llr_scale, dtype=np.int64),
        "clip": np.full(n, clip, dtype=np.int64),
        "label_map": np.tile(label_map.astype(np.int64), (n, 1)),
        "label_inv": np.tile(label_inv.astype(np.int64), (n, 1)),
    }
