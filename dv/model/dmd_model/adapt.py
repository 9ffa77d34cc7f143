# ----------------------------------------------------------------------------
# adapt.py: per-tone bin, K and M from the R diagonal
# ----------------------------------------------------------------------------
"""Bin decision of the QR unit's output stage.

The metric of a tone is the smallest stored r~_pp (u23.6, the entry's
``rdiag``) over its active positions, which are the last NSS positions. Bin
b of 1 to 3 is reached when the metric is at or above its threshold T_b, and
the tone takes the highest bin reached, or bin 0 (the mode's own K and M)
when none is reached or ADAPT is clear.
"""

import numpy as np

NBIN = 4
THRESH_W = 23


def tone_metric(rdiag, nss):
    """Smallest r~_pp over the active positions, ``rdiag`` ``(n, P)``."""
    rdiag = np.asarray(rdiag, dtype=np.int64)
    n, nss_max = rdiag.shape
    nss = np.broadcast_to(np.asarray(nss, dtype=np.int64), (n,))
    active = np.arange(nss_max)[None, :] >= (nss_max - nss)[:, None]
    return np.where(active, rdiag, (1 << THRESH_W) - 1).min(axis=1)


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
