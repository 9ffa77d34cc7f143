# ----------------------------------------------------------------------------
# fixed_qrd.py: QR unit model and store entry packing
# ----------------------------------------------------------------------------
"""Store entries of the QR unit.

``h`` is ``(n, M, P, 2)`` s16.0 (receive antenna, original column, Re/Im)
with M lanes, NRX_MAX of the build. Only the rows below a tone's NRX enter.
An entry is a dict of int64 arrays:

* ``perm`` ``(n, P)`` original column at each position,
* ``mods`` ``(n, P)`` modulation code at each position (0 if inactive),
* ``rdiag`` ``(n, P)`` u23.6,
* ``roff`` ``(n, NOFF, 2)`` s24.6 (Re, Im) of r~_ij at index j (j-1)/2 + i,
* ``qh`` ``(n, P, M, 2)`` s18.16, row p of Q1^H, zero in columns at or
  above NRX.
"""

import numpy as np

from . import constellation as cst

N_RX = 4
RD_W = 23
RO_W = 24
Q_W = 18
Q_F = 16
R_F = 6
MOD_W = 3
PERM_W = 2
# Tone mode at the top of the entry: bin, K, M
TMODE_W = (2, 5, 4)
STEP = (46341, 20724, 10112, 5026, 2510, 1254)


# ----------------------------------------------------------------------------
# Ordering
# ----------------------------------------------------------------------------
def _per_tone(value, n):
    return np.broadcast_to(np.asarray(value, dtype=np.int64), (n,))


def zero_rows(h, nrx):
    """``h`` with the rows of antennas at or above NRX set to zero."""
    h = np.asarray(h, dtype=np.int64)
    if nrx is None:
        return h
    nrx = _per_tone(nrx, h.shape[0])
    mask = np.arange(h.shape[1])[None, :, None, None] >= nrx[:, None, None, None]
    return np.where(mask, 0, h)


def column_norms(h, nss, nrx=None):
    """Exact column norms ``(n, P)`` over the rows below NRX, columns at or
    above NSS zeroed."""
    h = zero_rows(h, nrx)
    norms = np.sum(h[..., 0] ** 2 + h[..., 1] ** 2, axis=1)
    nss = np.asarray(nss, dtype=np.int64).reshape(-1, 1)
    return np.where(np.arange(h.shape[2])[None, :] < nss, norms, 0)


def ordering(h, nss, mods, nrx=None):
    """``(perm, pos_mods)`` of section 4.1 of the Algorithm Specification.

    ``nss`` is ``(n,)`` or a scalar and ``mods`` ``(n, 4)`` or ``(4,)``, the
    modulation code of each original stream. ``nrx`` (default every row)
    limits the norms to the rows below it.
    """
    h = np.asarray(h, dtype=np.int64)
    n, _, nss_max, _ = h.shape
    nss = np.broadcast_to(np.asarray(nss, dtype=np.int64), (n,))
    mods = np.broadcast_to(np.asarray(mods, dtype=np.int64), (n, 4))
    norms = column_norms(h, nss, nrx)
    column = np.arange(nss_max)[None, :]
    active = column < nss[:, None]
    # inactive columns sort first by index, active ones by norm then index
    key_group = np.where(active, 1, 0)
    key_norm = np.where(active, norms, 0)
    order = np.lexsort((np.broadcast_to(column, (n, nss_max)), key_norm, key_group), axis=1)
    perm = order.astype(np.int64)
    pos_active = np.arange(nss_max)[None, :] >= (nss_max - nss)[:, None]
    pos_mods = np.where(pos_active, np.take_along_axis(mods[:, :nss_max], perm, axis=1), 0)
    return perm, pos_mods


def _zero_columns(h, nss):
    """``h`` with columns at or above NSS set to zero."""
    mask = np.arange(h.shape[2])[None, None, :, None] >= nss[:, None, None, None]
    return np.where(mask, 0, h)


# ----------------------------------------------------------------------------
# CORDIC array
# ----------------------------------------------------------------------------
KINV = 10188014
ITERATIONS = 16
R_SHIFT = 10
Z_ONE = 1 << 18
SIGMA_SHIFT = 6


def compensate(t):
    """Gain compensation, ``(t KINV + 2^23) >> 24``."""
    return (t * KINV + (1 << 23)) >> 24


def vectoring(x, y):
    """Vectoring CORDIC: final x (uncompensated) and the 16 directions."""
    directions = []
    for i in range(ITERATIONS):
        d = np.where(y < 0, 1, -1)
        x, y = x - d * (y >> i), y + d * (x >> i)
        directions.append(d)
    return x, directions


def rotation(x, y, directions):
    """Rotation CORDIC with recorded directions (uncompensated)."""
    for i, d in enumerate(directions):
        x, y = x - d * (y >> i), y + d * (x >> i)
    return x, y


def _rotate_pair(x, y, directions, apply):
    a, b = rotation(x, y, directions)
    return np.where(apply, compensate(a), x), np.where(apply, compensate(b), y)


def triangularize(h_perm, sigma, nrx=None):
    """State rows after the rows of ``h_perm`` (n, M, N, 2) below NRX have entered.

    ``nrx`` is a scalar or ``(n,)``, every row by default. A row at or above
    NRX takes no step, whatever it holds. Returns ``(r_re, r_im, z_re,
    z_im)`` with R words ``(n, N, N)`` and Z words ``(n, N, M)``.
    """
    n, rows, nss_max, _ = h_perm.shape
    nrx = _per_tone(rows if nrx is None else nrx, n)
    r_re = np.zeros((n, nss_max, nss_max), dtype=np.int64)
    r_im = np.zeros((n, nss_max, nss_max), dtype=np.int64)
    z_re = np.zeros((n, nss_max, rows), dtype=np.int64)
    z_im = np.zeros((n, nss_max, rows), dtype=np.int64)
    for p in range(nss_max):
        r_re[:, p, p] = sigma << SIGMA_SHIFT

    for row in range(rows):
        enter = row < nrx
        if not np.any(enter):
            continue
        u_re = h_perm[:, row, :, 0] << R_SHIFT
        u_im = h_perm[:, row, :, 1] << R_SHIFT
        v_re = np.zeros((n, rows), dtype=np.int64)
        v_re[:, row] = Z_ONE
        v_im = np.zeros((n, rows), dtype=np.int64)
        for p in range(nss_max):
            # phase step
            phase = enter & ~((u_im[:, p] == 0) & (u_re[:, p] >= 0))
            sign = np.where(phase & (u_re[:, p] < 0), -1, 1)[:, None]
            u_re, u_im, v_re, v_im = u_re * sign, u_im * sign, v_re * sign, v_im * sign
            x, directions = vectoring(u_re[:, p], u_im[:, p])
            for k in range(p + 1, nss_max):
                u_re[:, k], u_im[:, k] = _rotate_pair(u_re[:, k], u_im[:, k], directions, phase)
            for c in range(row + 1):
                v_re[:, c], v_im[:, c] = _rotate_pair(v_re[:, c], v_im[:, c], directions, phase)
            u_re[:, p] = np.where(phase, compensate(x), u_re[:, p])
            u_im[:, p] = np.where(phase, 0, u_im[:, p])

            # real step
            real = enter & (u_re[:, p] != 0)
            x, directions = vectoring(r_re[:, p, p], u_re[:, p])
            for k in range(p + 1, nss_max):
                r_re[:, p, k], u_re[:, k] = _rotate_pair(r_re[:, p, k], u_re[:, k], directions, real)
                r_im[:, p, k], u_im[:, k] = _rotate_pair(r_im[:, p, k], u_im[:, k], directions, real)
            for c in range(row + 1):
                z_re[:, p, c], v_re[:, c] = _rotate_pair(z_re[:, p, c], v_re[:, c], directions, real)
                z_im[:, p, c], v_im[:, c] = _rotate_pair(z_im[:, p, c], v_im[:, c], directions, real)
            r_re[:, p, p] = np.where(real, compensate(x), r_re[:, p, p])
            u_re[:, p] = 0
            u_im[:, p] = 0
    return r_re, r_im, z_re, z_im


# ----------------------------------------------------------------------------
# Level units
# ----------------------------------------------------------------------------
LEVEL_SHIFT = 20
LEVEL_HALF = 1 << (LEVEL_SHIFT - 1)
RD_MAX = (1 << RD_W) - 1


def level(word, step):
    """R word times its step, rounded half up to u23.6, before saturation."""
    word = np.asarray(word, dtype=np.int64)
    return (word * np.asarray(step, dtype=np.int64) + LEVEL_HALF) >> LEVEL_SHIFT


def rdiag_of(word, step):
    """r~_pp of a diagonal R word: its level saturated to 0 .. 2^23 - 1."""
    return np.clip(level(word, step), 0, RD_MAX)


def _decompose(h, nss, mods, sigma, nrx):
    """Ordering, final state rows and the level step of every position."""
    h = np.asarray(h, dtype=np.int64)
    n, rows, nss_max, _ = h.shape
    nss = _per_tone(nss, n)
    sigma = _per_tone(sigma, n)
    nrx = _per_tone(rows if nrx is None else nrx, n)
    if np.any(nrx < 1) or np.any(nrx > rows):
        raise ValueError(f"NRX must lie in 1..{rows}")
    hz = _zero_columns(zero_rows(h, nrx), nss)
    perm, pos_mods = ordering(hz, nss, mods)
    h_perm = np.take_along_axis(hz, perm[:, None, :, None], axis=2)
    r_re, r_im, z_re, z_im = triangularize(h_perm, sigma, nrx)

    pos_active = np.arange(nss_max)[None, :] >= (nss_max - nss)[:, None]
    step = np.where(pos_active, np.asarray(STEP, dtype=np.int64)[pos_mods], 1 << 16)
    return perm, pos_mods, (r_re, r_im, z_re, z_im), step


def qr_diag(h, nss, mods, sigma, nrx=None):
    """``(diag, step)``: the diagonal R words ``(n, N)`` that reach the level
    units, and the step each is scaled by. Arguments as for ``qr_entry``."""
    _, _, (r_re, _, _, _), step = _decompose(h, nss, mods, sigma, nrx)
    return np.diagonal(r_re, axis1=1, axis2=2).copy(), step


def qr_entry(h, nss, mods, sigma, nrx=None):
    """Store entries of the QR unit for a batch of tones.

    ``h`` is ``(n, M, N, 2)`` with M the lanes of the build, ``nss``,
    ``sigma`` (u20.4) and ``nrx`` are scalars or ``(n,)``, ``mods`` the
    modulation code of each original stream, ``(4,)`` or ``(n, 4)``. ``nrx``
    defaults to M, every row entering.
    """
    perm, pos_mods, (r_re, r_im, z_re, z_im), step = _decompose(h, nss, mods, sigma, nrx)
    n, nss_max = step.shape
    diag = np.diagonal(r_re, axis1=1, axis2=2)
    rdiag = rdiag_of(diag, step)
    roff = np.zeros((n, max(0, nss_max * (nss_max - 1) // 2), 2), dtype=np.int64)
    for j in range(1, nss_max):
        for i in range(j):
            index = j * (j - 1) // 2 + i
            for part, source in ((0, r_re), (1, r_im)):
                value = level(source[:, i, j], step[:, j])
                roff[:, index, part] = np.clip(value, -(1 << (RO_W - 1)), (1 << (RO_W - 1)) - 1)
    qh = np.stack([z_re, z_im], axis=-1)
    qh = np.clip((qh + 2) >> 2, -(1 << (Q_W - 1)), (1 << (Q_W - 1)) - 1)
    return {"perm": perm, "mods": pos_mods, "rdiag": rdiag, "roff": roff, "qh": qh}


# ----------------------------------------------------------------------------
# Packing
# ----------------------------------------------------------------------------
def _field(value, width):
    return int(value) & ((1 << width) - 1)


def entry_width(nss_max, nrx_max=N_RX):
    """Bits of ``entry_t`` for a build."""
    noff = max(1, nss_max * (nss_max - 1) // 2)
    return (sum(TMODE_W) + nss_max * (PERM_W + MOD_W + RD_W) + noff * 2 * RO_W
            + nss_max * nrx_max * 2 * Q_W)


def pack_entry(entry, index=0):
    """One entry as the integer of ``entry_t`` (first field most significant).

    The tone mode (``bin``, ``k``, ``m``, each ``(n,)``) is zero when the
    entry does not hold it.
    """
    nss_max = entry["rdiag"].shape[1]
    noff = max(1, nss_max * (nss_max - 1) // 2)
    word = 0
    shift = 0

    def put(value, width):
        nonlocal word, shift
        word |= _field(value, width) << shift
        shift += width

    for p in range(nss_max):
        for r in range(entry["qh"].shape[2]):
            put(entry["qh"][index, p, r, 0], Q_W)
            put(entry["qh"][index, p, r, 1], Q_W)
    for k in range(noff):
        present = k < entry["roff"].shape[1]
        put(entry["roff"][index, k, 0] if present else 0, RO_W)
        put(entry["roff"][index, k, 1] if present else 0, RO_W)
    for p in range(nss_max):
        put(entry["rdiag"][index, p], RD_W)
    for p in range(nss_max):
        put(entry["mods"][index, p], MOD_W)
    for p in range(nss_max):
        put(entry["perm"][index, p], PERM_W)
    for name, width in zip(("m", "k", "bin"), reversed(TMODE_W)):
        put(entry[name][index] if name in entry else 0, width)
    return word


def step_values():
    """``round(2**16 d)`` for every modulation code (table of section 4.3)."""
    return [int(np.floor(float(cst.step(b)) * 65536.0 + 0.5)) for b in range(1, 7)]
