# ----------------------------------------------------------------------------
# test_zf_rule.py: zero-forcing flip rule and sorted child lists
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import constellation as cst  # noqa: E402
from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import make_case  # noqa: E402
from dmd_model import top  # noqa: E402

PED_MAX = (1 << 18) - 1
SWEEP_PER_MODULATION = 40000


# ----------------------------------------------------------------------------
# Smallest-increment search over every level
# ----------------------------------------------------------------------------
def search_penalties(c, r, bits, a0, ped_shift):
    """Penalties by a search of every level whose label bit differs."""
    c, r, bits, a0, ped_shift = np.broadcast_arrays(
        *(np.asarray(v, dtype=np.int64) for v in (c, r, bits, a0, ped_shift))
    )
    grid = np.arange(-63, 64, 2, dtype=np.int64)
    top_level = ((np.int64(1) << bits) - 1)[..., None]
    inside = np.abs(grid) <= top_level
    e = c[..., None] - r[..., None] * grid
    m = np.minimum(np.abs(e) >> (ped_shift[..., None] >> 1), (1 << 16) - 1)
    inc = np.minimum(PED_MAX, (m * m) >> (12 + (ped_shift[..., None] & 1)))
    inc0 = fd.increment(c, r, a0, ped_shift)
    label = cst.gray_label(np.clip(grid, -top_level, top_level), bits[..., None])
    label0 = cst.gray_label(a0, bits)
    out = np.zeros(a0.shape + (fd.BITS_MAX,), dtype=np.int64)
    for j in range(fd.BITS_MAX):
        shift = np.maximum(bits - 1 - j, 0)
        differ = ((label >> shift[..., None]) & 1) != ((label0 >> shift) & 1)[..., None]
        best = np.min(np.where(differ & inside, inc, fd.NONE), axis=-1)
        out[..., j] = np.where(j < bits, best - inc0, 0)
    return out


def sweep(bits, count, rng):
    """Father terms over the levels, on boundaries, at zero and past the edge."""
    top_level = (1 << bits) - 1
    r = rng.integers(1, 1 << 16, count)
    r[: count // 8] = rng.integers(1, 64, count // 8)
    level = rng.integers(-top_level - 3, top_level + 4, count)
    offset = rng.integers(-r, r + 1)
    c = r * level + offset
    kind = rng.integers(0, 8, count)
    # exact multiples of r: level centres and decision boundaries
    c = np.where(kind == 0, r * level, c)
    c = np.where(kind == 1, r * (level | 1) + r, c)
    c = np.where(kind == 2, 0, c)
    # far past the outer level, up to the s26 limit
    far = rng.integers(top_level, 1 << 25, count)
    c = np.where(kind == 3, np.sign(level + 0.5).astype(np.int64) * far, c)
    c = np.clip(c, -(1 << 25), (1 << 25) - 1)
    shift = rng.integers(0, 28, count)
    return c, r, shift


# ----------------------------------------------------------------------------
# Flip rule
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("bits", range(1, 7))
def test_flip_rule_equals_search(bits):
    rng = np.random.default_rng(600 + bits)
    c, r, shift = sweep(bits, SWEEP_PER_MODULATION, rng)
    width = np.full(c.shape, bits)
    a0, _ = fd.exact_slice(c, r, width)
    rule = fd.zf_penalties(c, r, width, a0, shift)
    search = search_penalties(c, r, width, a0, shift)
    assert np.array_equal(rule, search)

    # the sweep must reach clamped outer levels, exact ties and unsaturated sign flips
    top_level = (1 << bits) - 1
    assert np.any((np.abs(a0) == top_level) & (np.abs(c) > r * top_level))
    assert np.any(c == r * a0)
    assert np.any(c == 0)
    assert np.any((np.abs(a0) == top_level) & (rule[:, 0] > 0) & (rule[:, 0] < PED_MAX))


@pytest.mark.parametrize("bits", range(1, 7))
def test_flip_level_is_nearest_by_index(bits):
    levels = cst.levels(bits)
    labels = cst.gray_label(levels, bits)
    r = 100
    for index, a0 in enumerate(levels):
        for side, c in (("below", r * int(a0) - 1), ("above", r * int(a0) + 1)):
            for j in range(bits):
                q = bits - 1 - j
                differ = [i for i, lab in enumerate(labels) if ((lab ^ labels[index]) >> q) & 1]
                distance = min(abs(i - index) for i in differ)
                nearest = [i for i in differ if abs(i - index) == distance]
                # runs of equal bit j have even length, so no tie in index arises
                assert len(nearest) == 1
                got = fd.flip_level(np.array(c), np.array(r), np.array(a0), np.array(bits), j)
                assert int(got) == int(levels[nearest[0]]), (a0, side, j)
            flipped = fd.flip_level(np.array(c), np.array(r), np.array(a0), np.array(bits), 0)
            assert int(flipped) == (-1 if a0 > 0 else 1)


def test_flip_rule_on_every_case(monkeypatch):
    cases = make_case.load_cases()
    calls = {"axes": 0, "zf_records": 0}

    def checked(c, r, bits, a0, ped_shift):
        rule = fd_rule(c, r, bits, a0, ped_shift)
        assert np.array_equal(rule, search_penalties(c, r, bits, a0, ped_shift))
        calls["axes"] += int(np.size(a0))
        return rule

    def run_all(penalties):
        monkeypatch.setattr(fd, "zf_penalties", penalties)
        out = {}
        for name, scenario in cases.SCENARIOS.items():
            case = scenario(name)
            records = []
            for apb, chan, vec, prior in make_case.case_phases(case):
                records += top.run(apb, chan, vec, case.build, prior)[0]
            out[name] = records
        return out

    fd_rule = fd.zf_penalties
    with_rule = run_all(checked)
    with_search = run_all(search_penalties)
    assert calls["axes"] > 10000
    for name, records in with_rule.items():
        other = with_search[name]
        assert len(records) == len(other)
        for mine, theirs in zip(records, other):
            assert mine.status == theirs.status
            if mine.status != top.OK:
                continue
            if mine.mode.m:
                calls["zf_records"] += 1
            assert np.array_equal(mine.llr, theirs.llr), name
            assert np.array_equal(mine.hard, theirs.hard), name
            assert (mine.saturated, mine.clipped) == (theirs.saturated, theirs.clipped), name
    assert calls["zf_records"] > 1000


# ----------------------------------------------------------------------------
# Sorted child lists
# ----------------------------------------------------------------------------
def test_sorted_check_refuses_unsorted_list():
    fd.check_sorted(np.array([[[3, 3, 7, PED_MAX + 1]]]))
    with pytest.raises(fd.OrderError):
        fd.check_sorted(np.array([[[3, 9, 7, 12]]]))
    with pytest.raises(fd.OrderError):
        fd.check_sorted(np.array([[[0, 1], [5, 4]]]))
    with pytest.raises(fd.OrderError):
        fd.check_sorted(np.array([[[PED_MAX + 1, 2]]]))


def test_kbest_layer_refuses_unsorted_children(monkeypatch):
    n, width = 4, 4
    c = np.zeros((n, 1, 2), dtype=np.int64)
    c[:, 0, 0] = [0, 150, -700, 333]
    surv = fd.root(c, width)
    args = (np.full(n, 100), np.full(n, 3), np.full(n, width), np.full(n, 0))
    fd.kbest_layer(surv, 0, 0, *args)

    def swapped(term, r, bits, count):
        level, ok = fd_children(term, r, bits, count)
        return level[..., ::-1].copy(), ok[..., ::-1].copy()

    fd_children = fd.children
    monkeypatch.setattr(fd, "children", swapped)
    with pytest.raises(fd.OrderError):
        fd.kbest_layer(surv, 0, 0, *args)
