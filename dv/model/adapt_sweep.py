#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# adapt_sweep.py: floating-point sweep of the adaptive setting
# ----------------------------------------------------------------------------
"""Choose the adaptive K and M setting from a floating-point sweep.

The vectors are four streams of 256-QAM on i.i.d. Rayleigh 4x4 channels at
the SNR of the accuracy table, drawn from seeds of their own so that the
accuracy test does not run on the vectors that chose its setting.
"""

import argparse
import itertools
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import accuracy  # noqa: E402
import adapt_accuracy as aa  # noqa: E402
from dmd_model import adapt  # noqa: E402
from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
VECTORS = 40000
CHUNK = 5000
FIRST_BIN = (8, 2)
FIRST_DB = tuple(range(-12, 4))
SECOND_BINS = ((4, 2), (4, 3))
SECOND_DB = (0, 2, 4, 6)
THIRD_BINS = ((2, 3), (2, 4))
THIRD_STEP_DB = (2, 4)

# The first step may take the ratio to 1.04, so that 0.01 of the margin is
# left for the bins of smaller K. The margin is half the allowed excess.
FIRST_RATIO = 1.04
CHOSEN_RATIO = 1.05


def scenario():
    return accuracy.scenario_name(aa.MODULATION, aa.mode_row()[2], aa.NRX)


def stimulus(chunk, count):
    name = scenario()
    return gen.generate(name, count, seed=gen.seed_of(f"{name}/adapt_sweep/{chunk}"))


# ----------------------------------------------------------------------------
# Workers
# ----------------------------------------------------------------------------
def chunk_metric(task):
    chunk, count = task
    stim = stimulus(chunk, count)
    return adapt.tone_metric(aa.qr_entries(stim)["rdiag"], aa.NSS), stim.n0_int


def chunk_errors(task):
    """Bit errors per vector of one chunk at one K and M, or at one K and M per vector."""
    chunk, count, k, m = task
    stim = stimulus(chunk, count)
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, aa.NSS, stim.scenario.mod_bits, k, m, float(accuracy.CLIP))
    return aa.bit_errors(det.hard, stim)


def chunks(vectors):
    return [(chunk, min(CHUNK, vectors - chunk * CHUNK)) for chunk in range(math.ceil(vectors / CHUNK))]


# ----------------------------------------------------------------------------
# Settings of the sweep
# ----------------------------------------------------------------------------
def make_setting(mode, snr_db, n0_int, levels_db, bins):
    """Setting dict of up to three (dB, (K, M)) bins.

    A bin left out repeats the first one with the top threshold, which only
    a saturated metric reaches and which then gives it the same K and M.
    """
    thresh = [aa.threshold(n0_int, db) for db in levels_db]
    pairs = list(bins)
    while len(thresh) < 3:
        thresh.append(aa.THRESH_MAX)
        pairs.append(bins[0])
    return {
        "k": mode[0],
        "m": mode[1],
        "snr_db": snr_db,
        "db": list(levels_db),
        "thresh": thresh,
        "bin_k": [k for k, _ in pairs],
        "bin_m": [m for _, m in pairs],
    }


def evaluate(setting, metric, errors, reference):
    bins, k, m = aa.tone_modes(metric, setting)
    total = 0
    for pair in set(zip(k.tolist(), m.tolist())):
        rows = (k == pair[0]) & (m == pair[1])
        total += int(np.sum(errors[pair][rows]))
    return {
        "setting": setting,
        "slots": float(np.mean(aa.slots(k))),
        "mean_k": float(np.mean(k)),
        "share": [float(np.mean(bins == b)) for b in range(adapt.NBIN)],
        "errors": total,
        "ratio": total / reference,
    }


def pair_text(pair):
    return f"K{pair[0]} M{pair[1]}"


def db_text(values):
    return f"{' '.join(f'{value:3d}' for value in values):15s}"


def row_text(row, bits):
    setting = row["setting"]
    used = len(setting["db"])
    pairs = [pair_text((k, m)) for k, m in zip(setting["bin_k"][:used], setting["bin_m"][:used])]
    thresh = " ".join(f"{t:6d}" for t in setting["thresh"][:used]) + "       " * (3 - used)
    return (
        f"  {db_text(setting['db'])}  {thresh}  {' '.join(f'{p:6s}' for p in pairs):20s}  "
        f"{row['slots']:6.4f}  {row['mean_k']:6.3f}  {row['errors'] / bits:10.3e}  {row['ratio']:6.4f}"
    )


HEADER = (
    f"  {'dB (bins 1 2 3)':15s}  {'T1':>6} {'T2':>6} {'T3':>6}  {'K and M':20s}  "
    f"{'slots':>6}  {'mean K':>6}  {'float BER':>10}  {'ratio':>6}"
)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vectors", type=int, default=VECTORS)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    start = time.time()
    mode_k, mode_m, snr_db = aa.mode_row()
    mode = (mode_k, mode_m)
    pairs = sorted({mode, aa.REFERENCE_K8, FIRST_BIN, *SECOND_BINS, *THIRD_BINS}, reverse=True)
    parts = chunks(args.vectors)

    # metric and per-vector errors of every K and M
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        metrics = list(pool.map(chunk_metric, parts))
        tasks = [(chunk, count, k, m) for k, m in pairs for chunk, count in parts]
        results = list(pool.map(chunk_errors, tasks))
        metric = np.concatenate([values for values, _ in metrics])
        n0_int = metrics[0][1]
        errors = {}
        for index, pair in enumerate(pairs):
            errors[pair] = np.concatenate(results[index * len(parts) : (index + 1) * len(parts)])
        bits = args.vectors * aa.NSS * 2 * gen.parse(scenario()).mod_bits
        reference = int(np.sum(errors[mode]))

        print(f"4x{aa.NSS} {aa.MODULATION} {snr_db:g} dB, {args.vectors} vectors, N0 {n0_int}")
        print(f"  {'fixed':15s}  {'':20s}  {'':20s}  {'slots':>6}  {'mean K':>6}  {'float BER':>10}  {'ratio':>6}")
        for pair in (mode, aa.REFERENCE_K8):
            total = int(np.sum(errors[pair]))
            slot_count = float(aa.slots(pair[0]))
            print(
                f"  {pair_text(pair):15s}  {'':20s}  {'':20s}  {slot_count:6.4f}  {pair[0]:6.3f}  "
                f"{total / bits:10.3e}  {total / reference:6.4f}"
            )

        # first step: bin 1 alone sets the slot count
        print("\nFirst step: bin 1 alone")
        print(HEADER)
        first = []
        for db in FIRST_DB:
            row = evaluate(make_setting(mode, snr_db, n0_int, [db], [FIRST_BIN]), metric, errors, reference)
            first.append(row)
            print(row_text(row, bits))
        eligible = [row for row in first if row["slots"] <= aa.SLOTS_MAX and row["ratio"] <= FIRST_RATIO]
        if not eligible:
            within = [row for row in first if row["slots"] <= aa.SLOTS_MAX and row["ratio"] <= aa.BER_RATIO]
            target = "within the target but not the margin" if within else "out of reach"
            print(f"MISS: at most {aa.SLOTS_MAX} slots at a ratio of {FIRST_RATIO} is {target}")
            return 1
        chosen_first = min(eligible, key=lambda row: row["slots"])
        first_db = chosen_first["setting"]["db"][0]

        # second step: bins 2 and 3 spend the rest of the margin on smaller K
        print(f"\nSecond step: bins 2 and 3 above bin 1 at {first_db} dB")
        print(HEADER)
        second = [chosen_first]
        for second_bin, second_db in itertools.product(SECOND_BINS, SECOND_DB):
            if second_db <= first_db:
                continue
            options = [([first_db, second_db], [FIRST_BIN, second_bin])]
            for third_bin, step in itertools.product(THIRD_BINS, THIRD_STEP_DB):
                options.append(([first_db, second_db, second_db + step], [FIRST_BIN, second_bin, third_bin]))
            for levels_db, bins in options:
                row = evaluate(make_setting(mode, snr_db, n0_int, levels_db, bins), metric, errors, reference)
                second.append(row)
                print(row_text(row, bits))
        eligible = [row for row in second if row["slots"] <= aa.SLOTS_MAX and row["ratio"] <= CHOSEN_RATIO]
        chosen = min(eligible, key=lambda row: (row["mean_k"], row["ratio"]))

        # the chosen setting again, detected with a K and M per vector
        _, k, m = aa.tone_modes(metric, chosen["setting"])
        offsets = np.cumsum([0] + [count for _, count in parts])
        tasks = [
            (chunk, count, k[offsets[i] : offsets[i + 1]], m[offsets[i] : offsets[i + 1]])
            for i, (chunk, count) in enumerate(parts)
        ]
        direct = int(sum(int(np.sum(values)) for values in pool.map(chunk_errors, tasks)))

    print("\nChosen setting")
    print(HEADER)
    print(row_text(chosen, bits))
    print(f"  bin shares {' '.join(f'{share:.4f}' for share in chosen['share'])}")
    print(f"  detected with a K and M per vector: {direct} errors, sweep {chosen['errors']}")
    print(f"  ({time.time() - start:.0f} s)")
    if direct != chosen["errors"]:
        print("FAIL: the per-vector detection differs from the sweep")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
