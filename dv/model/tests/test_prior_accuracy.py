# ----------------------------------------------------------------------------
# test_prior_accuracy.py: accuracy with a priori input and the closed loop
# ----------------------------------------------------------------------------
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import loop_sweep  # noqa: E402
import prior_accuracy as pa  # noqa: E402
from dmd_model import loop  # noqa: E402

SETTINGS = pa.settings()


@pytest.fixture(scope="module")
def results():
    # the settings are measured side by side, one process each
    with ProcessPoolExecutor(max_workers=len(SETTINGS)) as pool:
        return dict(zip(SETTINGS, pool.map(pa._measure, [(*s, pa.VECTORS) for s in SETTINGS])))


@pytest.fixture(params=SETTINGS, ids=[f"4x4_{s[0]}_k{s[1]}_m{s[2]}" for s in SETTINGS])
def measured(request, results):
    return results[request.param]


def test_a_posteriori_ber_within_ratio(measured):
    row = pa.at_ber_point(measured)
    assert row["fixed_ber"] <= pa.BER_RATIO * row["float_ber"]


@pytest.mark.parametrize("mode", ["post", "ext"])
def test_llr_signs_agree(measured, mode):
    row = pa.at_ber_point(measured)
    assert row[f"strong_{mode}"] > 0
    assert row[f"sign_{mode}"] >= pa.SIGN_AGREEMENT


def test_extrinsic_information_close_to_float(measured):
    assert [row["information"] for row in measured["rows"]] == list(pa.INFORMATION)
    for row in measured["rows"]:
        assert abs(row["fixed_information"] - row["float_information"]) <= pa.INFORMATION_TOLERANCE


# Known issue: with the list formed without priors the extrinsic information
# of both the fixed-point and the floating-point model falls from I_A 0.75 to
# 0.95, so this target of the plan is missed. Strict, so a pass fails the run.
@pytest.mark.xfail(strict=True, reason="extrinsic information falls at I_A 0.95 (README, Known Issues)")
def test_extrinsic_information_does_not_decrease(measured):
    values = [row["fixed_information"] for row in measured["rows"]]
    assert all(later >= earlier for earlier, later in zip(values, values[1:])), values


def test_closed_loop_second_pass_decodes_better():
    k, m, snr_db, codewords = loop_sweep.plan_setting()
    assert (k, m) == (loop.K_BEST, loop.M_ZF)
    result = loop.run(codewords, snr_db)
    first, second = result.ber
    assert first > 0
    assert second < first
