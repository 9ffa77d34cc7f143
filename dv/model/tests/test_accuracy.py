# ----------------------------------------------------------------------------
# test_accuracy.py: fixed-point accuracy against the floating-point K-best
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import accuracy  # noqa: E402

SETTINGS = accuracy.table()


@pytest.mark.parametrize(
    "nrx,modulation,k,m,snr_db,plan_ber", SETTINGS, ids=[f"{s[0]}x4_{s[1]}_k{s[2]}_m{s[3]}" for s in SETTINGS]
)
def test_fixed_point_accuracy(nrx, modulation, k, m, snr_db, plan_ber):
    result = accuracy.measure(modulation, k, m, snr_db, nrx=nrx)
    assert result["float_ber"] == pytest.approx(plan_ber, rel=0.25)
    assert result["fixed_ber"] <= accuracy.BER_RATIO * result["float_ber"]
    assert result["sign_agreement"] >= accuracy.SIGN_AGREEMENT
