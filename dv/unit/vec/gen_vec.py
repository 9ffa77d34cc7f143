#!/usr/bin/env python3
# =============================================================================
# gen_vec.py : rotation and LLR unit test vectors from the model
# =============================================================================
"""Write stimulus and expected results for tb_rot and tb_llr.

Every line holds whitespace-separated decimal integers in the order that the
testbench reads them. The rotation's expected values come from the
fixed-point model. The LLR unit's come from the reference below, written from
the algorithm specification, and match the model on every vector without
priors. Error records are all zero by the interface rules.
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
COST_MAX = 130047
BAND_MIN = -(1 << 20)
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
# LLR reference
# -----------------------------------------------------------------------------
# Written from the Datca-MLD Algorithm Specification, sections 7 and 9.4 to
# 9.6, one natural bit at a time. The fixed-point model gives the same records
# for vectors without priors, which the generator checks on every such vector.
def label_bit(level, bits, j):
    """Gray label bit j (MSB first) of an odd level in range."""
    index = (level + (1 << bits) - 1) >> 1
    return ((index ^ (index >> 1)) >> (bits - 1 - j)) & 1


def is_zf(position, axis, nss, m, nss_max):
    layer = fixed_det.layer_index(position, axis, nss_max)
    return 2 * nss - m <= layer < 2 * nss


def reference(v):
    """Expected record of one LLR vector: llr, hard, sat count, clip count."""
    nss_max, llr_w = v["nss_max"], v["llr_w"]
    limit = (1 << (llr_w - 1)) - 1
    clip = min(v["clip"], limit)
    llr = np.zeros((nss_max, LABEL_BITS), dtype=np.int64)
    hard = np.zeros((nss_max, LABEL_BITS), dtype=np.int64)
    if v["status"] != 0:
        return llr, hard, 0, 0

    valid = [c for c in range(len(v["valid"])) if v["valid"][c]]
    total = {c: min(PED_MAX, v["ped"][c] + v["prior"][c]) for c in valid}
    best = min(valid, key=lambda c: (total[c], c))
    nss, m = v["nss"], v["m"]
    sat_count = 0
    clip_count = 0
    for p in range(nss_max - nss, nss_max):
        bits = v["mods"][p] + 1
        nat_llr = [0] * (2 * bits)
        nat_hard = [0] * (2 * bits)
        for axis in range(2):
            zf = is_zf(p, axis, nss, m, nss_max)
            for j in range(bits):
                side = [None, None]

                def offer(value, hyp):
                    if side[value] is None or hyp < side[value]:
                        side[value] = hyp

                for c in valid:
                    own = label_bit(int(v["sym"][c][p][axis]), bits, j)
                    offer(own, total[c])
                    if zf:
                        band = int(v["band"][c][p][axis][j])
                        if total[c] == PED_MAX or band == PED_MAX:
                            flipped = PED_MAX
                        else:
                            flipped = min(PED_MAX, max(0, total[c] + band))
                        offer(1 - own, flipped)
                l0, l1 = side
                cost, h = v["pair"][p][axis][j]
                best_bit = label_bit(int(v["sym"][best][p][axis]), bits, j)
                if l0 is not None and l1 is not None:
                    d = l1 - l0
                    if v["ext"]:
                        l0e = l0 - cost if (h == 1 and l0 < PED_MAX) else l0
                        l1e = l1 - cost if (h == 0 and l1 < PED_MAX) else l1
                        sent = l1e - l0e
                    else:
                        sent = d
                    mag = (abs(sent) * v["factor"] + (1 << 23)) >> 24
                    value = (1 if sent > 0 else -1 if sent < 0 else 0) * min(mag, limit)
                    sat_count += int(mag > limit)
                    bit = 0 if d > 0 else 1 if d < 0 else best_bit
                else:
                    value = clip if l1 is None else -clip
                    clip_count += 1
                    bit = best_bit
                nat_llr[axis * bits + j] = value
                nat_hard[axis * bits + j] = bit
        stream = v["perm"][p]
        for k in range(LABEL_BITS):
            source = v["label_map"][k]
            if source >= 2 * bits:
                continue
            invert = v["label_inv"][k]
            llr[stream][k] = -nat_llr[source] if invert else nat_llr[source]
            hard[stream][k] = nat_hard[source] ^ invert
    return llr, hard, sat_count, clip_count


def model_record(v):
    """The fixed-point model's record of a vector without priors."""
    meta = {
        "nss": np.array([v["nss"]]),
        "m": np.array([v["m"]]),
        "k": np.array([v["k"]]),
        "ped_shift": np.array([0]),
        "llr_factor": np.array([v["factor"]]),
        "clip": np.array([v["clip"]]),
        "label_map": np.array([v["label_map"]]),
        "label_inv": np.array([v["label_inv"]]),
    }
    nss_max = v["nss_max"]
    lattice = {
        "perm": np.array([v["perm"]]),
        "mods": np.array([v["mods"]]),
        "rdiag": np.zeros((1, nss_max), dtype=np.int64),
        "roff": np.zeros((1, max(1, nss_max * (nss_max - 1) // 2), 2), dtype=np.int64),
    }
    survivors = {
        "valid": v["valid"][None],
        "ped": v["ped"][None].astype(np.int64),
        "sym": v["sym"][None],
        "c": np.zeros((1,) + v["sym"].shape, dtype=np.int64),
        "pen": v["band"][None],
    }
    out = fixed_det.llr(meta, lattice, survivors, llr_w=v["llr_w"])
    return out["llr"][0], out["hard"][0], int(out["sat_count"][0]), int(out["clip_count"][0])


# -----------------------------------------------------------------------------
# LLR vectors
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


def random_band(rng, size):
    """Signed bands over their whole range, the ceiling and the extremes."""
    kind = rng.integers(0, 4)
    if kind == 0:
        band = rng.integers(-4096, 4096, size=size)
    elif kind == 1:
        band = rng.integers(-6 * COST_MAX, PED_MAX + 1, size=size)
    elif kind == 2:
        band = rng.integers(BAND_MIN, PED_MAX + 1, size=size)
    else:
        band = rng.integers(PED_MAX - 64, PED_MAX + 1, size=size)
    pick = rng.random(size)
    band[pick < 0.1] = PED_MAX
    band[(pick >= 0.1) & (pick < 0.15)] = BAND_MIN
    return band


def random_cost(rng, size):
    kind = rng.integers(0, 3)
    if kind == 0:
        cost = rng.integers(0, 256, size=size)
    elif kind == 1:
        cost = rng.integers(0, COST_MAX + 1, size=size)
    else:
        cost = rng.integers(COST_MAX - 64, COST_MAX + 1, size=size)
    cost[rng.random(size) < 0.2] = COST_MAX
    return cost


def level_cost(level, bits, pair_axis):
    """Prior cost of a level on one axis (section 9.3)."""
    return sum(
        int(pair_axis[j][0])
        for j in range(bits)
        if label_bit(level, bits, j) != pair_axis[j][1]
    )


def flipped_level(rng, level, bits, j):
    """Level nearest by index with label bit j flipped (section 6.4)."""
    index = (level + (1 << bits) - 1) >> 1
    own = label_bit(level, bits, j)
    for step in range(1, 1 << bits):
        found = []
        for other in (index - step, index + step):
            if 0 <= other < (1 << bits):
                candidate = 2 * other - (1 << bits) + 1
                if label_bit(candidate, bits, j) != own:
                    found.append(candidate)
        if found:
            return found[int(rng.integers(0, len(found)))]
    raise AssertionError("every label bit takes both values")


def llr_vector(rng, nss_max, k_max, llr_w, kind):
    """One vector: 'plain' without priors, 'consistent' priors as the stages
    form them, or 'random' sums, bands and pairs drawn independently."""
    par = min(k_max, 8)
    nss = int(rng.integers(1, nss_max + 1))
    m = int(rng.integers(0, 2 * nss + 1))
    if kind != "plain" and rng.random() < 0.5:
        m = int(rng.integers(1, 2 * nss + 1))
    k = int(rng.integers(1, k_max + 1))
    two_slot = k > 8
    width = par * (2 if two_slot else 1)

    # positions: inactive columns ascending, then the active ones shuffled
    stream_mod = rng.integers(0, 6, size=nss_max)
    perm = list(range(nss, nss_max)) + [int(x) for x in rng.permutation(nss)]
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
    band = np.zeros((width, nss_max, 2, BITS_MAX), dtype=np.int64)
    prior = np.zeros(width, dtype=np.int64)
    pair = np.zeros((nss_max, 2, BITS_MAX, 2), dtype=np.int64)
    agree = rng.random() < 0.2
    for p in range(nss_max - nss, nss_max):
        top = (1 << (mods[p] + 1)) - 1
        for axis in range(2):
            levels = 2 * rng.integers(0, top + 1, size=width) - top
            if agree:
                levels[:] = levels[0]
            sym[:, p, axis] = levels

    if kind == "random":
        pair[..., 0] = random_cost(rng, (nss_max, 2, BITS_MAX))
        pair[..., 1] = rng.integers(0, 2, size=(nss_max, 2, BITS_MAX))
    elif kind == "consistent":
        for p in range(nss_max - nss, nss_max):
            bits = mods[p] + 1
            pair[p, :, :bits, 0] = random_cost(rng, (2, bits))
            pair[p, :, :bits, 1] = rng.integers(0, 2, size=(2, bits))

    # bands outside the zero-forcing layers carry no meaning
    if kind == "random":
        band[:] = random_band(rng, band.shape)
    for p in range(nss_max - nss, nss_max):
        bits = mods[p] + 1
        for axis in range(2):
            if not is_zf(p, axis, nss, m, nss_max):
                continue
            pen = random_ped(rng, (width, bits))
            if kind == "plain":
                band[:, p, axis, :bits] = pen
            elif kind == "random":
                band[:, p, axis, :bits] = random_band(rng, (width, bits))
            else:
                # pen_j + delta_j, or the ceiling where the flipped increment
                # saturated
                ceiling = rng.random((width, bits)) < 0.1
                for c in range(width):
                    a0 = int(sym[c, p, axis])
                    for j in range(bits):
                        flip = flipped_level(rng, a0, bits, j)
                        delta = level_cost(flip, bits, pair[p, axis]) - level_cost(
                            a0, bits, pair[p, axis]
                        )
                        if ceiling[c, j] or pen[c, j] == PED_MAX:
                            band[c, p, axis, j] = PED_MAX
                        else:
                            band[c, p, axis, j] = min(PED_MAX, int(pen[c, j]) + delta)
    if kind == "random":
        prior[:] = random_ped(rng, width)
    elif kind == "consistent":
        for c in range(width):
            total = 0
            for p in range(nss_max - nss, nss_max):
                for axis in range(2):
                    total += level_cost(int(sym[c, p, axis]), mods[p] + 1, pair[p, axis])
            prior[c] = min(PED_MAX, total)

    # invalid survivors carry leftovers
    junk = ~valid
    sym[junk] = rng.integers(-63, 64, size=sym[junk].shape) | 1
    band[junk] = rng.integers(BAND_MIN, PED_MAX + 1, size=band[junk].shape)
    prior[junk] = rng.integers(0, PED_MAX + 1, size=int(junk.sum()))

    scale = int(rng.choice([16, 0, 255, int(rng.integers(1, 256))]))
    n0_inv = int(rng.integers((1 << 15) + 1, (1 << 16) + 1))
    if rng.random() < 0.5:
        label_map = [int(x) for x in rng.permutation(LABEL_BITS)]
    else:
        label_map = [int(x) for x in rng.integers(0, 16, size=LABEL_BITS)]
    return {
        "nss_max": nss_max,
        "llr_w": llr_w,
        "par": par,
        "status": 0 if rng.random() < 0.9 else int(rng.integers(1, 6)),
        "two_slot": two_slot,
        "nss": nss,
        "m": m,
        "k": k,
        "factor": n0_inv * scale,
        "clip": int(rng.integers(0, 128)),
        "ext": int(rng.integers(0, 2)),
        "label_map": label_map,
        "label_inv": [int(x) for x in rng.integers(0, 2, size=LABEL_BITS)],
        "perm": perm,
        "mods": mods,
        "valid": valid,
        "ped": ped,
        "prior": prior,
        "sym": sym,
        "band": band,
        "pair": pair,
    }
def blank_vector(nss_max, k_max, llr_w):
    """One valid QPSK candidate on a single stream, no priors, reset mode."""
    par = min(k_max, 8)
    width = par * (2 if k_max > 8 else 1)
    return {
        "nss_max": nss_max,
        "llr_w": llr_w,
        "par": par,
        "status": 0,
        "two_slot": k_max > 8,
        "nss": 1,
        "m": 0,
        "k": k_max,
        "factor": (1 << 16) * 16,
        "clip": 100,
        "ext": 0,
        "label_map": list(range(LABEL_BITS)),
        "label_inv": [0] * LABEL_BITS,
        "perm": list(range(1, nss_max)) + [0],
        "mods": [0] * nss_max,
        "valid": np.arange(width) < 1,
        "ped": np.zeros(width, dtype=np.int64),
        "prior": np.zeros(width, dtype=np.int64),
        "sym": np.ones((width, nss_max, 2), dtype=np.int64),
        "band": np.zeros((width, nss_max, 2, BITS_MAX), dtype=np.int64),
        "pair": np.zeros((nss_max, 2, BITS_MAX, 2), dtype=np.int64),
    }


def directed_vectors(nss_max, k_max, llr_w):
    """Strong contrary priors in zero-forcing layers and saturated totals."""
    vectors = []
    last = nss_max - 1

    # One QPSK candidate at (+1, -1) in two zero-forcing layers, with priors
    # that favour (-1, +1): the flipped hypotheses undercut the candidate, so
    # the hard bits follow d, against the candidate's own label
    for cost, pen in ((2000, 300), (100000, 3000), (COST_MAX, 0)):
        for ext in (0, 1):
            v = blank_vector(nss_max, k_max, llr_w)
            v["m"] = 2
            v["k"] = 2
            v["ext"] = ext
            v["ped"][0] = 500
            v["sym"][0, last] = (1, -1)
            v["pair"][last, 0, 0] = (cost, 0)
            v["pair"][last, 1, 0] = (cost - 500, 1)
            v["prior"][0] = min(PED_MAX, 2 * cost - 500)
            v["band"][0, last, 0, 0] = pen - cost
            v["band"][0, last, 1, 0] = pen - (cost - 500)
            vectors.append(v)

    # Two candidates whose totals both saturate, one of them through its prior
    # sum: d is zero and the hard bit is the lower rank's. Then the same with
    # the ranks swapped, and in zero-forcing layers with ceiling bands.
    for swap in (0, 1):
        for zf in (0, 1):
            for ext in (0, 1):
                v = blank_vector(nss_max, k_max, llr_w)
                v["mods"][last] = 1
                v["ext"] = ext
                v["valid"][:2] = True
                first, second = (1, 0) if swap else (0, 1)
                v["ped"][first] = PED_MAX
                v["sym"][first, last] = (3, -1)
                v["ped"][second] = 262000
                v["prior"][second] = 10000
                v["sym"][second, last] = (-3, 1)
                v["pair"][last, :, :2] = ((6000, 1), (4000, 0))
                if zf:
                    v["m"] = 1
                    v["band"][:2, last, :, :2] = PED_MAX
                    v["band"][second, last, 0, 1] = -200000
                vectors.append(v)
    return vectors


def vector_line(v, check_model):
    """Stimulus and expected values of one vector as one line of integers."""
    llr, hard, sat, clipped = reference(v)
    if check_model and v["status"] == 0:
        model = model_record(v)
        mine = (llr, hard, sat, clipped)
        if not all(np.array_equal(a, b) for a, b in zip(mine, model)):
            raise AssertionError("the LLR reference and the model differ without priors")

    nss_max, par = v["nss_max"], v["par"]
    width = len(v["valid"])
    header = [v["status"], int(v["two_slot"]), v["nss"], v["m"], v["k"], v["factor"], v["clip"]]
    header += [v["ext"]] + v["label_map"] + v["label_inv"] + v["perm"] + v["mods"]
    cand = []
    for c in range(2 * par):
        if c < width:
            cand += [int(v["valid"][c]), int(v["ped"][c]), int(v["prior"][c])]
            cand += list(v["sym"][c].reshape(-1)) + list(v["band"][c].reshape(-1))
        else:
            cand += [0, 0, 0] + [0] * (nss_max * 2) + [0] * (nss_max * 2 * BITS_MAX)
    pairs = list(v["pair"].reshape(-1))
    expect = list(llr.reshape(-1)) + list(hard.reshape(-1)) + [sat, clipped]
    return " ".join(str(int(x)) for x in header + cand + pairs + expect)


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
        for v in directed_vectors(args.nss_max, args.k_max, args.llr_w):
            f.write(vector_line(v, check_model=False) + "\n")
        for _ in range(args.count):
            kind = str(rng.choice(["plain", "consistent", "random"], p=[0.25, 0.4, 0.35]))
            v = llr_vector(rng, args.nss_max, args.k_max, args.llr_w, kind)
            f.write(vector_line(v, check_model=(kind == "plain")) + "\n")


if __name__ == "__main__":
    main()
