#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# adapt_accuracy.py: accuracy of the adaptive K and M setting
# ----------------------------------------------------------------------------
"""Accuracy of the test plan's adaptive K and M setting.

The vectors are those of the accuracy table's four-antenna 256-QAM row.
Each tone takes its bin from the metric of its fixed-point QR entry, and
both models detect it with that bin's K and M.
"""

import argparse
import math
import re
import sys
import time
from pathlib import Path

import numpy as np

import accuracy
from dmd_model import adapt
from dmd_model import fixed_det as fd
from dmd_model import fixed_qrd as fq
from dmd_model import floatref as fr
from dmd_model import gen

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
VECTORS = 20000
NSS = 4
NRX = 4
MODULATION = "256qam"
ONE_SLOT_K = 8
REFERENCE_K8 = (8, 2)
SLOTS_MAX = 1.5
BER_RATIO = 1.10
SIGN_AGREEMENT = 0.99
TEST_PLAN = accuracy.TEST_PLAN
SECTION = "Adaptive K and M"
UNDERLINE = re.compile(r"^(=+|-+)$")
ROW = re.compile(r"^(?P<bin>[1-3])\s+(?P<db>[+-]?[\d.]+)\s+(?P<thresh>\d+)\s+(?P<k>\d+)\s+(?P<m>\d+)\s*$")
THRESH_MAX = (1 << adapt.THRESH_W) - 1


# ----------------------------------------------------------------------------
# Setting
# ----------------------------------------------------------------------------
def mode_row(path=TEST_PLAN):
    """``(k, m, snr_db)`` of the accuracy table's four-antenna 256-QAM row."""
    rows = [row for row in accuracy.settings(path, nrx=NRX) if row[0] == MODULATION]
    if len(rows) != 1:
        raise RuntimeError(f"expected one four-antenna {MODULATION} row in the accuracy table")
    _, k, m, snr_db, _ = rows[0]
    return k, m, snr_db


def plan_setting(path=TEST_PLAN):
    """The adaptive setting of the test plan, as a dict.

    Bin 0 takes the mode of the 256-QAM row, and bins 1 to 3 come from the
    table of the adaptive section, each with its threshold in the u23.6
    format of r~_pp.
    """
    lines = Path(path).read_text().splitlines()
    titles = [
        i
        for i in range(len(lines) - 1)
        if lines[i] and UNDERLINE.match(lines[i + 1]) and len(lines[i + 1]) == len(lines[i])
    ]
    start = next((i for i in titles if lines[i].endswith(SECTION)), None)
    if start is None:
        raise RuntimeError(f"no section '{SECTION}' in the test plan")
    end = next((i for i in titles if i > start), len(lines))
    rows = {}
    for line in lines[start + 2 : end]:
        match = ROW.match(line.strip())
        if match:
            rows[int(match["bin"])] = (int(match["thresh"]), int(match["k"]), int(match["m"]), float(match["db"]))
    if sorted(rows) != [1, 2, 3]:
        raise RuntimeError(f"the adaptive table must give bins 1 to 3, found {sorted(rows)}")
    k, m, snr_db = mode_row(path)
    return {
        "k": k,
        "m": m,
        "snr_db": snr_db,
        "db": [rows[b][3] for b in (1, 2, 3)],
        "thresh": [rows[b][0] for b in (1, 2, 3)],
        "bin_k": [rows[b][1] for b in (1, 2, 3)],
        "bin_m": [rows[b][2] for b in (1, 2, 3)],
    }


def threshold(n0_int, snr_db):
    """Threshold of a weakest-layer r~_pp^2 / N0 in dB, for an N0 register value.

    r~_pp is stored in y LSBs with six fractional bits and N0 is in y LSBs
    squared, so T = round(2^6 sqrt(N0) 10^(dB / 20)).
    """
    value = math.floor(64.0 * math.sqrt(n0_int) * 10.0 ** (snr_db / 20.0) + 0.5)
    return min(THRESH_MAX, int(value))


def layer_snr_db(metric, n0_int):
    """Weakest-layer r~_pp^2 / N0 in dB of a metric, to 0.01 dB."""
    return round(20.0 * math.log10(metric / (64.0 * math.sqrt(n0_int))), 2) + 0.0


def slots(k):
    return np.where(np.asarray(k) > ONE_SLOT_K, 2, 1)


# ----------------------------------------------------------------------------
# Per-tone K and M
# ----------------------------------------------------------------------------
def qr_entries(stim):
    bits = stim.scenario.mod_bits
    sigma, _, _ = fd.noise_terms(stim.n0_int)
    return fq.qr_entry(stim.h_int, NSS, [bits - 1] * NSS, sigma, nrx=NRX)


def tone_modes(metric, setting):
    """``(bins, k, m)`` per tone of a setting, with ADAPT set."""
    bins = adapt.tone_bin(metric, True, setting["thresh"])
    k, m = adapt.tone_km(bins, setting["k"], setting["m"], setting["bin_k"], setting["bin_m"])
    return bins, k, m


def bit_errors(hard, stim):
    """Hard-decision errors per vector."""
    width = 2 * stim.scenario.mod_bits
    return np.count_nonzero(hard[:, :NSS, :width] != stim.bits[:, :NSS, :width], axis=(1, 2))


def ber(hard, stim):
    return float(np.sum(bit_errors(hard, stim))) / (hard.shape[0] * NSS * 2 * stim.scenario.mod_bits)


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def measure(vectors=VECTORS, path=TEST_PLAN):
    """Figures of the plan's setting, fixed K 16 and fixed K 8, as a dict."""
    setting = plan_setting(path)
    stim = gen.generate(accuracy.scenario_name(MODULATION, setting["snr_db"], NRX), vectors)
    bits = stim.scenario.mod_bits
    width = 2 * bits
    entry = qr_entries(stim)
    metric = adapt.tone_metric(entry["rdiag"], NSS)
    bins, k, m = tone_modes(metric, setting)

    # setting, both models
    meta = fd.uniform_meta(
        vectors, NSS, setting["k"], setting["m"], stim.n0_int, llr_scale=accuracy.LLR_SCALE, clip=accuracy.CLIP
    )
    meta["k"], meta["m"] = k, m
    fixed = fd.detect(meta, entry, entry["qh"], stim.y_int, accuracy.LLR_W)
    floating = fr.kbest_detect(stim.h, stim.y, stim.n0, NSS, bits, k, m, float(accuracy.CLIP))

    # fixed K and M for comparison
    mode_float = fr.kbest_detect(stim.h, stim.y, stim.n0, NSS, bits, setting["k"], setting["m"], float(accuracy.CLIP))
    k8, m8 = REFERENCE_K8
    k8_float = fr.kbest_detect(stim.h, stim.y, stim.n0, NSS, bits, k8, m8, float(accuracy.CLIP))
    k8_meta = fd.uniform_meta(vectors, NSS, k8, m8, stim.n0_int, llr_scale=accuracy.LLR_SCALE, clip=accuracy.CLIP)
    k8_fixed = fd.detect(k8_meta, entry, entry["qh"], stim.y_int, accuracy.LLR_W)

    # float LLRs are in fixed-point LLR LSBs at LLR_SCALE 16
    float_llr = floating.llr[:, :NSS, :width]
    fixed_llr = fixed["llr"][:, :NSS, :width]
    strong = np.abs(float_llr) > accuracy.MARGIN_LSB
    agree = float(np.mean(np.sign(fixed_llr[strong]) == np.sign(float_llr[strong]))) if np.any(strong) else 0.0

    result = {
        "setting": setting,
        "vectors": vectors,
        "n0_int": stim.n0_int,
        "bin_share": [float(np.mean(bins == b)) for b in range(adapt.NBIN)],
        "slots": float(np.mean(slots(k))),
        "float_ber": ber(floating.hard, stim),
        "fixed_ber": ber(fixed["hard"], stim),
        "mode_float_ber": ber(mode_float.hard, stim),
        "mode_slots": float(np.mean(slots(np.full(vectors, setting["k"])))),
        "k8_float_ber": ber(k8_float.hard, stim),
        "k8_fixed_ber": ber(k8_fixed["hard"], stim),
        "k8_slots": float(np.mean(slots(np.full(vectors, k8)))),
        "sign_agreement": agree,
        "strong_bits": int(np.count_nonzero(strong)),
    }
    result["float_ratio"] = ratio(result["float_ber"], result["mode_float_ber"])
    result["fixed_ratio"] = ratio(result["fixed_ber"], result["float_ber"])
    result["k8_ratio"] = ratio(result["k8_float_ber"], result["mode_float_ber"])
    return result


def ratio(value, reference):
    return value / reference if reference else math.inf


def failures(result):
    """Unmet conditions, as text lines."""
    out = []
    if not result["slots"] <= SLOTS_MAX:
        out.append(f"mean slots {result['slots']:.4f} above {SLOTS_MAX}")
    if not result["float_ber"] <= BER_RATIO * result["mode_float_ber"]:
        reference = result["mode_float_ber"]
        out.append(f"float BER {result['float_ber']:.3e} above {BER_RATIO} x fixed K and M {reference:.3e}")
    if not result["fixed_ber"] <= BER_RATIO * result["float_ber"]:
        out.append(f"fixed BER {result['fixed_ber']:.3e} above {BER_RATIO} x float {result['float_ber']:.3e}")
    if not (result["strong_bits"] > 0 and result["sign_agreement"] >= SIGN_AGREEMENT):
        out.append(f"sign agreement {result['sign_agreement']:.4f} below {SIGN_AGREEMENT}")
    return out


def report(result):
    setting = result["setting"]
    n0_int = result["n0_int"]
    lines = [
        f"4x{NSS} {MODULATION} {setting['snr_db']:g} dB, {result['vectors']} vectors, N0 {n0_int}",
        f"  {'bin':>3} {'dB':>6} {'threshold':>9} {'K':>3} {'M':>2} {'share':>7}",
        f"  {0:3d} {'-':>6} {'-':>9} {setting['k']:3d} {setting['m']:2d} {result['bin_share'][0]:7.4f}",
    ]
    for b in (1, 2, 3):
        thresh = setting["thresh"][b - 1]
        lines.append(
            f"  {b:3d} {layer_snr_db(thresh, n0_int):6.2f} {thresh:9d} {setting['bin_k'][b - 1]:3d} "
            f"{setting['bin_m'][b - 1]:2d} {result['bin_share'][b]:7.4f}"
        )
    mode_name = f"fixed K {setting['k']} M {setting['m']}"
    k8_name = f"fixed K {REFERENCE_K8[0]} M {REFERENCE_K8[1]}"
    k8_fixed_ratio = ratio(result["k8_fixed_ber"], result["k8_float_ber"])
    lines += [
        f"  {'':18s} {'slots':>6} {'float BER':>10} {'ratio':>6} {'fixed BER':>10} {'fixed/float':>11}",
        f"  {'adaptive setting':18s} {result['slots']:6.4f} {result['float_ber']:10.3e} {result['float_ratio']:6.4f} "
        f"{result['fixed_ber']:10.3e} {result['fixed_ratio']:11.4f}",
        f"  {mode_name:18s} {result['mode_slots']:6.4f} {result['mode_float_ber']:10.3e} {1.0:6.4f}",
        f"  {k8_name:18s} {result['k8_slots']:6.4f} {result['k8_float_ber']:10.3e} {result['k8_ratio']:6.4f} "
        f"{result['k8_fixed_ber']:10.3e} {k8_fixed_ratio:11.4f}",
        f"  sign agreement {100 * result['sign_agreement']:.3f}% of {result['strong_bits']} bits above "
        f"{accuracy.MARGIN_LSB:g} LSBs",
    ]
    problems = failures(result)
    lines += [f"  FAIL: {text}" for text in problems] or ["  pass"]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vectors", type=int, default=VECTORS)
    args = parser.parse_args()
    start = time.time()
    result = measure(args.vectors)
    print(report(result))
    print(f"  ({time.time() - start:.0f} s)")
    return 0 if not failures(result) else 1


if __name__ == "__main__":
    sys.exit(main())
