# ----------------------------------------------------------------------------
# test_adapt.py: per-tone adaptive K and M of the model
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import adapt as ad  # noqa: E402
from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import fixed_qrd as fq  # noqa: E402
from dmd_model import make_case, top  # noqa: E402

CASES = make_case.load_cases()
QPSK, QAM16, QAM64 = 0, 1, 2
MASK32 = 0xFFFFFFFF
BIN_FIELD = 66


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def adapt_addr(ctx, offset):
    return 0x200 + 0x40 * ctx + offset


def ctx_addr(ctx, offset):
    return 0x100 + 0x40 * ctx + offset


def bins_word(bin_k, bin_m):
    """BINS from the field table: K1 [4:0], M1 [8:5], K2 [14:10], M2 [18:15], K3 [24:20], M3 [28:25]."""
    lows = ((0, 5), (10, 15), (20, 25))
    return sum(k << kl | m << ml for (kl, ml), k, m in zip(lows, bin_k, bin_m))


def metrics_of(rdiag, nss):
    """Smallest r~_pp over the last NSS positions, one tone at a time."""
    out = []
    for row in np.asarray(rdiag):
        out.append(min(int(row[p]) for p in range(len(row) - nss, len(row))))
    return out


def bin_of(metric, on, thresh):
    """Highest b whose threshold the metric reaches, written as a search from bin 3 down."""
    if not on:
        return 0
    for b in (3, 2, 1):
        if metric >= thresh[b - 1]:
            return b
    return 0


def link_rdiag(case, link):
    """r~ diagonal of every tone of a link, from the QR model alone."""
    h = np.zeros((link.length, case.build.nrx_max, case.build.nss_max, 2), dtype=np.int64)
    h[:, : link.h_int.shape[1], : link.h_int.shape[2]] = link.h_int
    sigma = fd.noise_terms(link.n0_int)[0]
    return fq.qr_entry(h, link.nss, link.mods, sigma, nrx=link.nrx)["rdiag"]


def adaptive_case(name, nss, mods, k, m, snr_db, length, count, setting=None, thresholds=None, build=top.DEFAULT,
                  ctx=1, base=40, tones=None):
    """One context with an adaptive setting, a write of ``length`` tones and ``count`` vectors.

    The channel and the vectors depend on ``name`` alone, so cases of one
    name differ only in their registers. ``thresholds`` maps the link's
    metrics to T_1..T_3 when the setting needs them. ``setting`` is
    ``(on, thresh, bin_k, bin_m)`` with ``thresh`` None to take them from
    ``thresholds``.
    """
    case = CASES.Case(name, build)
    link = CASES.Link(case, nss, mods, snr_db, length)
    metrics = metrics_of(link_rdiag(case, link), link.nss)
    case.program(ctx, link, k=k, m=m, base=base)
    if setting is not None:
        on, thresh, bin_k, bin_m = setting
        if thresh is None:
            thresh = thresholds(metrics)
        case.write(adapt_addr(ctx, 0x04), thresh[0])
        case.write(adapt_addr(ctx, 0x08), thresh[1])
        case.write(adapt_addr(ctx, 0x0C), thresh[2])
        case.write(adapt_addr(ctx, 0x10), bins_word(bin_k, bin_m))
        case.write(adapt_addr(ctx, 0x00), on)
    case.arm(ctx, 0)
    case.apb_post("configured")
    case.chan_wait("configured")
    case.chan_write(ctx, 0, link)
    case.vec_wait("configured")
    if tones is None:
        tones = np.concatenate([np.arange(length), case.rng.integers(0, length, max(0, count - length))])
    if len(tones):
        case.vectors(ctx, 0, link, len(tones), last=50, tones=np.asarray(tones, dtype=np.int64))
    return case, link, metrics


def run(case):
    return top.run_checked(case.apb, case.chan, case.vec, case.build, orders=1, prior=case.prior)


def tuser_bin(record, build):
    tuser, _, _ = top.record_words(record, build)
    return tuser >> BIN_FIELD


def sorted_metrics(metrics):
    return sorted(set(metrics))


# ----------------------------------------------------------------------------
# Bin rule
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("b", [1, 2, 3])
def test_bin_rule_at_each_threshold_edge(b):
    # only bin b is reachable: the other thresholds sit at the top of the range
    thresh = [ad.THRESH_MASK] * 3
    thresh[b - 1] = 1000
    metric = np.array([999, 1000, 1001, 0, ad.THRESH_MASK - 1])
    assert list(ad.tone_bin(metric, 1, thresh)) == [0, b, b, 0, b]
    assert list(ad.tone_bin(np.array([ad.THRESH_MASK]), 1, thresh)) == [3]


def test_bin_rule_takes_the_highest_bin_reached():
    thresh = [100, 200, 300]
    assert list(ad.tone_bin(np.array([99, 100, 199, 200, 299, 300]), 1, thresh)) == [0, 1, 1, 2, 2, 3]
    assert list(ad.tone_bin(np.array([0, 5]), 1, [0, 0, 0])) == [3, 3]


@pytest.mark.parametrize(
    "thresh,expected",
    [
        # metrics 50, 150, 250, 350
        ((300, 200, 100), [0, 3, 3, 3]),
        ((100, 300, 200), [0, 1, 3, 3]),
        ((200, 100, 300), [0, 2, 2, 3]),
        ((100, 100, 400), [0, 2, 2, 2]),
    ],
)
def test_unordered_thresholds(thresh, expected):
    assert list(ad.tone_bin(np.array([50, 150, 250, 350]), 1, thresh)) == expected


def test_adapt_clear_gives_bin_zero():
    assert list(ad.tone_bin(np.array([0, 10, ad.THRESH_MASK]), 0, [0, 0, 0])) == [0, 0, 0]


def test_metric_takes_the_active_positions_only():
    rdiag = np.array([[5, 900, 300, 700], [5, 900, 300, 700], [5, 900, 300, 700], [800, 1, 2, 600]])
    assert list(ad.tone_metric(rdiag, [1, 2, 4, 1])) == [700, 300, 5, 600]
    assert list(ad.tone_metric(rdiag, [1, 2, 4, 1])) == [metrics_of(rdiag[i : i + 1], n)[0] for i, n in
                                                         enumerate([1, 2, 4, 1])]


def test_tone_k_and_m_and_slots():
    k, m = ad.tone_km(np.array([0, 1, 2, 3]), 16, 2, (12, 8, 1), (1, 0, 4))
    assert list(k) == [16, 12, 8, 1] and list(m) == [2, 1, 0, 4]
    assert list(ad.tone_slots([1, 8, 9, 16])) == [1, 1, 2, 2]


# ----------------------------------------------------------------------------
# Bins of stored tones and their records
# ----------------------------------------------------------------------------
def edge_thresholds(metrics):
    """T_1 one LSB above the lowest metric, T_2 at the median, T_3 at the highest."""
    values = sorted_metrics(metrics)
    return (values[0] + 1, values[len(values) // 2], values[-1])


@pytest.mark.parametrize(
    "thresholds",
    [
        edge_thresholds,
        # unordered: T_1 > T_2 > T_3 and T_2 < T_1 < T_3
        lambda values: (sorted_metrics(values)[-2], sorted_metrics(values)[10], sorted_metrics(values)[3] + 1),
        lambda values: (sorted_metrics(values)[12], sorted_metrics(values)[4] + 1, sorted_metrics(values)[-1]),
    ],
    ids=["ordered", "descending", "mixed"],
)
def test_records_carry_the_bin_of_their_tone(thresholds):
    setting = (1, None, (12, 8, 4), (1, 2, 3))
    case, link, metrics = adaptive_case("adapt_edges", 3, [QAM16, QPSK, QAM64], 16, 2, 24.0, 24, 60, setting,
                                        thresholds)
    thresh = thresholds(metrics)
    # every threshold sits exactly on a metric or one LSB above one
    for t in thresh:
        assert t in metrics or t - 1 in metrics
    records, reads, model = run(case)
    expected = [bin_of(metrics[r.tone], 1, thresh) for r in records]
    assert len(set(expected)) >= 2
    assert [r.bin for r in records] == expected
    assert [tuser_bin(r, case.build) for r in records] == expected
    for r in records:
        k, m = ((16, 2), (12, 1), (8, 2), (4, 3))[r.bin]
        assert r.tone_mode == (r.bin, k, m)
        assert model.stored_tone_mode(1, r.tone) == r.tone_mode
    # the prediction for case scripts agrees with the store
    predicted = top.channel_tone_modes(case.build, link.h_int, link.nss, link.mods, link.n0_int, 16, 2,
                                       ad.Adapt(1, thresh, (12, 8, 4), (1, 2, 3)))
    assert list(predicted["metric"]) == metrics
    assert list(predicted["bin"]) == [bin_of(value, 1, thresh) for value in metrics]


def test_adapt_clear_keeps_the_records_of_a_plain_mode():
    # ADAPT clear with thresholds every tone reaches and bins that are invalid
    setting = (0, (0, 0, 0), (0, 17, 31), (15, 15, 15))
    plain, _, _ = adaptive_case("adapt_clear", 2, [QAM64, QAM16], 6, 2, 26.0, 16, 80)
    cleared, _, _ = adaptive_case("adapt_clear", 2, [QAM64, QAM16], 6, 2, 26.0, 16, 80, setting)
    plain_records, _, _ = run(plain)
    records, _, model = run(cleared)
    assert all(r.status == top.OK for r in records)
    assert [r.bin for r in records] == [0] * len(records)
    assert [top.record_words(r, cleared.build) for r in records] == [
        top.record_words(r, plain.build) for r in plain_records
    ]
    for r in records:
        assert top.record_words(r, cleared.build)[0] >> BIN_FIELD == 0
    assert model.apb_read(adapt_addr(1, 0x28)) == (len(records), False)
    for b in (1, 2, 3):
        assert model.apb_read(adapt_addr(1, 0x28 + 4 * b)) == (0, False)


def test_record_user_width():
    assert top.DEFAULT.rec_user_w == 68 and top.REDUCED.rec_user_w == 68


# ----------------------------------------------------------------------------
# Detection with the tone's K and M
# ----------------------------------------------------------------------------
def test_per_tone_detection_equals_each_group_run_alone():
    bin_k, bin_m = (12, 3, 8), (1, 4, 0)
    modes = {0: (16, 2), 1: (12, 1), 2: (3, 4), 3: (8, 0)}
    setting = (1, None, bin_k, bin_m)

    def thresholds(values):
        ranked = sorted_metrics(values)
        return ranked[len(ranked) // 4], ranked[len(ranked) // 2], ranked[3 * len(ranked) // 4]

    args = ("adapt_groups", 4, [QAM16, QPSK, QAM16, QAM64], 16, 2, 22.0, 32, 200)
    case, _, metrics = adaptive_case(*args, setting, thresholds)
    thresh = thresholds(metrics)
    records, _, _ = run(case)
    bins = [bin_of(metrics[r.tone], 1, thresh) for r in records]
    assert sorted(set(bins)) == [0, 1, 2, 3]
    for b, (k, m) in modes.items():
        # the same channel and vectors with the bin's K and M as the mode's
        alone, _, _ = adaptive_case(*args[:3], k, m, *args[5:])
        alone_records, _, _ = run(alone)
        chosen = [i for i, value in enumerate(bins) if value == b]
        assert chosen
        for i in chosen:
            got, want = records[i], alone_records[i]
            assert (got.ctx, got.tone, got.status) == (want.ctx, want.tone, want.status) == (1, got.tone, top.OK)
            assert np.array_equal(got.llr, want.llr) and np.array_equal(got.hard, want.hard)
            assert (got.saturated, got.clipped) == (want.saturated, want.clipped)
            assert top.record_words(got, case.build)[2] == top.record_words(want, alone.build)[2]


def test_a_rewrite_stores_the_bins_of_its_own_mode():
    first = (1, None, (2, 3, 4), (0, 1, 2))

    def thresholds(values):
        ranked = sorted_metrics(values)
        return ranked[3], ranked[6], ranked[9]

    case, link, metrics = adaptive_case("adapt_rewrite", 2, [QAM16, QPSK], 5, 1, 24.0, 12, 30, first, thresholds)
    # the next generation puts T_1 on the lowest metric, so no tone stays in bin 0
    second = (ranked := sorted_metrics(metrics))[0], ranked[5], ranked[9]
    case.apb_count("REC", 30)
    for offset, value in zip((0x04, 0x08, 0x0C, 0x10), second + (bins_word((6, 7, 8), (2, 3, 4)),)):
        case.write(adapt_addr(1, offset), value)
    case.arm(1, 1)
    case.apb_post("rearmed")
    case.chan_wait("rearmed")
    case.chan_write(1, 1, link)
    case.vec_wait("rearmed")
    case.vectors(1, 1, link, 30, tones=np.arange(30) % 12)
    records, _, _ = run(case)
    assert [r.gen for r in records] == [0] * 30 + [1] * 30
    old = [bin_of(metrics[r.tone], 1, thresholds(metrics)) for r in records[:30]]
    new = [bin_of(metrics[r.tone], 1, second) for r in records[30:]]
    assert [r.bin for r in records] == old + new
    assert set(new) == {1, 2, 3} and 0 in old
    for r in records[30:]:
        assert r.tone_mode[1:] == ((6, 2), (6, 2), (7, 3), (8, 4))[r.bin]


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
SHADOW = {0x00: 0x00000001, 0x04: 0x007FFFFF, 0x08: 0x007FFFFF, 0x0C: 0x007FFFFF, 0x10: 0x1FF7FDFF}


def test_adaptive_registers_reset_and_read_back():
    model = top.Model()
    for ctx in range(4):
        for offset in range(0, 0x38, 4):
            assert model.apb_read(adapt_addr(ctx, offset)) == (0, False)
        for offset in (0x38, 0x3C):
            assert model.apb_read(adapt_addr(ctx, offset)) == (0, True)
            assert model.apb_write(adapt_addr(ctx, offset), 1)
    assert model.apb_read(0x300) == (0, True)
    for ctx in range(4):
        for offset, mask in SHADOW.items():
            assert not model.apb_write(adapt_addr(ctx, offset), MASK32 - ctx)
            assert model.apb_read(adapt_addr(ctx, offset)) == ((MASK32 - ctx) & mask, False)
            # the active copy waits for a commit
            assert model.apb_read(adapt_addr(ctx, offset + 0x14)) == (0, False)
    # context 2's values are its own
    assert model.apb_read(adapt_addr(2, 0x04)) == (0x007FFFFD, False)


def test_adaptive_registers_strobes_and_read_only():
    model = top.Model()
    assert not model.apb_write(adapt_addr(0, 0x04), 0x00123456)
    assert not model.apb_write(adapt_addr(0, 0x04), 0xFFAAFFFF, 0x4)
    assert model.apb_read(adapt_addr(0, 0x04)) == (0x002A3456, False)
    assert not model.apb_write(adapt_addr(0, 0x10), 0xFFFFFFFF, 0x9)
    assert model.apb_read(adapt_addr(0, 0x10)) == (0x1F0000FF, False)
    assert not model.apb_write(adapt_addr(0, 0x00), 0xFFFFFFFF, 0x0)
    assert model.apb_read(adapt_addr(0, 0x00)) == (0, False)
    for offset in range(0x14, 0x38, 4):
        for strb in (0x0, 0x1, 0xF):
            assert model.apb_write(adapt_addr(3, offset), MASK32, strb)
            assert model.apb_read(adapt_addr(3, offset)) == (0, False)
    for offset in (0x38, 0x3C):
        assert model.apb_write(adapt_addr(3, offset), MASK32, 0x2)


def test_active_copies_follow_the_armed_commit():
    setting = (1, (11, 22, 33), (3, 5, 16), (0, 1, 6))
    case, link, _ = adaptive_case("adapt_active", 3, [QPSK] * 3, 2, 0, 20.0, 4, 4, setting)
    # a second write of the context without ARM keeps the active copies
    case.apb_count("REC", 4)
    case.write(adapt_addr(1, 0x04), 44)
    case.apb_post("shadow_changed")
    case.chan_wait("shadow_changed")
    case.chan_write(1, 1, link)
    case.wait_ready(1, 1)
    case.read(adapt_addr(1, 0x18), 11)
    case.read(adapt_addr(1, 0x04), 44)
    _, reads, model = run(case)
    expected = {0x14: 1, 0x18: 11, 0x1C: 22, 0x20: 33, 0x24: bins_word((3, 5, 16), (0, 1, 6))}
    for offset, value in expected.items():
        assert model.apb_read(adapt_addr(1, offset)) == (value, False)
        assert model.apb_read(adapt_addr(0, offset)) == (0, False)


# ----------------------------------------------------------------------------
# Commit check
# ----------------------------------------------------------------------------
def commit(build, nss, bin_k, bin_m, on):
    """Model after a one-tone write of context 0 with the given bins."""
    model = top.Model(build)
    assert not model.apb_write(ctx_addr(0, 0x00), nss | 2 << 20)
    assert not model.apb_write(ctx_addr(0, 0x14), 1 << 16)
    assert not model.apb_write(adapt_addr(0, 0x10), bins_word(bin_k, bin_m))
    assert not model.apb_write(adapt_addr(0, 0x00), on)
    assert not model.apb_write(ctx_addr(0, 0x18), 1)
    for beat in range(build.nss_max):
        model.chan_beat(top.make_tuser(0, 0, 0), int(beat == build.nss_max - 1), 1 << 12 + beat)
    return model


def refused(model):
    state, _ = model.apb_read(ctx_addr(0, 0x1C))
    status, _ = model.apb_read(0x010)
    mode_count, _ = model.apb_read(0x040)
    if status & top.ST_MODE:
        assert state & 3 == top.EMPTY and state >> 6 & 1 and mode_count == 1
        assert model.apb_read(adapt_addr(0, 0x14)) == (0, False)
        return True
    assert state & 3 == top.READY and mode_count == 0
    return False


@pytest.mark.parametrize(
    "build,nss,bin_k,bin_m,bad",
    [
        (top.DEFAULT, 2, (0, 4, 4), (0, 0, 0), True),
        (top.DEFAULT, 2, (4, 0, 4), (0, 0, 0), True),
        (top.DEFAULT, 2, (4, 4, 0), (0, 0, 0), True),
        (top.DEFAULT, 2, (4, 17, 4), (0, 0, 0), True),
        (top.DEFAULT, 2, (4, 4, 31), (0, 0, 0), True),
        (top.DEFAULT, 2, (4, 4, 4), (5, 0, 0), True),
        (top.DEFAULT, 2, (4, 4, 4), (0, 0, 15), True),
        (top.DEFAULT, 1, (4, 4, 4), (0, 3, 0), True),
        (top.REDUCED, 2, (4, 5, 4), (0, 0, 0), True),
        (top.REDUCED, 2, (4, 4, 4), (0, 0, 5), True),
        # the limits themselves are valid
        (top.DEFAULT, 2, (1, 16, 9), (4, 0, 4), False),
        (top.DEFAULT, 4, (16, 16, 16), (8, 8, 8), False),
        (top.REDUCED, 2, (4, 1, 4), (4, 4, 0), False),
    ],
)
def test_commit_check_of_the_bins(build, nss, bin_k, bin_m, bad):
    assert refused(commit(build, nss, bin_k, bin_m, 1)) == bad
    # ADAPT clear leaves the bins unchecked
    model = commit(build, nss, bin_k, bin_m, 0)
    assert not refused(model)
    assert model.apb_read(adapt_addr(0, 0x24)) == (bins_word(bin_k, bin_m), False)


def test_refused_bins_fail_the_generation():
    setting = (1, (0, 0, 0), (8, 0, 8), (0, 0, 0))
    case, _, _ = adaptive_case("adapt_refused", 2, [QPSK, QPSK], 4, 0, 20.0, 4, 0, setting, tones=[])
    case.vec_raw(1, 0, 0, np.zeros((4, 2), dtype=np.int64), True)
    records, _, model = run(case)
    assert [r.status for r in records] == [top.NOCHAN]
    assert [r.bin for r in records] == [0] and records[0].slots == 1
    assert model.counters["mode"] == 1


# ----------------------------------------------------------------------------
# Per-bin counts
# ----------------------------------------------------------------------------
def test_bin_counts_follow_the_records():
    setting = (1, None, (2, 3, 4), (0, 1, 2))

    def thresholds(values):
        ranked = sorted_metrics(values)
        return ranked[2], ranked[9], ranked[-3]

    case, link, metrics = adaptive_case("adapt_counts", 2, [QAM16, QAM16], 4, 0, 22.0, 20, 150, setting, thresholds)
    thresh = thresholds(metrics)
    # error records of the context: RANGE and STALE, and a context without a bin
    _, y = link.draw(3)
    case.vec_raw(1, 25, 0, y[0])
    case.vec_raw(1, 3, 2, y[1])
    case.vec_raw(1, 4, 0, y[2], True)
    case.apb_count("REC", case.vector_count())
    for b in range(4):
        case.read(adapt_addr(1, 0x28 + 4 * b))
    case.write(top.CTRL, 1)
    for b in range(4):
        case.read(adapt_addr(1, 0x28 + 4 * b), 0)
    records, reads, model = run(case)
    expected = [0] * 4
    for r in records:
        if r.status == top.OK:
            expected[bin_of(metrics[r.tone], 1, thresh)] += 1
    assert [r.status for r in records[-3:]] == [top.RANGE, top.STALE, top.OK]
    assert all(expected) and sum(expected) == len(records) - 2
    assert [value for _, value in reads[:4]] == expected
    assert model.counters["records"] == 0


def test_bin_counts_wrap_and_belong_to_their_context():
    model = top.Model()
    model.contexts[2].bin_counts[3] = MASK32
    record = top.Record(2, 0, 0, 0, top.OK, tone_mode=(3, 4, 0))
    model.count_bin(record)
    model.count_bin(top.Record(2, 0, 0, 0, top.PRIOR, tone_mode=(3, 4, 0)))
    assert model.apb_read(adapt_addr(2, 0x34)) == (0, False)
    model.count_bin(record)
    assert model.apb_read(adapt_addr(2, 0x34)) == (1, False)
    assert model.apb_read(adapt_addr(2, 0x28)) == (0, False)
    assert all(model.apb_read(adapt_addr(ctx, 0x34)) == (0, False) for ctx in (0, 1, 3))


# ----------------------------------------------------------------------------
# Slots
# ----------------------------------------------------------------------------
def prior_setting_case(name):
    """Two- and one-slot tones of one context, with priors matched and mismatched."""
    setting = (1, None, (4, 9, 8), (1, 2, 0))

    def thresholds(values):
        ranked = sorted_metrics(values)
        return ranked[4], ranked[8], ranked[12]

    case, link, metrics = adaptive_case(name, 2, [QAM16, QPSK], 16, 1, 22.0, 16, 0, setting, thresholds, tones=[])
    return case, link, metrics, thresholds(metrics)


def test_slots_follow_the_tone():
    case, link, metrics, thresh = prior_setting_case("adapt_slots")
    tones = list(range(16))
    _, y = link.draw(len(tones) + 5)
    zero = np.zeros((case.build.nss_max, 12), dtype=np.int64)
    for i, tone in enumerate(tones):
        case.vec_raw(1, tone, 0, y[i])
    # a RANGE and a STALE vector read no entry
    case.vec_raw(1, 30, 0, y[16])
    case.vec_raw(1, 0, 2, y[17])
    # PRIOR mismatches of two vectors that read their entries, then a match
    # that empties the late list, a mismatch of a RANGE vector and a match
    wide = max(range(16), key=lambda t: metrics[t] if bin_of(metrics[t], 1, thresh) == 0 else -1)
    narrow = min(range(16), key=lambda t: metrics[t] if bin_of(metrics[t], 1, thresh) == 3 else 1 << 30)
    other = next(t for t in range(16) if t not in (wide, narrow, wide ^ 1))
    case.prior_beat(1, wide ^ 1, 0, zero)
    for tone in (wide, narrow, other):
        case.vec_raw(1, tone, 0, y[18], True, prior=True)
    case.prior_beat(1, other, 0, zero)
    case.vec_raw(1, 31, 0, y[19], True, prior=True)
    case.prior_beat(1, wide, 0, zero)
    case.vec_raw(1, wide, 0, y[20], True, prior=True)
    records, _, model = run(case)

    bins = [bin_of(metrics[t], 1, thresh) for t in tones]
    tone_k = [(16, 4, 9, 8)[b] for b in bins]
    assert {1, 2} <= {2 if k > 8 else 1 for k in tone_k}
    assert [r.slots for r in records[:16]] == [2 if k > 8 else 1 for k in tone_k]
    assert [r.status for r in records[16:18]] == [top.RANGE, top.STALE]
    assert [r.slots for r in records[16:18]] == [1, 1]
    assert [kind for kind, _ in model.pairing[18:]] == ["K", "M", "T", "K", "T"]
    assert [r.status for r in records[18:]] == [top.PRIOR, top.PRIOR, top.OK, top.PRIOR, top.OK]
    assert tone_k[wide] == 16 and tone_k[narrow] == 8
    other_slots = 2 if tone_k[other] > 8 else 1
    assert [r.slots for r in records[18:]] == [2, 1, other_slots, 1, 2]
    # a mismatch keeps bin 0 in its record
    assert [r.bin for r in records[18:]] == [0, 0, bins[other], 0, 0]
    assert [tuser_bin(r, case.build) for r in records[16:]] == [0] * 4 + [bins[other], 0, 0]


def test_slots_of_the_reduced_build_are_one():
    setting = (1, (0, 0, 0), (4, 4, 4), (0, 0, 0))
    case, _, _ = adaptive_case("adapt_slots_reduced", 2, [QPSK, QPSK], 4, 0, 20.0, 8, 20, setting,
                               build=top.REDUCED, base=8)
    records, _, _ = run(case)
    assert [r.slots for r in records] == [1] * 20
    assert [r.bin for r in records] == [3] * 20


# ----------------------------------------------------------------------------
# Case files
# ----------------------------------------------------------------------------
def test_case_files_carry_the_bin(tmp_path):
    setting = (1, None, (12, 8, 4), (1, 2, 3))
    case, _, metrics = adaptive_case("adapt_files", 3, [QAM16, QPSK, QAM64], 16, 2, 24.0, 24, 40, setting,
                                     edge_thresholds)
    case.apb_count("REC", case.vector_count())
    for b in range(4):
        case.read(adapt_addr(1, 0x28 + 4 * b))
    records = make_case.write_case(case, tmp_path)
    thresh = edge_thresholds(metrics)
    expect = [line.split() for line in (tmp_path / "expect.txt").read_text().splitlines()[1:]]
    assert [int(words[0], 16) >> BIN_FIELD for words in expect] == [bin_of(metrics[r.tone], 1, thresh) for r in
                                                                     records]
    reads = [line.split() for line in (tmp_path / "apb.txt").read_text().splitlines() if line.startswith("R 2")]
    counts = [0] * 4
    for r in records:
        counts[bin_of(metrics[r.tone], 1, thresh)] += 1
    assert [int(words[2], 16) for words in reads] == counts


# ----------------------------------------------------------------------------
# Helpers for case scripts
# ----------------------------------------------------------------------------
def test_register_values_of_a_setting():
    setting = ad.Adapt(1, (5, 1 << 23 | 6, 7), (16, 9, 1), (8, 0, 3))
    assert top.adapt_registers(setting) == {
        0x00: 1,
        0x04: 5,
        0x08: 6,
        0x0C: 7,
        0x10: bins_word((16, 9, 1), (8, 0, 3)),
    }
    assert ad.bins_fields(bins_word((16, 9, 1), (8, 0, 3))) == ((16, 9, 1), (8, 0, 3))
    assert top.bin_counter_addrs(1) == [0x268, 0x26C, 0x270, 0x274]
    assert len(top.bin_counter_addrs()) == 16 and top.bin_counter_addrs()[-1] == 0x2F4
    assert top.adapt_addr(3, 0x10) == 0x2D0


@pytest.mark.parametrize("n0,snr_db,expected", [(256, 20.0, 10240), (100, 0.0, 640), (16, 10.0, 810)])
def test_threshold_of_a_layer_snr(n0, snr_db, expected):
    # 64 sqrt(256 100) = 10240, 64 sqrt(100) = 640, 64 sqrt(160) = 809.55, so 810
    threshold = ad.threshold_of_snr(n0, snr_db)
    assert threshold == expected
    assert (threshold / 64.0) ** 2 / n0 >= 10.0 ** (snr_db / 10.0) * (1 - 1e-12)
    assert ((threshold - 1) / 64.0) ** 2 / n0 < 10.0 ** (snr_db / 10.0)
