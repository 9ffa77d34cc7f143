# ----------------------------------------------------------------------------
# adapt.py: per-tone bin, K and M from the R diagonal
# ----------------------------------------------------------------------------
"""Bin decision of the QR unit's output stage.

The metric of a tone is the smallest stored r~_pp (u23.6, the entry's
``rdiag``) over its active positions, which are the last NSS positions. Bin
b of 1 to 3 is reached when the metric is at or above its threshold T_b, and
the tone takes the highest bin reached, or bin 0 (the mode's own K and M)
when none is reached or ADAPT is clear.

A vector that reads its entry takes two slots when its tone's K is above
``SLOT_K`` and one otherwise.
"""

import math
from dataclasses import dataclass

import numpy as np

NBIN = 4
THRESH_W = 23
THRESH_MASK = (1 << THRESH_W) - 1
R_FRAC = 6
SLOT_K = 8

# BINS register: K_b at [10 (b - 1) + 4 : 10 (b - 1)], M_b above it
BIN_STRIDE = 10
BIN_K_W = 5
BIN_M_W = 4


def tone_metric(rdiag, nss):
    """Smallest r~_pp over the active positions, ``rdiag`` ``(n, P)``."""
    rdiag = np.asarray(rdiag, dtype=np.int64)
    n, nss_max = rdiag.shape
    nss = np.broadcast_to(np.asarray(nss, dtype=np.int64), (n,))
    active = np.arange(nss_max)[None, :] >= (nss_max - nss)[:, None]
    return np.where(active, rdiag, THRESH_MASK).min(axis=1)


def tone_bin(metric, adapt, thresh):
    """Bin of each tone: ``thresh`` lists T_1 to T_3."""
    metric = np.asarray(metric, dtype=np.int64)
    bins = np.zeros(metric.shape, dtype=np.int64)
    if not adapt:
        return bins
    for b, t in enumerate(thresh, start=1):
        bins = np.where(metric >= int(t), b, bins)
    return bins


def tone_km(bins, k, m, bin_k, bin_m):
    """K and M of each tone from its bin: bin 0 takes the mode's."""
    table_k = np.asarray([k] + list(bin_k), dtype=np.int64)
    table_m = np.asarray([m] + list(bin_m), dtype=np.int64)
    bins = np.asarray(bins, dtype=np.int64)
    return table_k[bins], table_m[bins]


def threshold_of_snr(n0, snr_db):
    """Smallest threshold whose r~_pp gives a layer SNR of ``snr_db`` or more.

    r~_pp is half the distance between neighbouring levels in y LSB with
    ``R_FRAC`` fractional bits, and ``n0`` is N0 in y LSB squared, so the
    layer's SNR per half step is (r~_pp / 2^R_FRAC)^2 / N0.
    """
    target = float(n0) * 10.0 ** (float(snr_db) / 10.0)
    value = math.isqrt(int(math.ceil(target * (1 << (2 * R_FRAC)))))
    while value * value < target * (1 << (2 * R_FRAC)):
        value += 1
    return min(value, THRESH_MASK)


def tone_slots(k):
    """Slots of a vector that reads an entry of tone K ``k``."""
    return np.where(np.asarray(k, dtype=np.int64) > SLOT_K, 2, 1)


# ----------------------------------------------------------------------------
# Adaptive setting of a context
# ----------------------------------------------------------------------------
def bins_value(bin_k, bin_m):
    """BINS register of K_1..K_3 and M_1..M_3."""
    value = 0
    for b in range(NBIN - 1):
        value |= (int(bin_k[b]) & ((1 << BIN_K_W) - 1)) << (BIN_STRIDE * b)
        value |= (int(bin_m[b]) & ((1 << BIN_M_W) - 1)) << (BIN_STRIDE * b + BIN_K_W)
    return value


def bins_fields(value):
    """``(bin_k, bin_m)`` of a BINS register value."""
    bin_k = tuple(value >> (BIN_STRIDE * b) & ((1 << BIN_K_W) - 1) for b in range(NBIN - 1))
    bin_m = tuple(value >> (BIN_STRIDE * b + BIN_K_W) & ((1 << BIN_M_W) - 1) for b in range(NBIN - 1))
    return bin_k, bin_m


@dataclass(frozen=True)
class Adapt:
    """ADAPT, T_1 to T_3 and (K_b, M_b) of bins 1 to 3."""

    on: int = 0
    thresh: tuple = (0, 0, 0)
    bin_k: tuple = (0, 0, 0)
    bin_m: tuple = (0, 0, 0)

    def valid(self, nss, k_max):
        """Commit check of the bins: unchecked while ADAPT is clear."""
        if not self.on:
            return True
        return all(1 <= k <= k_max for k in self.bin_k) and all(m <= 2 * nss for m in self.bin_m)

    def tone_modes(self, rdiag, nss, k, m):
        """``{"metric", "bin", "k", "m"}`` arrays of tones with ``rdiag`` ``(n, P)``."""
        metric = tone_metric(rdiag, nss)
        bins = tone_bin(metric, self.on, self.thresh)
        tone_k, tone_m = tone_km(bins, k, m, self.bin_k, self.bin_m)
        return {"metric": metric, "bin": bins, "k": tone_k, "m": tone_m}
