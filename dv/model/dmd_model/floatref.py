# ----------------------------------------------------------------------------
# floatref.py: double-precision sorted QR, K-best and exhaustive search
# ----------------------------------------------------------------------------
"""Floating-point references for the detector.

Every function works on a batch of ``n`` vectors. ``h`` has shape
``(n, nrx, NSS_MAX)`` and ``y`` shape ``(n, nrx)`` for any antenna count
``nrx`` up to ``NRX_MAX``. ``n0`` is a scalar or one
value per vector. ``mod_bits`` gives the bits per axis of each original
stream (an int for all streams, or a sequence of ``nss`` values).

Bit arrays have shape ``(n, NSS_MAX, BITS_MAX)``. Stream ``s`` uses the
first ``2 * b_s`` entries in natural order (Re label MSB first, then Im
label MSB first) and the rest are zero.

LLRs are ``(L1 - L0) / N0``, positive favouring 0. A priori LLRs ``priors``
share that shape, order and unit and enter in the max-log sense: a symbol
vector pays ``abs(L_A)`` for every bit that differs from the sign of its
prior. The K-best list is formed without them.
"""

from dataclasses import dataclass, field

import numpy as np

from . import constellation as cst

N_RX = 4
NRX_MAX = 8
NSS_MAX = 4
BITS_MAX = 2 * cst.B_MAX

RE = 0
IM = 1


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def _stream_bits_array(nss, mod_bits):
    """Bits per axis of every original stream, 0 for inactive ones."""
    out = np.zeros(NSS_MAX, dtype=np.int64)
    values = np.broadcast_to(np.asarray(mod_bits, dtype=np.int64), (nss,))
    if np.any(values < cst.B_MIN) or np.any(values > cst.B_MAX):
        raise ValueError("bits per axis must be 1..6")
    out[:nss] = values
    return out


def _per_vector(value, n):
    return np.broadcast_to(np.asarray(value, dtype=np.float64), (n,)).copy()


def place_axis_bits(out, values, b, axis):
    """Write per-axis bit values into natural-order stream slots.

    ``out`` is ``(n, BITS_MAX)``, ``values`` is ``(n, width)`` MSB first and
    ``b`` is ``(n,)``. Entries past ``b`` are dropped.
    """
    n, width = values.shape
    k = np.arange(width)[None, :]
    col = axis * b[:, None] + k
    keep = k < b[:, None]
    rows = np.broadcast_to(np.arange(n)[:, None], (n, width))
    out[rows[keep], col[keep]] = values[keep]


def levels_to_bits(a, pos_bits):
    """Natural-order bits ``(n, NSS_MAX, BITS_MAX)`` of level pairs.

    ``a`` is ``(n, NSS_MAX, 2)`` (Re, Im) and ``pos_bits`` ``(n, NSS_MAX)``
    with 0 marking an unused stream.
    """
    n = a.shape[0]
    out = np.zeros((n, NSS_MAX, BITS_MAX), dtype=np.int8)
    for s in range(NSS_MAX):
        b = pos_bits[:, s]
        if not np.any(b):
            continue
        width = int(b.max())
        b_safe = np.maximum(b, 1)
        for axis in (RE, IM):
            bits = cst.axis_bits(a[:, s, axis], b_safe, width)
            bits = np.where((b > 0)[:, None], bits, 0)
            place_axis_bits(out[:, s, :], bits, b, axis)
    return out


# ----------------------------------------------------------------------------
# Sorted MMSE QR
# ----------------------------------------------------------------------------
@dataclass
class QrResult:
    """Sorted MMSE QR of a batch.

    ``perm[:, p]`` is the original column placed at position ``p``.
    ``extended`` is ``[H_perm; sqrt(N0) I]`` (nrx + NSS_MAX rows) with
    inactive columns zeroed, ``q`` its thin Q and ``r`` its R (real positive
    diagonal). ``q1h`` is the conjugate transpose of the upper nrx rows of
    ``q``. ``rt`` is ``r`` in level units (column scaled by the step of its
    position, 1 for inactive positions). ``pos_bits`` gives the bits per
    axis at each position, 0 when inactive.
    """

    perm: np.ndarray
    extended: np.ndarray
    q: np.ndarray
    r: np.ndarray
    q1h: np.ndarray
    rt: np.ndarray
    pos_bits: np.ndarray


def sorted_mmse_qr(h, n0, nss, mod_bits=1):
    """Sorted MMSE QR of ``[H_perm; sqrt(N0) I]`` for every vector.

    Active columns are sorted by ascending norm (lower original index on a
    tie) and placed after the inactive ones, so the strongest column sits at
    the last position and is detected first.
    """
    h = np.asarray(h, dtype=np.complex128)
    n = h.shape[0]
    n0 = _per_vector(n0, n)
    stream_bits = _stream_bits_array(nss, mod_bits)
    first = NSS_MAX - nss

    norms = np.linalg.norm(h[:, :, :nss], axis=1)
    order = np.argsort(norms, axis=1, kind="stable")
    inactive = np.broadcast_to(np.arange(nss, NSS_MAX), (n, first))
    perm = np.concatenate([inactive, order], axis=1).astype(np.int64)

    h_perm = np.take_along_axis(h, perm[:, None, :], axis=2).copy()
    h_perm[:, :, :first] = 0.0
    sigma = np.sqrt(n0)[:, None, None] * np.eye(NSS_MAX)
    extended = np.concatenate([h_perm, sigma], axis=1)

    q, r = np.linalg.qr(extended)
    diag = np.diagonal(r, axis1=1, axis2=2)
    mag = np.abs(diag)
    phase = np.where(mag > 0, diag / np.where(mag > 0, mag, 1.0), 1.0)
    q = q * phase[:, None, :]
    r = np.triu(np.conj(phase)[:, :, None] * r)
    idx = np.arange(NSS_MAX)
    r[:, idx, idx] = mag

    pos_bits = stream_bits[perm]
    pos_bits[:, :first] = 0
    d_pos = np.where(pos_bits > 0, cst.step(np.maximum(pos_bits, 1)), 1.0)
    rt = r * d_pos[:, None, :]
    q1h = np.conj(np.swapaxes(q[:, : h.shape[1], :], 1, 2))
    return QrResult(perm, extended, q, r, q1h, rt, pos_bits)


def qr_errors(qr):
    """Worst-case errors of a ``QrResult``, one float per check.

    Keys: ``unitary`` (Q^H Q - I), ``lower`` (entries below the diagonal of
    R), ``diag_imag`` (imaginary part of the diagonal), ``diag_min``
    (smallest diagonal entry, must be positive) and ``product``
    (``[H_perm; sigma I] - Q R``).
    """
    q, r = qr.q, qr.r
    eye = np.eye(NSS_MAX)
    gram = np.conj(np.swapaxes(q, 1, 2)) @ q
    diag = np.diagonal(r, axis1=1, axis2=2)
    return {
        "unitary": float(np.max(np.abs(gram - eye))),
        "lower": float(np.max(np.abs(np.tril(r, -1)))),
        "diag_imag": float(np.max(np.abs(diag.imag))),
        "diag_min": float(np.min(diag.real)),
        "product": float(np.max(np.abs(qr.extended - q @ r))),
    }


# ----------------------------------------------------------------------------
# Enumeration
# ----------------------------------------------------------------------------
def slice_axis(father, r, top):
    """Exact slice and zig-zag direction of one real axis.

    ``a0 = 2k + 1`` with ``2k r <= c < 2(k+1) r``, clamped to ``+-top``.
    The direction is +1 when ``c >= r a0``, else -1.
    """
    with np.errstate(divide="ignore", invalid="ignore"):
        k = np.floor(father / (2.0 * r))
    k = np.where(2.0 * k * r > father, k - 1.0, k)
    k = np.where(2.0 * (k + 1.0) * r <= father, k + 1.0, k)
    k = np.clip(k, -(2.0**cst.B_MAX), 2.0**cst.B_MAX)
    a0 = np.clip(2 * k.astype(np.int64) + 1, -top, top)
    delta = np.where(father >= r * a0, 1, -1).astype(np.int64)
    return a0, delta


def enumerate_children(father, r, top, count):
    """First ``count`` children per parent in Schnorr-Euchner order.

    ``father`` is ``(n, S)``, ``r`` and ``top`` broadcast to it. Returns
    levels ``(n, S, count)`` and a validity mask. The list runs a0,
    a0+2d, a0-2d, a0+4d, ... skipping levels outside the range.
    """
    a0, delta = slice_axis(father, r, top)
    top = np.broadcast_to(top, a0.shape)
    ahead = ((top - delta * a0) >> 1)[..., None]
    behind = ((top + delta * a0) >> 1)[..., None]
    paired = np.minimum(ahead, behind)

    # alternate while both sides last, then run out the longer side
    rank = np.arange(count, dtype=np.int64)
    alternating = rank <= 2 * paired
    distance = np.where(alternating, (rank + 1) >> 1, rank - paired)
    side = np.where(alternating, np.where(rank & 1, 1, -1), np.where(ahead > behind, 1, -1))
    side = np.where(rank == 0, 0, side)
    children = a0[..., None] + 2 * delta[..., None] * side * distance
    valid = rank < ahead + behind + 1
    return np.where(valid, children, 0), valid


def zf_penalties(father, r, b, a0, width):
    """Per-bit penalties of a zero-forcing axis.

    For each label bit, the increment of the nearest level whose bit
    differs from a0's, minus a0's increment. Bits at or past ``b`` are 0.
    """
    return zf_flips(father, r, b, a0, width)[0]


def zf_flips(father, r, b, a0, width):
    """Per-bit penalties and flipped levels of a zero-forcing axis.

    The flipped level of a bit is the level of smallest increment whose
    label bit differs from a0's (the first on a tie). Bits at or past ``b``
    have penalty 0 and the flipped level a0.
    """
    top_all = (1 << int(np.max(b))) - 1
    grid = np.arange(-top_all, top_all + 1, 2, dtype=np.int64)
    b_full = np.broadcast_to(b, father.shape)[..., None]
    top = (np.left_shift(1, b_full)) - 1
    inside = np.abs(grid) <= top
    inc_all = np.where(inside, (father[..., None] - r[..., None] * grid) ** 2, np.inf)
    inc0 = (father - r * a0) ** 2
    label_all = cst.gray_label(np.clip(grid, -top, top), b_full)
    label0 = cst.gray_label(a0, b_full[..., 0])
    out = np.zeros(father.shape + (width,))
    flipped = np.zeros(father.shape + (width,), dtype=np.int64)
    for k in range(width):
        shift = b_full - 1 - k
        used = shift[..., 0] >= 0
        shift = np.maximum(shift, 0)
        differ = ((label_all >> shift) & 1) != ((label0[..., None] >> shift) & 1)
        options = np.where(differ & inside, inc_all, np.inf)
        nearest = np.argmin(options, axis=-1)
        best = np.take_along_axis(options, nearest[..., None], axis=-1)[..., 0]
        out[..., k] = np.where(used, best - inc0, 0.0)
        flipped[..., k] = np.where(used, grid[nearest], a0)
    return out, flipped


# ----------------------------------------------------------------------------
# K-best on the triangular system
# ----------------------------------------------------------------------------
@dataclass
class Candidates:
    """Survivor list of a batch after some layers.

    ``ped`` ``(n, S)``, ``valid`` ``(n, S)``, ``levels`` ``(n, S, NSS_MAX,
    2)`` per position (0 where undecided), ``penalty`` ``(n, S, NSS_MAX, 2,
    B_MAX)`` for zero-forcing axes with ``flipped`` the flipped level of
    each penalty, ``ped_path`` ``(n, S, layers)`` the PED after each layer
    along the survivor's path, and ``zf`` ``(NSS_MAX, 2)`` marking
    zero-forcing axes.
    """

    ped: np.ndarray
    valid: np.ndarray
    levels: np.ndarray
    penalty: np.ndarray
    ped_path: np.ndarray
    zf: np.ndarray
    father: np.ndarray = field(repr=False, default=None)
    flipped: np.ndarray = field(repr=False, default=None)


def detection_layers(nss):
    """Real layers in detection order as ``(position, axis)`` pairs."""
    return [(p, axis) for p in range(NSS_MAX - 1, NSS_MAX - nss - 1, -1) for axis in (RE, IM)]


def _gather(array, parent):
    rows = np.arange(array.shape[0])[:, None]
    return array[rows, parent]


def _take_last(array, index):
    """``take_along_axis`` on the last axis by flat fancy indexing."""
    lead = array.shape[:-1]
    flat = array.reshape(-1, array.shape[-1])
    rows = np.arange(flat.shape[0])[:, None]
    return flat[rows, index.reshape(flat.shape[0], -1)].reshape(lead + (index.shape[-1],))


def kbest_triangular(rt, yp, pos_bits, nss, k, m, trace=None):
    """K-best search on ``||y' - R~ a||^2`` over level vectors ``a``.

    ``rt`` ``(n, 4, 4)`` and ``yp`` ``(n, 4)`` are in position order and
    ``pos_bits`` ``(n, 4)`` gives bits per axis per position. The last ``m``
    active layers are zero-forcing. When ``trace`` is a list, one dict per
    layer is appended with the enumerated candidates and the selection.
    Returns the final ``Candidates``.
    """
    rt = np.asarray(rt, dtype=np.complex128)
    yp = np.asarray(yp, dtype=np.complex128)
    n = yp.shape[0]
    layers = detection_layers(nss)
    if not 0 <= m <= len(layers):
        raise ValueError("M must lie in 0..2*NSS")
    if k < 1:
        raise ValueError("K must be at least 1")
    zf_start = len(layers) - m

    zf = np.zeros((NSS_MAX, 2), dtype=bool)
    ped = np.zeros((n, 1))
    valid = np.ones((n, 1), dtype=bool)
    levels = np.zeros((n, 1, NSS_MAX, 2), dtype=np.int64)
    penalty = np.zeros((n, 1, NSS_MAX, 2, cst.B_MAX))
    flipped = np.zeros((n, 1, NSS_MAX, 2, cst.B_MAX), dtype=np.int64)
    ped_path = np.zeros((n, 1, 0))
    father = yp[:, None, :].copy()

    for index, (p, axis) in enumerate(layers):
        r = rt[:, p, p].real[:, None]
        b = pos_bits[:, p][:, None]
        top = cst.max_level(b)
        term = father[:, :, p].real if axis == RE else father[:, :, p].imag

        if index >= zf_start:
            zf[p, axis] = True
            a0, _ = slice_axis(term, r, top)
            ped = ped + (term - r * a0) ** 2
            levels = levels.copy()
            levels[:, :, p, axis] = a0
            width = int(np.max(b))
            penalty = penalty.copy()
            flipped = flipped.copy()
            penalty[:, :, p, axis, :width], flipped[:, :, p, axis, :width] = zf_flips(term, r, b, a0, width)
            if trace is not None:
                trace.append({"position": p, "axis": axis, "kind": "zf", "ped": ped.copy(), "valid": valid.copy()})
        else:
            count = min(k, 1 << int(np.max(b)))
            children, child_valid = enumerate_children(term, r, top, count)
            increment = (term[..., None] - r[..., None] * children) ** 2
            cand_ped = ped[..., None] + increment
            cand_valid = valid[..., None] & child_valid
            parents = ped.shape[1]
            flat_ped = cand_ped.reshape(n, -1)
            flat_valid = cand_valid.reshape(n, -1)
            key = np.where(flat_valid, flat_ped, np.inf)
            keep = min(k, key.shape[1])
            select = np.argsort(key, axis=1, kind="stable")[:, :keep]
            parent = select // count
            rank = select % count

            ped = _take_last(flat_ped, select)
            valid = _take_last(flat_valid, select)
            levels = _gather(levels, parent)
            levels[:, :, p, axis] = _take_last(children.reshape(n, -1), select)
            penalty = _gather(penalty, parent)
            flipped = _gather(flipped, parent)
            ped_path = _gather(ped_path, parent)
            father = _gather(father, parent)
            if trace is not None:
                trace.append(
                    {
                        "position": p,
                        "axis": axis,
                        "kind": "kbest",
                        "parents": parents,
                        "children": children,
                        "child_valid": child_valid,
                        "cand_ped": cand_ped,
                        "cand_valid": cand_valid,
                        "select": select,
                        "parent": parent,
                        "rank": rank,
                        "ped": ped.copy(),
                        "valid": valid.copy(),
                    }
                )

        ped_path = np.concatenate([ped_path, ped[..., None]], axis=2)
        if axis == IM:
            symbol = levels[:, :, p, RE] + 1j * levels[:, :, p, IM]
            father = father - rt[:, None, :, p] * symbol[..., None] * (np.arange(NSS_MAX) < p)

    return Candidates(ped, valid, levels, penalty, ped_path, zf, father, flipped)


def axis_priors(priors, b, axis, width):
    """A priori LLRs ``(n, width)`` of one axis from natural-order ``(n, BITS_MAX)`` values.

    Entries at or past ``b`` are zero.
    """
    n = priors.shape[0]
    k = np.arange(width)[None, :]
    column = np.minimum(axis * b[:, None] + k, BITS_MAX - 1)
    values = priors[np.arange(n)[:, None], column]
    return np.where(k < b[:, None], values, 0.0)


def label_cost(bits, prior):
    """Max-log prior cost of label bits ``(..., width)`` against priors ``(n, width)``."""
    shape = (prior.shape[0],) + (1,) * (bits.ndim - 2) + (prior.shape[1],)
    prior = prior.reshape(shape)
    return np.sum(np.where(bits != (prior < 0), np.abs(prior), 0.0), axis=-1)


def max_log_llr(cands, pos_bits, n0, clip, priors=None):
    """Max-log LLRs and hard bits per position, natural bit order.

    ``priors`` ``(n, NSS_MAX, BITS_MAX)`` holds the a priori LLRs by
    position. Returns ``(llr, extrinsic, hard, best_levels)``: a posteriori
    and extrinsic LLRs ``(n, NSS_MAX, BITS_MAX)``, a missing side giving
    ``+-clip`` in both, and int8 hard bits. A hard bit follows the sign of
    the a posteriori difference, and where it is zero or one side is
    missing, the candidate with the lowest total (the lowest rank on a tie).
    """
    n = cands.ped.shape[0]
    n0 = _per_vector(n0, n)
    if priors is None:
        priors = np.zeros((n, NSS_MAX, BITS_MAX))

    # totals in LLR units: PED / N0 plus the cost of every decided label
    metric = np.where(cands.valid, cands.ped / n0[:, None], np.inf)
    cost = {}
    for p in range(NSS_MAX):
        b = pos_bits[:, p]
        if not np.any(b):
            continue
        width = int(b.max())
        b_safe = np.maximum(b, 1)
        for axis in (RE, IM):
            prior = axis_priors(priors[:, p], b, axis, width)
            bits = cst.axis_bits(cands.levels[:, :, p, axis], b_safe[:, None], width)
            cost[p, axis] = label_cost(bits, prior)
            metric = metric + cost[p, axis]

    llr = np.zeros((n, NSS_MAX, BITS_MAX))
    extrinsic = np.zeros((n, NSS_MAX, BITS_MAX))
    hard = np.zeros((n, NSS_MAX, BITS_MAX), dtype=np.int8)
    best = np.argmin(metric, axis=1)
    rows = np.arange(n)
    for p in range(NSS_MAX):
        b = pos_bits[:, p]
        if not np.any(b):
            continue
        width = int(b.max())
        b_safe = np.maximum(b, 1)
        for axis in (RE, IM):
            prior = axis_priors(priors[:, p], b, axis, width)
            bits = cst.axis_bits(cands.levels[:, :, p, axis], b_safe[:, None], width)
            l0 = np.min(np.where(bits == 0, metric[..., None], np.inf), axis=1)
            l1 = np.min(np.where(bits == 1, metric[..., None], np.inf), axis=1)
            if cands.zf[p, axis]:
                flipped = cands.flipped[:, :, p, axis, :width]
                delta = np.stack(
                    [label_cost(cst.axis_bits(flipped[..., j], b_safe[:, None], width), prior) for j in range(width)],
                    axis=-1,
                )
                delta = delta - cost[p, axis][..., None]
                hyp = metric[..., None] + cands.penalty[:, :, p, axis, :width] / n0[:, None, None] + delta
                l0 = np.minimum(l0, np.min(np.where(bits == 1, hyp, np.inf), axis=1))
                l1 = np.minimum(l1, np.min(np.where(bits == 0, hyp, np.inf), axis=1))
            both = np.isfinite(l0) & np.isfinite(l1)
            post = np.where(both, l1 - np.where(both, l0, 0.0), 0.0)
            own = np.abs(prior)
            l0e = np.where(prior < 0, l0 - own, l0)
            l1e = np.where(prior < 0, l1, l1 - own)
            ext = np.where(both, l1e - np.where(both, l0e, 0.0), 0.0)
            missing = np.where(np.isinf(l1), clip, np.where(np.isinf(l0), -clip, 0.0))
            value = np.where(both, post, missing)
            ext = np.where(both, ext, missing)
            decided = np.where(post > 0, 0, np.where(post < 0, 1, bits[rows, best]))
            active = (b > 0)[:, None]
            place_axis_bits(llr[:, p, :], np.where(active, value, 0.0), b, axis)
            place_axis_bits(extrinsic[:, p, :], np.where(active, ext, 0.0), b, axis)
            place_axis_bits(hard[:, p, :], np.where(active, decided, 0).astype(np.int8), b, axis)

    best_levels = cands.levels[rows, best]
    return llr, extrinsic, hard, best_levels


# ----------------------------------------------------------------------------
# Detector
# ----------------------------------------------------------------------------
@dataclass
class Detection:
    """Result of ``kbest_detect``.

    ``llr`` (a posteriori), ``extrinsic``, ``hard`` ``(n, NSS_MAX,
    BITS_MAX)`` and ``levels`` ``(n, NSS_MAX, 2)`` of the lowest total are in
    original stream order. ``candidates`` and ``qr`` keep position order for
    tests, with ``yp`` the rotated vector.
    """

    llr: np.ndarray
    extrinsic: np.ndarray
    hard: np.ndarray
    levels: np.ndarray
    candidates: Candidates
    qr: QrResult
    yp: np.ndarray
    trace: list


def _to_stream_order(array, perm):
    inverse = np.argsort(perm, axis=1)
    index = inverse.reshape(inverse.shape + (1,) * (array.ndim - 2))
    return np.take_along_axis(array, index, axis=1)


def to_positions(array, perm):
    """Stream-order array ``(n, NSS_MAX, ...)`` in position order."""
    index = perm.reshape(perm.shape + (1,) * (array.ndim - 2))
    return np.take_along_axis(array, np.broadcast_to(index, perm.shape + array.shape[2:]), axis=1)


def kbest_detect(h, y, n0, nss, mod_bits, k, m, clip, trace=False, priors=None):
    """Floating-point K-best detection of a batch.

    Runs the sorted MMSE QR, rotates ``y``, searches with ``k`` survivors
    and ``m`` zero-forcing layers, and returns a ``Detection`` with LLRs,
    hard bits and levels in original stream order. ``priors`` ``(n,
    NSS_MAX, BITS_MAX)`` are a priori LLRs in stream order and natural bit
    order, applied after the list is formed.

    ``k`` and ``m`` may also be ``(n,)`` arrays, one K and M per vector (a
    tone's bin). The vectors are then searched in groups of equal K and M,
    and the result has no ``candidates`` and no trace, because the groups'
    lists differ in width.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    qr = sorted_mmse_qr(h, n0, nss, mod_bits)
    yp = np.einsum("nij,nj->ni", qr.q1h, y)
    if np.ndim(k) or np.ndim(m):
        if trace:
            raise ValueError("no trace with a K and M per vector")
        return detection_per_vector(qr, yp, n0, nss, k, m, clip, priors)
    layers = [] if trace else None
    cands = kbest_triangular(qr.rt, yp, qr.pos_bits, nss, k, m, layers)
    return detection_of(cands, qr, yp, n0, clip, priors, layers)


def detection_of(cands, qr, yp, n0, clip, priors=None, layers=None):
    """``Detection`` of a formed list, with priors applied to its LLRs."""
    by_position = None if priors is None else to_positions(np.asarray(priors, dtype=np.float64), qr.perm)
    llr, extrinsic, hard, best = max_log_llr(cands, qr.pos_bits, n0, clip, by_position)
    return Detection(
        llr=_to_stream_order(llr, qr.perm),
        extrinsic=_to_stream_order(extrinsic, qr.perm),
        hard=_to_stream_order(hard, qr.perm),
        levels=_to_stream_order(best, qr.perm),
        candidates=cands,
        qr=qr,
        yp=yp,
        trace=layers,
    )


def detection_per_vector(qr, yp, n0, nss, k, m, clip, priors=None):
    """``Detection`` with its own K and M for every vector, searched by group."""
    n = yp.shape[0]
    k = np.broadcast_to(np.asarray(k, dtype=np.int64), (n,))
    m = np.broadcast_to(np.asarray(m, dtype=np.int64), (n,))
    n0 = _per_vector(n0, n)
    by_position = None if priors is None else to_positions(np.asarray(priors, dtype=np.float64), qr.perm)

    llr = np.zeros((n, NSS_MAX, BITS_MAX))
    extrinsic = np.zeros((n, NSS_MAX, BITS_MAX))
    hard = np.zeros((n, NSS_MAX, BITS_MAX), dtype=np.int8)
    best = np.zeros((n, NSS_MAX, 2), dtype=np.int64)
    for group_k, group_m in sorted(set(zip(k.tolist(), m.tolist()))):
        rows = np.nonzero((k == group_k) & (m == group_m))[0]
        cands = kbest_triangular(qr.rt[rows], yp[rows], qr.pos_bits[rows], nss, group_k, group_m)
        group_priors = None if by_position is None else by_position[rows]
        llr[rows], extrinsic[rows], hard[rows], best[rows] = max_log_llr(
            cands, qr.pos_bits[rows], n0[rows], clip, group_priors
        )

    return Detection(
        llr=_to_stream_order(llr, qr.perm),
        extrinsic=_to_stream_order(extrinsic, qr.perm),
        hard=_to_stream_order(hard, qr.perm),
        levels=_to_stream_order(best, qr.perm),
        candidates=None,
        qr=qr,
        yp=yp,
        trace=None,
    )


def mmse_metric(h, y, n0, x):
    """``||y - H x||^2 + N0 ||x||^2`` per vector (``x`` padded to NSS_MAX)."""
    n0 = _per_vector(n0, y.shape[0])
    err = y - np.einsum("nrs,ns->nr", h, x)
    return np.sum(np.abs(err) ** 2, axis=1) + n0 * np.sum(np.abs(x) ** 2, axis=1)


# ----------------------------------------------------------------------------
# Exhaustive search
# ----------------------------------------------------------------------------
EXHAUSTIVE_LIMIT = 1 << 16


def exhaustive_search(h, y, n0, nss, mod_bits, block=1 << 22):
    """Minimum of the MMSE-extended metric over every symbol vector.

    Meant for small cases (one stream of any modulation, two streams up to
    64-QAM). Returns ``(hard, levels, metric)`` with hard bits
    ``(n, NSS_MAX, BITS_MAX)`` and levels ``(n, NSS_MAX, 2)`` in original
    stream order.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    n = y.shape[0]
    n0 = _per_vector(n0, n)
    stream_bits = _stream_bits_array(nss, mod_bits)

    axes = []
    for s in range(nss):
        lv = cst.levels(stream_bits[s])
        re, im = np.meshgrid(lv, lv, indexing="ij")
        axes.append(np.stack([re.reshape(-1), im.reshape(-1)], axis=-1))
    sizes = [len(a) for a in axes]
    total = int(np.prod(sizes))
    if total > EXHAUSTIVE_LIMIT:
        raise ValueError(f"{total} symbol vectors is too many for exhaustive search")
    grid = np.stack(np.meshgrid(*[np.arange(z) for z in sizes], indexing="ij"), -1).reshape(-1, nss)
    table = np.zeros((total, NSS_MAX, 2), dtype=np.int64)
    for s in range(nss):
        table[:, s, :] = axes[s][grid[:, s]]
    x_all = np.zeros((total, NSS_MAX), dtype=np.complex128)
    x_all[:, :nss] = cst.step(stream_bits[:nss]) * (table[:, :nss, 0] + 1j * table[:, :nss, 1])

    h_act = h[:, :, :nss]
    energy = np.sum(np.abs(x_all) ** 2, axis=1)
    chunk = max(1, block // (total * h.shape[1]))
    best = np.empty(n, dtype=np.int64)
    metric = np.empty(n)
    for start in range(0, n, chunk):
        stop = min(n, start + chunk)
        hx = np.einsum("nrs,cs->ncr", h_act[start:stop], x_all[:, :nss])
        dist = np.sum(np.abs(y[start:stop, None, :] - hx) ** 2, axis=2)
        dist += n0[start:stop, None] * energy[None, :]
        best[start:stop] = np.argmin(dist, axis=1)
        metric[start:stop] = dist[np.arange(stop - start), best[start:stop]]

    levels = table[best]
    bits_per_stream = np.broadcast_to(stream_bits, (n, NSS_MAX))
    hard = levels_to_bits(levels, bits_per_stream)
    return hard, levels, metric


def exhaustive_max_log(h, y, n0, nss, mod_bits, priors=None, clip=np.inf, block=1 << 22):
    """Max-log LLRs over every symbol vector, with a priori LLRs.

    ``priors`` ``(n, NSS_MAX, BITS_MAX)`` are in stream and natural bit
    order. Returns ``(llr, extrinsic, hard)`` in the same layout: a
    posteriori and extrinsic LLRs (``+-clip`` for a bit with one value
    only) and hard bits by the sign of the a posteriori LLR, the symbol
    vector of the lowest total deciding a zero. Meant for the small cases
    of ``exhaustive_search``.
    """
    h = np.asarray(h, dtype=np.complex128)
    y = np.asarray(y, dtype=np.complex128)
    n = y.shape[0]
    n0 = _per_vector(n0, n)
    stream_bits = _stream_bits_array(nss, mod_bits)
    if priors is None:
        priors = np.zeros((n, NSS_MAX, BITS_MAX))
    priors = np.asarray(priors, dtype=np.float64)

    axes = []
    for s in range(nss):
        lv = cst.levels(stream_bits[s])
        re, im = np.meshgrid(lv, lv, indexing="ij")
        axes.append(np.stack([re.reshape(-1), im.reshape(-1)], axis=-1))
    sizes = [len(a) for a in axes]
    total = int(np.prod(sizes))
    if total > EXHAUSTIVE_LIMIT:
        raise ValueError(f"{total} symbol vectors is too many for exhaustive search")
    grid = np.stack(np.meshgrid(*[np.arange(z) for z in sizes], indexing="ij"), -1).reshape(-1, nss)
    table = np.zeros((total, NSS_MAX, 2), dtype=np.int64)
    for s in range(nss):
        table[:, s, :] = axes[s][grid[:, s]]
    x_all = np.zeros((total, NSS_MAX), dtype=np.complex128)
    x_all[:, :nss] = cst.step(stream_bits[:nss]) * (table[:, :nss, 0] + 1j * table[:, :nss, 1])
    bits_all = levels_to_bits(table, np.broadcast_to(stream_bits, (total, NSS_MAX))).reshape(total, -1)
    used = np.zeros((NSS_MAX, BITS_MAX), dtype=bool)
    for s in range(nss):
        used[s, : 2 * stream_bits[s]] = True
    used = used.reshape(-1)

    flat_priors = priors.reshape(n, -1) * used
    h_act = h[:, :, :nss]
    energy = np.sum(np.abs(x_all) ** 2, axis=1)
    chunk = max(1, block // (total * max(h.shape[1], BITS_MAX)))
    llr = np.zeros((n, NSS_MAX * BITS_MAX))
    extrinsic = np.zeros_like(llr)
    hard = np.zeros((n, NSS_MAX * BITS_MAX), dtype=np.int8)
    for start in range(0, n, chunk):
        stop = min(n, start + chunk)
        hx = np.einsum("nrs,cs->ncr", h_act[start:stop], x_all[:, :nss])
        dist = np.sum(np.abs(y[start:stop, None, :] - hx) ** 2, axis=2)
        metric = dist / n0[start:stop, None] + energy[None, :]
        prior = flat_priors[start:stop]
        differ = bits_all[None, :, :] != (prior < 0)[:, None, :]
        metric = metric + np.sum(np.where(differ, np.abs(prior)[:, None, :], 0.0), axis=2)
        one = bits_all[None, :, :] == 1
        l0 = np.min(np.where(one, np.inf, metric[..., None]), axis=1)
        l1 = np.min(np.where(one, metric[..., None], np.inf), axis=1)
        both = np.isfinite(l0) & np.isfinite(l1)
        post = np.where(both, l1 - np.where(both, l0, 0.0), 0.0)
        missing = np.where(np.isinf(l1), clip, np.where(np.isinf(l0), -clip, 0.0))
        best = bits_all[np.argmin(metric, axis=1)]
        llr[start:stop] = np.where(both, post, missing)
        extrinsic[start:stop] = np.where(both, post - prior, missing)
        hard[start:stop] = np.where(post > 0, 0, np.where(post < 0, 1, best))
    shape = (n, NSS_MAX, BITS_MAX)
    return (llr * used).reshape(shape), (extrinsic * used).reshape(shape), (hard * used).reshape(shape)
