#!/usr/bin/env python3
# =============================================================================
# gen_apri.py : a priori unit test vectors and their expected pairs
# =============================================================================
"""Write stimulus and expected pairs for tb_apri.

The expected pairs come from the reference below, written from the
Datca-MLD Algorithm Specification, section 9.2 (with section 7.2), and the
Datca-MLD Interface Specification, sections 5.3, 5.4 and 7.5. Every line
holds whitespace-separated decimal integers in the order that the testbench
reads them:

  status two_slot second_junk nss gain perm[NSS_MAX] mods[NSS_MAX]
  map[12] inv[12] prior[NSS_MAX][12] then (h, P) for every position,
  axis (Re first) and label bit (MSB first).
"""

import argparse
import os

import numpy as np

BITS_MAX = 6
LABEL_BITS = 12
GAIN_MAX = (1 << 18) - 1
GAIN_F = 8
ST_OK = 0


# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
def expected_pairs(vec, nss_max, llr_w):
    """(h, P) per [position][axis][label bit], all zero where no prior applies."""
    pairs = np.zeros((nss_max, 2, BITS_MAX, 2), dtype=np.int64)
    if vec["status"] != ST_OK:
        return pairs
    low = -((1 << (llr_w - 1)) - 1)
    for p in range(nss_max):
        if p < nss_max - vec["nss"]:
            continue
        stream = vec["perm"][p]
        bits = vec["mods"][p] + 1
        for n in range(2 * bits):
            sources = [k for k in range(LABEL_BITS) if vec["map"][k] == n]
            if sources:
                k = sources[0]
                value = max(int(vec["prior"][stream][k]), low)
                if vec["inv"][k]:
                    value = -value
            else:
                value = 0
            h = 1 if value < 0 else 0
            cost = (abs(value) * vec["gain"] + (1 << (GAIN_F - 1))) >> GAIN_F
            axis, j = (0, n) if n < bits else (1, n - bits)
            pairs[p, axis, j] = (h, cost)
    return pairs


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def random_map(rng, kind):
    if kind == 0:
        return list(range(LABEL_BITS))
    if kind == 1:
        return [int(v) for v in rng.permutation(LABEL_BITS)]
    if kind == 2:
        # repeated entries and missing ones, some past every label
        return [int(v) for v in rng.integers(0, 16, size=LABEL_BITS)]
    if kind == 3:
        # few distinct entries, each repeated
        return [int(v) for v in rng.choice(rng.integers(0, 12, size=3), size=LABEL_BITS)]
    # every entry 2B or more for most modulations
    return [int(v) for v in rng.integers(8, 16, size=LABEL_BITS)]


def random_priors(rng, nss_max, llr_w, kind):
    lo = -(1 << (llr_w - 1))
    hi = (1 << (llr_w - 1)) - 1
    shape = (nss_max, LABEL_BITS)
    if kind == 0:
        return np.zeros(shape, dtype=np.int64)
    if kind == 1:
        return np.full(shape, lo, dtype=np.int64)
    if kind == 2:
        return rng.choice([lo, lo + 1, -1, 0, 1, hi], size=shape)
    if kind == 3:
        return rng.integers(-3, 4, size=shape)
    return rng.integers(lo, hi + 1, size=shape)


def random_vector(rng, nss_max, llr_w, index):
    status = ST_OK if rng.random() < 0.85 else int(rng.integers(1, 6))
    if status == ST_OK:
        nss = int(rng.integers(1, nss_max + 1))
        mods = [int(v) for v in rng.integers(0, 6, size=nss_max)]
        # every modulation at every position in turn, at full NSS
        if index < 6 * nss_max:
            nss = nss_max
            mods = [(index + p) % 6 for p in range(nss_max)]
        # inactive positions take the streams at or above NSS, or leftovers
        perm = [int(v) for v in rng.integers(0, 4, size=nss_max)]
        perm[nss_max - nss:] = [int(v) for v in rng.permutation(nss)]
        for p in range(nss_max - nss):
            if rng.random() < 0.5:
                mods[p] = int(rng.integers(0, 8))
    else:
        nss = int(rng.integers(0, 8))
        mods = [int(v) for v in rng.integers(0, 8, size=nss_max)]
        perm = [int(v) for v in rng.integers(0, 4, size=nss_max)]

    gain = int(rng.choice([0, 1, GAIN_MAX, 4096, int(rng.integers(0, GAIN_MAX + 1)),
                           int(rng.integers(0, 1 << 12))]))
    label_map = random_map(rng, int(rng.integers(0, 5)))
    inv_kind = int(rng.integers(0, 4))
    if inv_kind == 0:
        label_inv = [0] * LABEL_BITS
    elif inv_kind == 1:
        label_inv = [1] * LABEL_BITS
    else:
        label_inv = [int(v) for v in rng.integers(0, 2, size=LABEL_BITS)]
    prior = random_priors(rng, nss_max, llr_w, int(rng.integers(0, 6)))

    # the first rows: the largest cost and its extremes
    if index < 4:
        status = ST_OK
        nss = nss_max
        mods = [5] * nss_max
        perm = list(range(nss_max))
        label_map = list(range(LABEL_BITS))
        label_inv = [index % 2] * LABEL_BITS
        prior = np.full((nss_max, LABEL_BITS), -(1 << (llr_w - 1)), dtype=np.int64)
        if index >= 2:
            prior[:, 1::2] = (1 << (llr_w - 1)) - 1
        gain = GAIN_MAX

    return {
        "status": status,
        "two_slot": int(rng.random() < 0.4),
        "second_junk": int(rng.random() < 0.5),
        "nss": nss,
        "gain": gain,
        "perm": perm,
        "mods": mods,
        "map": label_map,
        "inv": label_inv,
        "prior": prior,
    }


def vector_line(vec, nss_max, llr_w):
    pairs = expected_pairs(vec, nss_max, llr_w)
    values = [vec["status"], vec["two_slot"], vec["second_junk"], vec["nss"], vec["gain"]]
    values += vec["perm"] + vec["mods"] + vec["map"] + vec["inv"]
    values += [int(v) for v in vec["prior"].reshape(-1)]
    values += [int(v) for v in pairs.reshape(-1)]
    return " ".join(str(int(v)) for v in values)


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--nss-max", type=int, default=4)
    parser.add_argument("--llr-w", type=int, default=8)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "apri_vectors.txt"), "w") as f:
        for index in range(args.count):
            vec = random_vector(rng, args.nss_max, args.llr_w, index)
            f.write(vector_line(vec, args.nss_max, args.llr_w) + "\n")


if __name__ == "__main__":
    main()
