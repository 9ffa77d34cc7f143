#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# prior_accuracy.py: accuracy with a priori input
# ----------------------------------------------------------------------------
"""Compare the fixed-point model with the floating-point K-best under priors.

Four streams on i.i.d. Rayleigh 4x4 channels at the settings of the test
plan's accuracy table, with consistent Gaussian priors. Both models take
the same quantized priors, so the figures measure the detector alone.
"""

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

import accuracy  # noqa: E402
from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import fixed_qrd as fq  # noqa: E402
from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
VECTORS = 20000
NSS = 4
NRX = 4
INFORMATION = (0.0, 0.25, 0.5, 0.75, 0.95)
BER_INFORMATION = 0.5
BER_RATIO = 1.10
SIGN_AGREEMENT = 0.99
INFORMATION_TOLERANCE = 0.02
LLR_SCALE = 16
CLIP = 127
LLR_W = 8
MARGIN_LSB = 2.0


def settings():
    """Rows ``(modulation, k, m, snr_db)`` of the four-antenna accuracy settings."""
    return [row[:4] for row in accuracy.settings(nrx=NRX)]


def prior_name(scenario, information):
    return f"{scenario}/priors_ia{information:g}".replace(".", "p")


# ----------------------------------------------------------------------------
# Measures
# ----------------------------------------------------------------------------
def histogram_information(llr, bits, limit=CLIP):
    """Mutual information of LLRs and their bits from histograms.

    The bins are one LLR LSB wide and centred on the integers from -limit
    to limit. Values are rounded to the nearest bin and those beyond the
    range go to the end bins.
    """
    index = np.clip(np.rint(np.asarray(llr, dtype=np.float64)), -limit, limit).astype(np.int64) + limit
    bits = np.asarray(bits).astype(bool)
    counts = [np.bincount(index[bits == value], minlength=2 * limit + 1) for value in (False, True)]
    p0, p1 = (c / max(1, c.sum()) for c in counts)
    total = p0 + p1
    out = 0.0
    for p in (p0, p1):
        keep = p > 0
        out += 0.5 * float(np.sum(p[keep] * np.log2(2.0 * p[keep] / total[keep])))
    return out


def sign_agreement(fixed, floating_lsb):
    """Share of bits above the margin whose fixed and float signs agree, and their count."""
    strong = np.abs(floating_lsb) > MARGIN_LSB
    agree = float(np.mean(np.sign(fixed[strong]) == np.sign(floating_lsb[strong])))
    return agree, int(np.count_nonzero(strong))


def measure(modulation, k, m, snr_db, vectors=VECTORS, information=INFORMATION):
    """Fixed and floating-point figures of one setting over every I_A, as a dict."""
    name = accuracy.scenario_name(modulation, snr_db, NRX)
    stim = gen.generate(name, vectors)
    bits = stim.scenario.mod_bits
    width = 2 * bits
    sent = stim.bits[:, :NSS, :width]
    used = gen.used_bits(NSS, bits)

    sigma, _, _ = fd.noise_terms(stim.n0_int)
    entry = fq.qr_entry(stim.h_int, NSS, [bits - 1] * 4, sigma, nrx=NRX)
    meta = fd.uniform_meta(vectors, NSS, k, m, stim.n0_int, llr_scale=LLR_SCALE, clip=CLIP)
    gain = np.full(vectors, fd.prior_gain(stim.n0_int, LLR_SCALE))

    # float list formed once, without priors
    qr = fr.sorted_mmse_qr(stim.h, stim.n0, NSS, bits)
    yp = np.einsum("nij,nj->ni", qr.q1h, stim.y)
    cands = fr.kbest_triangular(qr.rt, yp, qr.pos_bits, NSS, k, m)
    to_lsb = LLR_SCALE / 16.0

    rows = []
    for value in information:
        rng = np.random.default_rng(gen.seed_of(prior_name(name, value)))
        natural = gen.quantize_priors(gen.gaussian_priors(rng, stim.bits, value, used), LLR_SCALE, LLR_W)
        priors = gen.record_priors(natural, NSS, bits)
        post = fd.detect({**meta, "priors": priors, "gain": gain}, entry, entry["qh"], stim.y_int, LLR_W)
        ext_meta = {**meta, "priors": priors, "gain": gain, "ext": np.ones(vectors, dtype=np.int64)}
        ext = fd.llr(ext_meta, entry, post["survivors"], LLR_W)
        floating = fr.detection_of(cands, qr, yp, stim.n0, CLIP / to_lsb, gen.nats_of(natural, LLR_SCALE))

        float_post = floating.llr[:, :NSS, :width] * to_lsb
        float_ext = floating.extrinsic[:, :NSS, :width] * to_lsb
        row = {
            "information": value,
            "prior_information": histogram_information(natural[:, :NSS, :width], sent),
            "fixed_ber": float(np.mean(post["hard"][:, :NSS, :width] != sent)),
            "float_ber": float(np.mean(floating.hard[:, :NSS, :width] != sent)),
            "fixed_information": histogram_information(ext["llr"][:, :NSS, :width], sent),
            "float_information": histogram_information(float_ext, sent),
        }
        row["sign_post"], row["strong_post"] = sign_agreement(post["llr"][:, :NSS, :width], float_post)
        row["sign_ext"], row["strong_ext"] = sign_agreement(ext["llr"][:, :NSS, :width], float_ext)
        row["ratio"] = row["fixed_ber"] / row["float_ber"] if row["float_ber"] else float("inf")
        rows.append(row)
    return {"modulation": modulation, "k": k, "m": m, "snr_db": snr_db, "rows": rows}


# ----------------------------------------------------------------------------
# Verdicts
# ----------------------------------------------------------------------------
def at_ber_point(result):
    return next(row for row in result["rows"] if row["information"] == BER_INFORMATION)


def failures(result):
    """Unmet conditions of one setting, as text lines."""
    out = []
    row = at_ber_point(result)
    if not row["fixed_ber"] <= BER_RATIO * row["float_ber"]:
        out.append(f"fixed BER {row['fixed_ber']:.3e} above {BER_RATIO} x float {row['float_ber']:.3e}")
    for mode in ("post", "ext"):
        if not row[f"sign_{mode}"] >= SIGN_AGREEMENT:
            out.append(f"{mode} sign agreement {row[f'sign_{mode}']:.4f} below {SIGN_AGREEMENT}")
    previous = -1.0
    for row in result["rows"]:
        gap = abs(row["fixed_information"] - row["float_information"])
        if not gap <= INFORMATION_TOLERANCE:
            out.append(f"I_A {row['information']}: extrinsic information differs by {gap:.4f}")
        if not row["fixed_information"] >= previous:
            out.append(f"I_A {row['information']}: extrinsic information falls")
        previous = row["fixed_information"]
    return out


def report(result):
    lines = [f"4x4 {result['modulation']} K={result['k']} M={result['m']} {result['snr_db']:g} dB"]
    lines.append(
        f"  {'I_A':>5} {'I_A quant':>9} {'fixed BER':>10} {'float BER':>10} {'ratio':>6} "
        f"{'sign post':>9} {'sign ext':>9} {'I_E fixed':>9} {'I_E float':>9}"
    )
    for row in result["rows"]:
        lines.append(
            f"  {row['information']:5.2f} {row['prior_information']:9.4f} {row['fixed_ber']:10.3e} "
            f"{row['float_ber']:10.3e} {row['ratio']:6.3f} {100 * row['sign_post']:8.3f}% "
            f"{100 * row['sign_ext']:8.3f}% {row['fixed_information']:9.5f} {row['float_information']:9.5f}"
        )
    problems = failures(result)
    lines += [f"  FAIL: {text}" for text in problems] or ["  pass"]
    return "\n".join(lines)


def _measure(args):
    return measure(*args)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vectors", type=int, default=VECTORS)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    tasks = [(*setting, args.vectors) for setting in settings()]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(_measure, tasks))
    for result in results:
        print(report(result))
    return 0 if not any(failures(result) for result in results) else 1


if __name__ == "__main__":
    sys.exit(main())
