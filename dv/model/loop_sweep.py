#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# loop_sweep.py: closed-loop decoded BER versus SNR
# ----------------------------------------------------------------------------
"""Find the SNR of the closed-loop test.

Runs the closed loop of the fixed-point model and the LDPC decoder at every
point of a 0.5 dB grid and picks the point whose decoded BER after the
first pass is nearest 1e-2, the middle of the code's waterfall.
"""

import argparse
import math
import os
import re
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

from dmd_model import loop  # noqa: E402

TARGET_BER = 1e-2
CODEWORDS = 400
LOW_DB = 12.0
HIGH_DB = 20.0
TEST_PLAN = Path(__file__).resolve().parents[2] / "doc" / "test_plan.rst"
ROW = re.compile(r"^64-QAM\s+(?P<k>\d+)\s+(?P<m>\d+)\s+(?P<snr>[\d.]+)\s+(?P<codewords>\d+)\s*$")


def plan_setting(path=TEST_PLAN):
    """``(k, m, snr_db, codewords)`` of the closed-loop row of the test plan."""
    for line in Path(path).read_text().splitlines():
        match = ROW.match(line.strip())
        if match:
            return int(match["k"]), int(match["m"]), float(match["snr"]), int(match["codewords"])
    raise RuntimeError("no closed-loop setting found in the test plan")


def measure(snr_db, codewords=CODEWORDS):
    """Decoded BER after each pass and the detector's hard BER of each pass."""
    result = loop.run(codewords, snr_db)
    return snr_db, result.ber, result.detector_ber


def distance(ber):
    return math.inf if ber <= 0 else abs(math.log10(ber) - math.log10(TARGET_BER))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--codewords", type=int, default=CODEWORDS)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    points = np.arange(LOW_DB, HIGH_DB + 0.25, 0.5).tolist()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(measure, points, [args.codewords] * len(points)))
    best = min(results, key=lambda row: distance(row[1][0]))[0]

    vectors = args.codewords * loop.VECTORS_PER_CODEWORD
    print(f"4x4 64-QAM K={loop.K_BEST} M={loop.M_ZF}, {args.codewords} codewords ({vectors} vectors) a point")
    print(f"  {'SNR dB':>7}  {'det BER 1':>10}  {'det BER 2':>10}  {'dec BER 1':>10}  {'dec BER 2':>10}")
    for snr, ber, detector in results:
        mark = "  <" if snr == best else ""
        print(f"  {snr:7.1f}  {detector[0]:10.3e}  {detector[1]:10.3e}  {ber[0]:10.3e}  {ber[1]:10.3e}{mark}")
    print(f"\nclosed-loop SNR {best:.1f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
