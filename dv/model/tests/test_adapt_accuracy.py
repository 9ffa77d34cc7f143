# ----------------------------------------------------------------------------
# test_adapt_accuracy.py: accuracy of the adaptive K and M setting
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import adapt_accuracy as aa  # noqa: E402
from dmd_model import floatref as fr  # noqa: E402
from dmd_model import gen  # noqa: E402

PLAN_N0 = 42142


@pytest.fixture(scope="module")
def result():
    return aa.measure()


# ----------------------------------------------------------------------------
# Setting of the test plan
# ----------------------------------------------------------------------------
def test_plan_thresholds_follow_the_host_rule():
    setting = aa.plan_setting()
    n0_int = int(gen.quantize_n0(gen.n0_of_snr(setting["snr_db"])))
    assert n0_int == PLAN_N0
    assert setting["thresh"] == [aa.threshold(n0_int, db) for db in setting["db"]]
    assert all(1 <= k <= 16 and 0 <= m <= 2 * aa.NSS for k, m in zip(setting["bin_k"], setting["bin_m"]))


# ----------------------------------------------------------------------------
# Floating-point K and M per vector
# ----------------------------------------------------------------------------
def test_per_vector_k_and_m_equal_runs_of_one_k_and_m():
    stim = gen.generate("iid_16qam_4ss_14db", 600)
    rng = np.random.default_rng(gen.seed_of("adapt_per_vector_km"))
    k = rng.choice([1, 2, 4, 8, 16], size=600)
    m = rng.integers(0, 2 * aa.NSS + 1, size=600)
    priors = rng.normal(0.0, 3.0, size=(600, fr.NSS_MAX, fr.BITS_MAX))
    mixed = fr.kbest_detect(stim.h, stim.y, stim.n0, aa.NSS, 2, k, m, 64.0, priors=priors)
    groups = 0
    for pair in set(zip(k.tolist(), m.tolist())):
        rows = (k == pair[0]) & (m == pair[1])
        alone = fr.kbest_detect(stim.h, stim.y, stim.n0, aa.NSS, 2, pair[0], pair[1], 64.0, priors=priors)
        for name in ("llr", "extrinsic", "hard", "levels"):
            assert np.array_equal(getattr(mixed, name)[rows], getattr(alone, name)[rows]), (pair, name)
        groups += 1
    assert groups > 20


# ----------------------------------------------------------------------------
# Accuracy
# ----------------------------------------------------------------------------
def test_every_bin_is_used(result, capsys):
    with capsys.disabled():
        print("\n" + aa.report(result))
    assert all(share > 0 for share in result["bin_share"])


def test_mean_slots_within_limit(result):
    assert result["slots"] <= aa.SLOTS_MAX


def test_float_ber_within_ratio_of_fixed_k_and_m(result):
    assert result["float_ber"] <= aa.BER_RATIO * result["mode_float_ber"]


def test_fixed_point_ber_within_ratio_of_float(result):
    assert result["fixed_ber"] <= aa.BER_RATIO * result["float_ber"]


def test_llr_signs_agree(result):
    assert result["strong_bits"] > 0
    assert result["sign_agreement"] >= aa.SIGN_AGREEMENT
