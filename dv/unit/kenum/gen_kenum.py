#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_kenum.py: parent-axis enumeration vectors from the fixed-point model
# ----------------------------------------------------------------------------
"""Writes the case file read by tb_kenum.

Every case is one parent axis. The expected child levels, keys and
penalties come from the fixed-point model (exact slice, Schnorr-Euchner
children, increments and zero-forcing penalties). The axis has no priors, so
its penalty band is the penalty, or PED_MAX where the flipped level's
increment saturates (Datca-MLD Algorithm Specification, section 9.4).

Record lines (integers, whitespace separated):

  C r c bits shift zf k ped valid bypass
  X key[LANES] pen[6] level[LANES] ok[LANES]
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
R_MAX = (1 << 23) - 1
PED_MAX = fd.PED_MAX
KEY_NONE = (1 << (fd.PED_W + 1)) - 1


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def draw(rng, count, k_max):
    bits = rng.integers(1, 7, count)
    # diagonals from sigma up to full scale, evenly in log
    r = np.exp(rng.uniform(np.log(64), np.log(R_MAX), count)).astype(np.int64)
    levels = (1 << bits) - 1
    a = 2 * rng.integers(0, 1 << bits) - levels
    # c near a level, anywhere in range, or beyond the outer level
    style = rng.integers(0, 4, count)
    spread = rng.integers(-2, 3, count) * r + rng.integers(-(1 << 12), 1 << 12, count)
    near = r * a + spread
    anywhere = rng.integers(C_MIN, C_MAX + 1, count)
    outside = np.sign(a) * (levels + 1 + rng.integers(0, 4, count)) * r
    c = np.select([style == 0, style == 1, style == 2], [near, anywhere, outside], r * a)
    c = np.clip(c, C_MIN, C_MAX)
    shift = rng.integers(0, 28, count)
    zf = rng.random(count) < 0.4
    k = rng.integers(1, k_max + 1, count)
    ped = np.where(rng.random(count) < 0.2, PED_MAX - rng.integers(0, 4096, count),
                   rng.integers(0, 1 << 16, count))
    ped = np.where(rng.random(count) < 0.2, 0, ped)
    valid = rng.random(count) < 0.9
    bypass = rng.random(count) < 0.05
    return dict(r=r, c=c, bits=bits, shift=shift, zf=zf, k=k, ped=ped, valid=valid, bypass=bypass)


def directed(k_max):
    """Edges: outer levels and zero at 4096-QAM, extreme c, tiny and huge r,
    and c at the slice thresholds."""
    cases = []
    for bits in range(1, 7):
        top = (1 << bits) - 1
        for r in (64, 4000, R_MAX):
            for c in (0, -1, 1, r * top, -r * top, r * top + 1, C_MAX, C_MIN, r, -r, r - 1, -r + 1):
                for zf in (0, 1):
                    cases.append((r, int(np.clip(c, C_MIN, C_MAX)), bits, 27 if r > 10**6 else 0,
                                  zf, k_max, 0, 1, 0))
    # c on and just below every multiple of r up to the outer level, either sign,
    # so that each slice compare meets its own threshold exactly
    for bits in range(1, 7):
        for r in (64, 4001, 65535):
            for m in range(1, (1 << bits) + 1):
                for c in (m * r, m * r - 1, -m * r, -m * r - 1):
                    cases.append((r, c, bits, 0, 0, k_max, 0, 1, 0))
    return cases


# ----------------------------------------------------------------------------
# Expected values
# ----------------------------------------------------------------------------
def expect(case, lanes):
    r, c, bits, shift, zf, k, ped, valid, bypass = case
    level, child_ok = fd.children(np.int64(c), np.int64(r), np.int64(bits), lanes)
    level = np.asarray(level).reshape(lanes)
    child_ok = np.asarray(child_ok).reshape(lanes)
    inc = fd.increment(c, r, level, shift)
    keys = []
    for lane in range(lanes):
        ok = valid and child_ok[lane] and lane < k and (not zf or lane == 0)
        if bypass:
            keys.append(ped if (lane == 0 and valid) else KEY_NONE)
        else:
            keys.append(min(PED_MAX, ped + int(inc[lane])) if ok else KEY_NONE)
    a0, _ = fd.exact_slice(c, r, bits)
    pen = fd.zf_penalties(np.int64(c), np.int64(r), np.int64(bits), a0, np.int64(shift)).reshape(-1)
    for j in range(min(int(bits), fd.BITS_MAX)):
        flipped = fd.flip_level(np.int64(c), np.int64(r), a0, np.int64(bits), j)
        if int(fd.increment(c, r, flipped, shift)) == PED_MAX:
            pen[j] = PED_MAX
    return keys, [int(v) for v in pen], [int(v) for v in level], [int(v) for v in child_ok]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--k-max", type=int, default=16)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lanes = max(args.k_max, 1 + fd.BITS_MAX)
    rng = np.random.default_rng(args.seed)
    cases = directed(args.k_max)
    drawn = draw(rng, args.count, args.k_max)
    for n in range(args.count):
        cases.append(tuple(int(drawn[name][n]) for name in
                           ("r", "c", "bits", "shift", "zf", "k", "ped", "valid", "bypass")))

    with open(args.out, "w") as out:
        for case in cases:
            keys, pen, level, ok = expect(case, lanes)
            out.write("C " + " ".join(str(v) for v in case) + "\n")
            out.write("X " + " ".join(str(v) for v in keys + pen + level + ok) + "\n")
    print(f"{len(cases)} cases, {lanes} lanes")


if __name__ == "__main__":
    main()
