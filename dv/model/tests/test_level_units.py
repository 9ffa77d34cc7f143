# ----------------------------------------------------------------------------
# test_level_units.py: level units of the QR output stage
# ----------------------------------------------------------------------------
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import adapt  # noqa: E402
from dmd_model import fixed_qrd as fq  # noqa: E402

RD_MAX = (1 << 23) - 1
WORD_MIN = -(1 << 28)
WORD_MAX = (1 << 28) - 1


def rounded(word, step):
    """R x D / 2^20 rounded half up, in exact arithmetic."""
    value = Fraction(word * step, 1 << 20) + Fraction(1, 2)
    return value.numerator // value.denominator


# ----------------------------------------------------------------------------
# Rounding and saturation
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("step", fq.STEP + (1 << 16,))
def test_level_rounds_half_up(step):
    rng = np.random.default_rng(step)
    words = list(rng.integers(WORD_MIN, WORD_MAX + 1, size=2000))
    words += [0, 1, -1, WORD_MIN, WORD_MAX, 1 << 19, -(1 << 19), 3 << 19, -(3 << 19)]
    got = fq.level(np.asarray(words, dtype=np.int64), step)
    assert [int(v) for v in got] == [rounded(int(w), step) for w in words]


def test_level_on_boundary():
    # QPSK's step is odd, so 2^19 + k 2^20 is exactly half an LSB above a level
    step = fq.STEP[0]
    for k in (-3, -1, 0, 1, 3):
        word = (1 << 19) + k * (1 << 20)
        assert (word * step) % (1 << 20) == 1 << 19
        assert int(fq.level(word, step)) == (step + 1) // 2 + k * step


def test_rdiag_saturates():
    step = fq.STEP[0]
    words = np.asarray([WORD_MIN, -(1 << 19), -12, -11, 0, WORD_MAX], dtype=np.int64)
    levels = fq.level(words, step)
    assert list(levels[:3] < 0) == [True, True, True]
    assert int(levels[3]) == 0 and int(levels[5]) > RD_MAX
    assert [int(v) for v in fq.rdiag_of(words, step)] == [0, 0, 0, 0, 0, RD_MAX]
    for value in (RD_MAX - 1, RD_MAX, RD_MAX + 1):
        word = -(-(value * (1 << 20) - (1 << 19)) // step)
        assert int(fq.level(word, step)) == value
        assert int(fq.level(word - 1, step)) == value - 1
        assert int(fq.rdiag_of(word, step)) == min(value, RD_MAX)


# ----------------------------------------------------------------------------
# Diagonal words of the array
# ----------------------------------------------------------------------------
def test_diag_gives_entry():
    rng = np.random.default_rng(7)
    n = 500
    h = rng.integers(-(1 << 15), 1 << 15, size=(n, 8, 4, 2))
    nss = rng.integers(1, 5, size=n)
    nrx = rng.integers(1, 9, size=n)
    mods = rng.integers(0, 6, size=(n, 4))
    sigma = rng.integers(64, 1 << 20, size=n)
    diag, step = fq.qr_diag(h, nss, mods, sigma, nrx=nrx)
    entry = fq.qr_entry(h, nss, mods, sigma, nrx=nrx)
    assert np.array_equal(fq.rdiag_of(diag, step), entry["rdiag"])


def test_array_never_saturates():
    # Full scale on eight antennas at the largest SIGMA, QPSK, stays below
    # 2^23 - 1, and the diagonal is never negative, so only forced words at the
    # output stage reach those branches
    h = np.full((2, 8, 4, 2), -(1 << 15), dtype=np.int64)
    h[1] = (1 << 15) - 1
    diag, step = fq.qr_diag(h, 4, [0] * 4, (1 << 20) - 1, nrx=8)
    levels = fq.level(diag, step)
    assert np.all(diag > 0) and np.all(levels < RD_MAX)


def test_saturated_metric_reaches_top_threshold():
    rdiag = np.asarray([[RD_MAX, RD_MAX], [RD_MAX - 1, RD_MAX], [0, RD_MAX]], dtype=np.int64)
    metric = adapt.tone_metric(rdiag, 2)
    bins = adapt.tone_bin(metric, 1, (0, 1, RD_MAX))
    assert list(metric) == [RD_MAX, RD_MAX - 1, 0]
    assert list(bins) == [3, 2, 1]
