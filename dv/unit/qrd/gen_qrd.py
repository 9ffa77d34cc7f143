#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_qrd.py: QR unit stimulus and expected entries
# ----------------------------------------------------------------------------
"""Writes the stimulus and the expected entries of the QR unit testbench.

Files in ``--out``:

* ``stim.txt``: one tone a line, ``gap ctx addr last nss mod0..mod3 sigma``
  then Re and Im of h(r, j) for j = 0 to N - 1 and r = 0 to 3.
* ``exp_float.txt``: per tone ``perm mods``, then ``value tol`` for every
  r~_pp, ``re im tol`` for every r~_ij and ``re im`` for every Q1^H
  element followed by the Q tolerance of every row, all in store LSBs.
* ``exp_exact.txt``: per tone the entry fields of the fixed-point model.
  The script fails when the model is not bit-exact yet.

The float values come from the sorted MMSE QR of the floating-point
reference, taken with the exact ordering of the model.

Tolerances. A CORDIC operation leaves a residual angle below 2^-15, and its
16 truncating micro-rotations and the rounded compensation add at most 17
LSB of the working format (2^-10 y LSB for R words). A word passes through at
most 2 (4 + N - 1) operations, so the backward error of the decomposition is
at most E = 2 (3 + N) (2^-15 ||A|| + 17 x 2^-10) with A = [H_perm; sigma I].
Row p of Q1^H is the direction of column p after the earlier columns are
projected out, so to first order it moves by E / m_p, where m_p is the
smallest of r_00 to r_pp. Then r_ij = q_i^H a_j moves by E (1 + ||a_j|| / m_i).
The output rounding adds one LSB.
"""

import argparse
import importlib
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from dmd_model import floatref, gen  # noqa: E402

N_RX = 4
STEP = (46341, 20724, 10112, 5026, 2510, 1254)
RD_MAX = (1 << 23) - 1
RO_LIM = 1 << 23
Q_LIM = 1 << 17
ANGLE = 2.0**-15
ROUND_R = 17 * 2.0**-10


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def sigma_of(n0):
    return math.isqrt(int(n0) * 256)


def clip16(values):
    return np.clip(values, -(1 << 15), (1 << 15) - 1).astype(np.int64)


def scenario_tones(rng, nss_max, count):
    """List of (label, h (4, N, 2), nss, n0) tones."""
    tones = []
    n0_floor = 16
    for channel in ("iid", "corr0p7", "corr0p95", "rank1", "rank2", "nearsing"):
        for nss in range(nss_max, 0, -1):
            if channel.startswith("rank") and not int(channel[4]) < nss:
                continue
            if channel == "nearsing" and nss < 2:
                continue
            name = f"{channel}_16qam_{nss}ss"
            st = gen.generate(name, count)
            h = st.h_int[:, :, :nss_max, :]
            for scale in (1, 6):
                hs = clip16(h * scale)
                for t in range(count):
                    n0 = n0_floor if t % 2 == 0 else int(st.n0_int) * scale * scale
                    tones.append((f"{name}_x{scale}", hs[t], nss, n0))

    # equal column norms: columns are unit multiples of column 0
    for t in range(count):
        base = clip16(rng.normal(0, 6000, size=(N_RX, 2)))
        h = np.zeros((N_RX, nss_max, 2), dtype=np.int64)
        for j in range(nss_max):
            re, im = base[:, 0], base[:, 1]
            h[:, j, :] = [np.stack([re, im], 1), np.stack([-im, re], 1),
                          np.stack([-re, -im], 1), np.stack([im, -re], 1)][j % 4]
        tones.append(("equal_norms", h, nss_max - (t % 2), 16 if t % 3 else 4000))

    # full scale, at the floor and at the largest N0
    for t in range(count):
        sign = rng.integers(0, 2, size=(N_RX, nss_max, 2))
        h = np.where(sign == 1, (1 << 15) - 1, -(1 << 15)).astype(np.int64)
        n0 = [16, (1 << 32) - 1, 1 << 20][t % 3]
        tones.append(("full_scale", h, nss_max - (t % nss_max), n0))

    # zero channel, zero active column, nonzero unused columns
    h = np.zeros((N_RX, nss_max, 2), dtype=np.int64)
    tones.append(("zero", h, nss_max, 16))
    h = clip16(rng.normal(0, 4000, size=(N_RX, nss_max, 2)))
    h[:, 0, :] = 0
    tones.append(("zero_column", h, nss_max, 16))
    tones.append(("zero_column", h, nss_max, 100000))
    return tones


# ----------------------------------------------------------------------------
# Float reference
# ----------------------------------------------------------------------------
def float_qr(hc, sigma, perm, nss, nss_max):
    """Sorted MMSE QR of one tone with the given ordering.

    Same method as floatref.sorted_mmse_qr (which fixes NSS_MAX at 4).
    """
    first = nss_max - nss
    h_perm = hc[:, perm].copy()
    h_perm[:, :first] = 0.0
    ext = np.concatenate([h_perm, sigma * np.eye(nss_max)], axis=0)
    q, r = np.linalg.qr(ext)
    diag = np.diagonal(r)
    mag = np.abs(diag)
    phase = np.where(mag > 0, diag / np.where(mag > 0, mag, 1.0), 1.0)
    q = q * phase[None, :]
    r = np.triu(np.conj(phase)[:, None] * r)
    r[np.arange(nss_max), np.arange(nss_max)] = mag
    return ext, r, np.conj(q[:N_RX, :].T)


def model_ordering(fixed, h, nss, mods):
    perm, pos_mods = fixed.ordering(h[None], nss, mods)
    return [int(v) for v in perm[0]], [int(v) for v in pos_mods[0]]


def expected_float(h, sigma_int, nss, mods, perm, pos_mods, nss_max):
    hc = h[..., 0].astype(np.float64) + 1j * h[..., 1].astype(np.float64)
    sigma = sigma_int / 16.0
    if nss_max == 4:
        ref = floatref.sorted_mmse_qr(hc[None], sigma * sigma, nss)
        if list(ref.perm[0]) != perm:
            ext, r, q1h = float_qr(hc, sigma, perm, nss, nss_max)
        else:
            ext, r, q1h = ref.extended[0], ref.r[0], ref.q1h[0]
    else:
        ext, r, q1h = float_qr(hc, sigma, perm, nss, nss_max)
    sv = np.linalg.svd(ext, compute_uv=False)
    err = 2 * (3 + nss_max) * (ANGLE * sv[0] + ROUND_R)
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
        for c in range(N_RX):
            fields += [q1h[p, c].real * 65536.0, q1h[p, c].imag * 65536.0]
    for p in range(nss_max):
        fields.append(err / pivot[p] * 65536.0 + 1.0)
    return fields


def model_is_exact(fixed):
    """The model's qr_entry is bit-exact once it no longer wraps the float QR."""
    entry = getattr(fixed, "qr_entry", None)
    if entry is None:
        return False
    return "interim_entry_from_float_qr" not in entry.__code__.co_names


def expected_exact(fixed, h, nss, mods, sigma_int, nss_max):
    e = fixed.qr_entry(h[None], np.array([nss]), np.array([mods]), np.array([sigma_int]))
    noff = nss_max * (nss_max - 1) // 2
    out = [int(v) for v in e["perm"][0]] + [int(v) for v in e["mods"][0]]
    out += [int(v) for v in e["rdiag"][0]]
    for n in range(noff):
        out += [int(e["roff"][0][n][0]), int(e["roff"][0][n][1])]
    for p in range(nss_max):
        for c in range(N_RX):
            out += [int(e["qh"][0][p][c][0]), int(e["qh"][0][p][c][1])]
    return out


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--nss-max", type=int, default=4)
    parser.add_argument("--count", type=int, default=6)
    parser.add_argument("--model", default="dmd_model.fixed_qrd")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    nss_max = args.nss_max
    rng = np.random.default_rng(0x51D)
    fixed = importlib.import_module(args.model)
    exact = model_is_exact(fixed)
    if not exact:
        sys.exit(f"gen_qrd: {args.model}.qr_entry is not bit-exact, the exact check cannot run")
    tones = scenario_tones(rng, nss_max, args.count)
    os.makedirs(args.out, exist_ok=True)

    stim_lines, float_lines, exact_lines = [], [], []
    addr = 0
    for index, (_label, h, nss, n0) in enumerate(tones):
        sigma_int = sigma_of(n0)
        mods = [int(v) for v in rng.integers(0, 6, size=4)]
        perm, pos_mods = model_ordering(fixed, h, nss, mods)
        gap = 4 if index < len(tones) // 2 else int(rng.integers(4, 12))
        ctx = int(rng.integers(0, 4))
        last = int(rng.integers(0, 2))
        words = [gap, ctx, addr, last, nss] + mods + [sigma_int]
        for j in range(nss_max):
            for r in range(N_RX):
                words += [int(h[r, j, 0]), int(h[r, j, 1])]
        stim_lines.append(" ".join(str(w) for w in words))
        addr = (addr + 1) % 2048

        fields = expected_float(h, sigma_int, nss, mods, perm, pos_mods, nss_max)
        float_lines.append(" ".join(str(v) for v in perm + pos_mods)
                           + " " + " ".join(f"{v:.4f}" for v in fields))
        exact_lines.append(" ".join(str(v) for v in
                                    expected_exact(fixed, h, nss, mods, sigma_int, nss_max)))

    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        f.write(f"{len(tones)}\n" + "\n".join(stim_lines) + "\n")
    with open(os.path.join(args.out, "exp_float.txt"), "w") as f:
        f.write("\n".join(float_lines) + "\n")
    with open(os.path.join(args.out, "exp_exact.txt"), "w") as f:
        f.write("\n".join(exact_lines) + "\n")
    print(f"gen_qrd: {len(tones)} tones, NSS_MAX {nss_max}, expected entries from {args.model}")


if __name__ == "__main__":
    main()
