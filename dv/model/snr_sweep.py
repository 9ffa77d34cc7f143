#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# snr_sweep.py: floating-point K-best BER versus SNR
# ----------------------------------------------------------------------------
"""Find the SNR giving the floating-point K-best a hard BER near 1e-2.

Four streams on i.i.d. Rayleigh channels of four and of eight receive
antennas (4x4 and 8x4). A coarse 1 dB pass brackets
the target, then every 0.5 dB point within 1 dB of it is measured on the
full vector count. The point nearest the target in log10(BER) is chosen.
"""

import argparse
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
NSS = 4
TARGET_BER = 1e-2
CLIP = 64.0
CHUNK = 5000

SETTINGS = [
    # antennas  modulation  bits  K   M  coarse range (dB)
    (4,         "64qam",    3,    8,  2, (14.0, 32.0)),
    (4,         "256qam",   4,    16, 2, (20.0, 38.0)),
    (8,         "64qam",    3,    8,  2, (4.0, 22.0)),
    (8,         "256qam",   4,    16, 2, (10.0, 28.0)),
]


def scenario_name(modulation, snr_db, nrx=4):
    """Sweep scenario name, with no antenna field at four antennas."""
    text = f"{snr_db:g}".replace("-", "m").replace(".", "p")
    antennas = "" if nrx == 4 else f"_{nrx}rx"
    return f"iid_{modulation}_{NSS}ss{antennas}_{text}db"


def measure(task):
    """Bit errors and bit count of one chunk."""
    nrx, modulation, bits, k, m, snr_db, chunk, count = task
    name = scenario_name(modulation, snr_db, nrx)
    stim = gen.generate(name, count, seed=gen.seed_of(f"{name}/{chunk}"))
    det = fr.kbest_detect(stim.h, stim.y, stim.n0, NSS, bits, k, m, CLIP)
    used = 2 * bits
    errors = int(np.count_nonzero(det.hard[:, :NSS, :used] != stim.bits[:, :NSS, :used]))
    return errors, count * NSS * used


def sweep(pool, setting, points, vectors):
    """BER per SNR point, chunks spread over the pool."""
    nrx, modulation, bits, k, m, _ = setting
    tasks = []
    for snr in points:
        for chunk in range(math.ceil(vectors / CHUNK)):
            count = min(CHUNK, vectors - chunk * CHUNK)
            tasks.append((nrx, modulation, bits, k, m, snr, chunk, count))
    results = list(pool.map(measure, tasks))
    ber = {}
    for task, (errors, total) in zip(tasks, results):
        e, t = ber.get(task[5], (0, 0))
        ber[task[5]] = (e + errors, t + total)
    return {snr: (e / t, e, t) for snr, (e, t) in ber.items()}


def distance(ber):
    if ber <= 0:
        return math.inf
    return abs(math.log10(ber) - math.log10(TARGET_BER))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vectors", type=int, default=40000, help="vectors per fine point")
    parser.add_argument("--coarse", type=int, default=5000, help="vectors per coarse point")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--nrx", type=int, choices=(4, 8), help="sweep one antenna count only")
    args = parser.parse_args()

    summary = []
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for setting in SETTINGS:
            nrx, modulation, bits, k, m, (low, high) = setting
            if args.nrx and nrx != args.nrx:
                continue
            start = time.time()
            coarse = sweep(pool, setting, np.arange(low, high + 0.5, 1.0).tolist(), args.coarse)
            centre = min(coarse, key=lambda snr: distance(coarse[snr][0]))
            points = [centre + 0.5 * i for i in range(-2, 3)]
            fine = sweep(pool, setting, points, args.vectors)
            best = min(fine, key=lambda snr: distance(fine[snr][0]))

            print(f"{nrx}x{NSS} {modulation} K={k} M={m} ({time.time() - start:.0f} s)")
            print(f"  {'SNR dB':>7}  {'BER':>10}  {'errors':>8}  {'bits':>9}")
            for snr in sorted(fine):
                ber, errors, total = fine[snr]
                mark = "  <" if snr == best else ""
                print(f"  {snr:7.1f}  {ber:10.3e}  {errors:8d}  {total:9d}{mark}")
            summary.append((nrx, modulation, k, m, best, fine[best][0]))

    print()
    for nrx, modulation, k, m, snr, ber in summary:
        print(f"{nrx}x{NSS} {modulation:7s} K={k:<2d} M={m}  SNR {snr:.1f} dB  BER {ber:.3e}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
