# ----------------------------------------------------------------------------
# test_mix_soak.py: what the mixed soak's stimulus reaches
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import make_case, top  # noqa: E402

CASES = make_case.load_cases()
NAME = "reduced_mix_soak_seed_iris"


def run_soak(name, monkeypatch):
    """Records and model of a soak, with every stored tone's metric and thresholds and every refusal."""
    seen = {"metrics": [], "refusals": []}
    tone_modes = top.Mode.tone_modes
    fail_write = top.Model._fail_write

    def spy_tone_modes(mode, rdiag):
        out = tone_modes(mode, rdiag)
        if mode.adapt.on:
            seen["metrics"].append((out["metric"], mode.adapt.thresh))
        return out

    def spy_fail_write(model, ctx, gen, bit, counter):
        seen["refusals"].append(bit)
        return fail_write(model, ctx, gen, bit, counter)

    monkeypatch.setattr(top.Mode, "tone_modes", spy_tone_modes)
    monkeypatch.setattr(top.Model, "_fail_write", spy_fail_write)
    case = CASES.SCENARIOS[name](name)
    (apb, chan, vec, prior), = make_case.case_phases(case)
    records, _, model = top.run(apb, chan, vec, case.build, prior)
    return case, records, model, seen


def test_every_beat_is_taken_or_dropped(monkeypatch):
    case, _, model, _ = run_soak(NAME, monkeypatch)
    beats = sum(1 for op in case.prior if op[0] == "T")
    taken = sum(1 for kind, _ in model.pairing if kind in ("T", "M"))
    dropped = sum(drops for _, drops in model.pairing)
    assert taken + dropped == beats
    assert not model.prior_fifo and not model.refused


def test_prior_records_come_from_pairing_alone(monkeypatch):
    # every PRIOR record is a refusal, the consumption of a refused or
    # suspect beat or an expiry without a beat, and none is left to a prior
    # wait by timing
    _, records, model, _ = run_soak(NAME, monkeypatch)
    kinds = [kind for kind, _ in model.pairing]
    assert len(kinds) == len(records)
    for record, kind in zip(records, kinds):
        assert (record.status == top.PRIOR) == (kind in ("K", "M", "N"))
    assert kinds.count("K") >= 2 and kinds.count("M") >= 2
    assert sum(drops for _, drops in model.pairing) >= 2


def test_bins_priors_and_errors_mix(monkeypatch):
    _, records, _, seen = run_soak(NAME, monkeypatch)
    ok = [r for r in records if r.status == top.OK]
    assert {r.bin for r in ok} == {0, 1, 2, 3}
    assert sum(r.prior is not None for r in ok) >= 100
    assert any(r.prior is not None and r.bin for r in ok)
    assert any(r.prior is not None and r.tone_mode[1] > 8 for r in ok) or max(r.tone_mode[1] for r in ok) <= 8
    assert {top.NOCHAN, top.STALE, top.RANGE, top.PRIOR} <= {r.status for r in records}
    assert top.ST_MODE in seen["refusals"]


def test_thresholds_sit_on_tone_metrics(monkeypatch):
    _, _, _, seen = run_soak(NAME, monkeypatch)
    on_metric = sum(int(np.sum(np.isin(metrics, thresh))) for metrics, thresh in seen["metrics"])
    unordered = sum(1 for _, thresh in seen["metrics"] if list(thresh) != sorted(thresh))
    assert on_metric >= 1
    assert unordered >= 1
