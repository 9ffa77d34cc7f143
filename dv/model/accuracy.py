#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# accuracy.py: fixed-point against floating-point K-best accuracy
# ----------------------------------------------------------------------------
"""Compare the fixed-point model with the floating-point K-best.

Four streams on i.i.d. Rayleigh 4x4 and 8x4 channels at the settings and
SNRs of the test plan's accuracy table. The fixed-point hard BER must be at most 1.10
times the floating-point BER, and the LLR signs must agree on at least 99%
of the bits whose floating-point LLR exceeds two LLR LSBs.
"""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

from dmd_model import fixed_det as fd
from dmd_model import fixed_qrd as fq
from dmd_model import floatref as fr
from dmd_model import gen

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
VECTORS = 20000
NSS = 4
BER_RATIO = 1.10
SIGN_AGREEMENT = 0.99
LLR_SCALE = 16
CLIP = 127
LLR_W = 8
MARGIN_LSB = 2.0
TEST_PLAN = Path(__file__).resolve().parents[2] / "doc" / "test_plan.rst"
ROW = re.compile(r"^(?P<nrx>\d)\s+(?P<mod>\d+)-QAM\s+(?P<k>\d+)\s+(?P<m>\d+)\s+(?P<snr>[\d.]+)\s+(?P<ber>[\d.eE+-]+)\s*$")


def table(path=TEST_PLAN):
    """Rows ``(nrx, modulation, k, m, snr_db, float_ber)`` of the accuracy table."""
    rows = []
    for line in Path(path).read_text().splitlines():
        match = ROW.match(line.strip())
        if match:
            name = f"{match['mod']}qam"
            rows.append(
                (int(match["nrx"]), name, int(match["k"]), int(match["m"]), float(match["snr"]), float(match["ber"]))
            )
    if not rows:
        raise RuntimeError("no accuracy settings found in the test plan")
    return rows


def settings(path=TEST_PLAN, nrx=None):
    """Rows ``(modulation, k, m, snr_db, float_ber)`` of the accuracy table.

    ``nrx`` keeps the rows of one receive antenna count.
    """
    return [row[1:] for row in table(path) if nrx is None or row[0] == nrx]


def scenario_name(modulation, snr_db, nrx=4):
    """Accuracy scenario name, with no antenna field at four antennas."""
    text = f"{snr_db:g}".replace(".", "p")
    antennas = "" if nrx == 4 else f"_{nrx}rx"
    return f"iid_{modulation}_{NSS}ss{antennas}_{text}db"


def measure(modulation, k, m, snr_db, vectors=VECTORS, nrx=4):
    """Fixed and floating-point figures of one setting, as a dict."""
    stim = gen.generate(scenario_name(modulation, snr_db, nrx), vectors)
    bits = stim.scenario.mod_bits
    sigma, _, _ = fd.noise_terms(stim.n0_int)
    entry = fq.qr_entry(stim.h_int, NSS, [bits - 1] * 4, sigma, nrx=nrx)
    meta = fd.uniform_meta(vectors, NSS, k, m, stim.n0_int, llr_scale=LLR_SCALE, clip=CLIP)
    fixed = fd.detect(meta, entry, entry["qh"], stim.y_int, LLR_W)

    # float LLRs are in units of the fixed-point LLR LSB: y = 2^12 x, N0 = 2^24 N0
    floating = fr.kbest_detect(stim.h, stim.y, stim.n0, NSS, bits, k, m, float(CLIP))
    width = 2 * bits
    sent = stim.bits[:, :NSS, :width]
    fixed_ber = float(np.mean(fixed["hard"][:, :NSS, :width] != sent))
    float_ber = float(np.mean(floating.hard[:, :NSS, :width] != sent))
    float_llr = floating.llr[:, :NSS, :width]
    fixed_llr = fixed["llr"][:, :NSS, :width]
    strong = np.abs(float_llr) > MARGIN_LSB
    agree = float(np.mean(np.sign(fixed_llr[strong]) == np.sign(float_llr[strong])))
    return {
        "nrx": nrx,
        "modulation": modulation,
        "k": k,
        "m": m,
        "snr_db": snr_db,
        "fixed_ber": fixed_ber,
        "float_ber": float_ber,
        "ratio": fixed_ber / float_ber if float_ber else float("inf"),
        "sign_agreement": agree,
        "strong_bits": int(np.count_nonzero(strong)),
    }


def passed(result):
    return result["fixed_ber"] <= BER_RATIO * result["float_ber"] and result["sign_agreement"] >= SIGN_AGREEMENT


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vectors", type=int, default=VECTORS)
    args = parser.parse_args()
    ok = True
    for nrx, modulation, k, m, snr_db, _ in table():
        result = measure(modulation, k, m, snr_db, args.vectors, nrx)
        ok &= passed(result)
        print(
            f"{nrx}x{NSS} {modulation:7s} K={k:<2d} M={m} {snr_db:4.1f} dB  fixed BER {result['fixed_ber']:.3e}  "
            f"float BER {result['float_ber']:.3e}  ratio {result['ratio']:.3f}  "
            f"sign agreement {100 * result['sign_agreement']:.3f}% of {result['strong_bits']}  "
            f"{'pass' if passed(result) else 'FAIL'}"
        )
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
