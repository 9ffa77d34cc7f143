#!/usr/bin/env python3
# =============================================================================
# gen_vec.py : rotation and LLR unit test vectors from the model
# =============================================================================
"""Write stimulus and expected results for tb_rot and tb_llr.

Every line holds whitespace-separated decimal integers in the order that the
testbench reads them. Expected values come from the fixed-point model, except
that error records are all zero by the interface rules.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from dmd_model import fixed_det  # noqa: E402

BITS_MAX = 6
LABEL_BITS = 12
PED_MAX = (1 << 18) - 1
Q_MAX = (1 << 17) - 1
Y_MAX = (1 << 15) - 1


# -----------------------------------------------------------------------------
# Rotation
# -----------------------------------------------------------------------------
def rot_vectors(rng, count, nss_max, nrx_max):
    qh = rng.integers(-Q_MAX - 1, Q_MAX + 1, size=(count, nss_max, nrx_max, 2))
    y = rng.integers(-Y_MAX - 1, Y_MAX + 1, size=(count, nrx_max, 2))
    # small values, and the full-scale corners that give the largest |c|
    small = rng.random(count) < 0.25
    qh[small] >>= 8
    y[small] >>= 6
    for row in range(min(count, 8)):
        qh[row] = -(Q_MAX + 1)
        y[row, :, 0] = -(Y_MAX + 1) if row % 2 == 0 else Y_MAX
        y[row, :, 1] = Y_MAX if row % 2 == 0 else -(Y_MAX + 1)

    # unitary rows, as the QR unit writes them, with full-scale y on every lane
    nrx = np.full(count, nrx_max)
    for row in range(8, min(count, 40)):
        lanes = nrx_max if row % 2 == 0 else int(rng.integers(nss_max, nrx_max + 1))
        shape = (lanes, nss_max)
        q, _ = np.linalg.qr(rng.normal(size=shape) + 1j * rng.normal(size=shape))
        q = np.round(q.conj().T * (1 << 16))
        qh[row] = 0
        qh[row, :, :lanes, 0] = q.real
        qh[row, :, :lanes, 1] = q.imag
        y[row] = rng.choice([-(Y_MAX + 1), Y_MAX], size=(nrx_max, 2))
        nrx[row] = lanes

    # fewer antennas than the build has: the Q1^H columns at or above NRX are
    # zero, and y there is garbage, often full scale
    fewer = rng.random(count) < 0.3
    fewer[: min(count, 40)] = False
    nrx[fewer] = rng.integers(1, nrx_max + 1, size=int(fewer.sum()))
    for n in np.flatnonzero(fewer):
        qh[n, :, nrx[n]:] = 0
        if rng.random() < 0.5:
            y[n, nrx[n]:] = rng.choice([-(Y_MAX + 1), Y_MAX], size=y[n, nrx[n]:].shape)

    # expected values from the active lanes alone
    c = np.zeros((count, nss_max, 2), dtype=np.int64)
    for lanes in np.unique(nrx):
        rows = nrx == lanes
        c[rows] = fixed_det.rotate(qh[rows][:, :, :lanes], y[rows][:, :lanes])
    lines = []
    for n in range(count):
        values = list(y[n].reshape(-1)) + list(qh[n].reshape(-1)) + list(c[n].reshape(-1))
        lines.append(" ".join(str(int(v)) for v in values))
    return lines


# -----------------------------------------------------------------------------
# LLR
# -----------------------------------------------------------------------------
def random_ped(rng, size):
    kind = rng.integers(0, 4)
    if kind == 0:
        return rng.integers(0, 64, size=size)
    if kind == 1:
        return rng.integers(0, 4096, size=size)
    if kind == 2:
        return rng.integers(0, PED_MAX + 1, size=size)
    ped = rng.integers(PED_MAX - 64, PED_MAX + 1, size=size)
    ped[rng.random(size) < 0.5] = PED_MAX
    return ped


def llr_vector(rng, nss_max, k_max, llr_w):
    par = min(k_max, 8)
    nss = int(rng.integers(1, nss_max + 1))
    m = int(rng.integers(0, 2 * nss + 1))
    k = int(rng.integers(1, k_max + 1))
    two_slot = k > 8
    width = par * (2 if two_slot else 1)

    # positions: inactive columns ascending, then the active ones shuffled
    stream_mod = rng.integers(0, 6, size=nss_max)
    perm = list(range(nss, nss_max)) + list(rng.permutation(nss))
    mods = [int(stream_mod[s]) if p >= nss_max - nss else 0 for p, s in enumerate(perm)]

    valid = np.zeros(width, dtype=bool)
    nvalid = int(rng.integers(1, width + 1))
    if rng.random() < 0.8:
        valid[:nvalid] = True
    else:
        valid[rng.permutation(width)[:nvalid]] = True
    ped = random_ped(rng, width)
    if rng.random() < 0.3:
        ped[rng.integers(0, width, size=width)] = ped[0]
    sym = np.zeros((width, nss_max, 2), dtype=np.int64)
    pen = np.zeros((width, nss_max, 2, BITS_MAX), dtype=np.int64)
    agree = rng.random() < 0.2
    for p in range(nss_max):
        if p < nss_max - nss:
            continue
        top = (1 << (mods[p] + 1)) - 1
        for axis in range(2):
            levels = 2 * rng.integers(0, top + 1, size=width) - top
            if agree:
                levels[:] = levels[0]
            sym[:, p, axis] = levels
            layer = fixed_det.layer_index(p, axis, nss_max)
            if layer >= 2 * nss - m:
                bits = mods[p] + 1
                pen[:, p, axis, :bits] = random_ped(rng, (width, bits))
    # invalid survivors carry leftovers
    junk = ~valid
    sym[junk] = rng.integers(-63, 64, size=sym[junk].shape) | 1
    pen[junk] = rng.integers(0, PED_MAX + 1, size=pen[junk].shape)

    scale = int(rng.choice([16, 0, 255, int(rng.integers(1, 256))]))
    n0_inv = int(rng.integers((1 << 15) + 1, (1 << 16) + 1))
    factor = n0_inv * scale
    clip = int(rng.integers(0, 128))
    if rng.random() < 0.5:
        label_map = list(rng.permutation(LABEL_BITS))
    else:
        label_map = list(rng.integers(0, 16, size=LABEL_BITS))
    label_inv = list(rng.integers(0, 2, size=LABEL_BITS))
    status = 0 if rng.random() < 0.9 else int(rng.integers(1, 5))

    meta = {
        "nss": np.array([nss]),
        "m": np.array([m]),
        "k": np.array([k]),
        "ped_shift": np.array([0]),
        "llr_factor": np.array([factor]),
        "clip": np.array([clip]),
        "label_map": np.array([label_map]),
        "label_inv": np.array([label_inv]),
    }
    lattice = {
        "perm": np.array([perm]),
        "mods": np.array([mods]),
        "rdiag": np.zeros((1, nss_max), dtype=np.int64),
        "roff": np.zeros((1, max(1, nss_max * (nss_max - 1) // 2), 2), dtype=np.int64),
    }
    survivors = {
        "valid": valid[None],
        "ped": ped[None].astype(np.int64),
        "sym": sym[None],
        "c": np.zeros((1, width, nss_max, 2), dtype=np.int64),
        "pen": pen[None],
    }
    out = fixed_det.llr(meta, lattice, survivors, llr_w=llr_w)
    llr = out["llr"][0]
    hard = out["hard"][0]
    sat = int(out["sat_count"][0])
    clipped = int(out["clip_count"][0])
    if status != 0:
        llr = np.zeros_like(llr)
        hard = np.zeros_like(hard)
        sat = 0
        clipped = 0

    header = [status, int(two_slot), nss, m, k, factor, clip] + label_map + label_inv
    header += perm + mods
    cand = []
    for c in range(2 * par):
        if c < width:
            cand += [int(valid[c]), int(ped[c])]
            cand += list(sym[c].reshape(-1)) + list(pen[c].reshape(-1))
        else:
            cand += [0, 0] + [0] * (nss_max * 2) + [0] * (nss_max * 2 * BITS_MAX)
    expect = list(llr.reshape(-1)) + list(hard.reshape(-1)) + [sat, clipped]
    return " ".join(str(int(v)) for v in header + cand + expect)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--nss-max", type=int, default=4)
    parser.add_argument("--k-max", type=int, default=16)
    parser.add_argument("--llr-w", type=int, default=8)
    parser.add_argument("--nrx-max", type=int, default=8)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "rot_vectors.txt"), "w") as f:
        f.write("\n".join(rot_vectors(rng, args.count, args.nss_max, args.nrx_max)) + "\n")
    with open(os.path.join(args.out, "llr_vectors.txt"), "w") as f:
        for _ in range(args.count):
            f.write(llr_vector(rng, args.nss_max, args.k_max, args.llr_w) + "\n")


if __name__ == "__main__":
    main()
